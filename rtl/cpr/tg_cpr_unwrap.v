`include "tg_defs.vh"

// Parallel phase unwrap for one polarization. Every lane's estimate is compared with the lane
// before it in time, the difference is wrapped into [-pi/4, pi/4), and a Kogge-Stone prefix
// sum adds the differences up from the last unwrapped phase of the previous vector. Only that
// last phase and the last raw estimate carry from one vector to the next.
module tg_cpr_unwrap #(
    parameter NS = 128
) (
    input  wire                       data_clk,
    input  wire                       ctrl_clk,
    input  wire                       rst_n,
    input  wire                       restart,
    input  wire                       in_valid,
    input  wire                       warm,
    input  wire [`TG_NSYM(NS)*16-1:0] phase,
    output wire [`TG_NSYM(NS)*16-1:0] unwrapped,
    output wire                       unwrapped_valid
);

  localparam NSYM = `TG_NSYM(NS);
  localparam PH_W = 16;
  localparam LEVELS = $clog2(NSYM);
  localparam STAGES = (LEVELS + 1) / 2;

  // wrapped differences
  reg [     PH_W-1:0] last_phase_reg;
  reg [NSYM*PH_W-1:0] diff_reg;
  reg [     STAGES:0] tag_reg;

  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_diff
      wire [PH_W-1:0] earlier;
      if (k == 0) begin : g_first
        assign earlier = last_phase_reg;
      end else begin : g_rest
        assign earlier = phase[(k-1)*PH_W+:PH_W];
      end
      // The top two bits of the raw difference are replaced by the sign of the wrapped one.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PH_W-1:0] raw = phase[k*PH_W+:PH_W] - earlier;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge data_clk) begin
        diff_reg[k*PH_W+:PH_W] <= {{2{raw[13]}}, raw[13:0]};
      end
    end
  endgenerate

  always @(posedge ctrl_clk) begin
    if (!rst_n || restart) begin
      last_phase_reg <= {PH_W{1'b0}};
      tag_reg[0]     <= 1'b0;
    end else if (in_valid) begin
      last_phase_reg <= warm ? phase[(NSYM-1)*PH_W+:PH_W] : {PH_W{1'b0}};
      tag_reg[0]     <= warm;
    end
  end

  // prefix sum, registered after every second level and after the last
  wire [NSYM*PH_W-1:0] level[0:LEVELS];

  assign level[0] = diff_reg;

  genvar l;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam DIST = 1 << (l - 1);
      localparam STAGE = l / 2 + l % 2;
      wire [NSYM*PH_W-1:0] partial;

      for (k = 0; k < NSYM; k = k + 1) begin : g_lane
        if (k >= DIST) begin : g_add
          assign partial[k*PH_W+:PH_W] = level[l-1][k*PH_W+:PH_W] + level[l-1][(k-DIST)*PH_W+:PH_W];
        end else begin : g_pass
          assign partial[k*PH_W+:PH_W] = level[l-1][k*PH_W+:PH_W];
        end
      end

      if ((l % 2 == 0) || (l == LEVELS)) begin : g_reg
        reg [NSYM*PH_W-1:0] partial_reg;
        always @(posedge data_clk) begin
          partial_reg <= partial;
        end
        assign level[l] = partial_reg;

        always @(posedge ctrl_clk) begin
          if (!rst_n || restart) begin
            tag_reg[STAGE] <= 1'b0;
          end else if (in_valid) begin
            tag_reg[STAGE] <= tag_reg[STAGE-1];
          end
        end
      end else begin : g_comb
        assign level[l] = partial;
      end
    end
  endgenerate

  // add the previous vector's last phase
  reg  [     PH_W-1:0] base_reg;
  reg  [NSYM*PH_W-1:0] unwrapped_reg;
  reg                  unwrapped_valid_reg;
  wire [NSYM*PH_W-1:0] prefix = level[LEVELS];

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_out
      always @(posedge data_clk) begin
        unwrapped_reg[k*PH_W+:PH_W] <= base_reg + prefix[k*PH_W+:PH_W];
      end
    end
  endgenerate

  always @(posedge ctrl_clk) begin
    if (!rst_n || restart) begin
      base_reg            <= {PH_W{1'b0}};
      unwrapped_valid_reg <= 1'b0;
    end else if (in_valid) begin
      if (tag_reg[STAGES]) begin
        base_reg <= base_reg + prefix[(NSYM-1)*PH_W+:PH_W];
      end
      unwrapped_valid_reg <= tag_reg[STAGES];
    end
  end

  assign unwrapped       = unwrapped_reg;
  assign unwrapped_valid = unwrapped_valid_reg;

endmodule
