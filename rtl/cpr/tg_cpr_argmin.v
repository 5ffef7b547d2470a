`include "tg_defs.vh"

// Index of the smallest of 2^LEVELS unsigned values, the lowest index on ties. A compare and
// select tree, registered after every second level and after the last.
module tg_cpr_argmin #(
    parameter WIDTH  = 21,
    parameter LEVELS = 5
) (
    input  wire                         clk,
    input  wire [(WIDTH << LEVELS)-1:0] values,
    output wire [           LEVELS-1:0] index
);

  localparam COUNT0 = 1 << LEVELS;
  localparam NODE_W = WIDTH + LEVELS;

  // each node holds {index, value}
  wire [COUNT0*NODE_W-1:0] level[0:LEVELS];

  genvar l;
  genvar t;
  generate
    for (t = 0; t < COUNT0; t = t + 1) begin : g_leaf
      localparam [LEVELS-1:0] ID = t;
      assign level[0][t*NODE_W+:NODE_W] = {ID, values[t*WIDTH+:WIDTH]};
    end

    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = COUNT0 >> l;
      wire [COUNT*NODE_W-1:0] winner;

      for (t = 0; t < COUNT; t = t + 1) begin : g_pick
        wire [NODE_W-1:0] left = level[l-1][2*t*NODE_W+:NODE_W];
        wire [NODE_W-1:0] right = level[l-1][(2*t+1)*NODE_W+:NODE_W];
        assign winner[t*NODE_W+:NODE_W] = (left[WIDTH-1:0] <= right[WIDTH-1:0]) ? left : right;
      end

      if ((l % 2 == 0) || (l == LEVELS)) begin : g_reg
        reg [COUNT*NODE_W-1:0] winner_reg;
        always @(posedge clk) begin
          winner_reg <= winner;
        end
        assign level[l][COUNT*NODE_W-1:0] = winner_reg;
      end else begin : g_comb
        assign level[l][COUNT*NODE_W-1:0] = winner;
      end

      if (COUNT < COUNT0) begin : g_pad
        assign level[l][COUNT0*NODE_W-1:COUNT*NODE_W] = {(COUNT0 - COUNT) * NODE_W{1'b0}};
      end
    end
  endgenerate

  assign index = level[LEVELS][WIDTH+LEVELS-1:WIDTH];

endmodule
