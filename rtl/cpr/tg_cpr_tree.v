`include "tg_defs.vh"

// Balanced adder tree over 2^LEVELS leaves, registered after every second level and after
// the last. Sums wrap at WIDTH bits, so callers size WIDTH for the largest total.
module tg_cpr_tree #(
    parameter WIDTH  = 21,
    parameter LEVELS = 5
) (
    input  wire                         clk,
    input  wire [(WIDTH << LEVELS)-1:0] leaves,
    output wire [            WIDTH-1:0] sum
);

  localparam COUNT0 = 1 << LEVELS;

  wire [COUNT0*WIDTH-1:0] level[0:LEVELS];

  assign level[0] = leaves;

  genvar l;
  genvar t;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = COUNT0 >> l;
      wire [COUNT*WIDTH-1:0] partial;

      for (t = 0; t < COUNT; t = t + 1) begin : g_add
        assign partial[t*WIDTH+:WIDTH] = level[l-1][2*t*WIDTH+:WIDTH] +
            level[l-1][(2*t+1)*WIDTH+:WIDTH];
      end

      if ((l % 2 == 0) || (l == LEVELS)) begin : g_reg
        reg [COUNT*WIDTH-1:0] partial_reg;
        always @(posedge clk) begin
          partial_reg <= partial;
        end
        assign level[l][COUNT*WIDTH-1:0] = partial_reg;
      end else begin : g_comb
        assign level[l][COUNT*WIDTH-1:0] = partial;
      end

      assign level[l][COUNT0*WIDTH-1:COUNT*WIDTH] = {(COUNT0 - COUNT) * WIDTH{1'b0}};
    end
  endgenerate

  assign sum = level[LEVELS][WIDTH-1:0];

endmodule
