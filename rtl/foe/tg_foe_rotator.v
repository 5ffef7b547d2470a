`include "tg_defs.vh"

// NCO phase rotator for both polarizations. Lane k of a vector is turned back by
// phi0 + k*freq, both 24-bit with a full turn of 2^24. The lane phases take two register
// stages and the derotation three, so a vector comes out four valid vectors after it went in.
// Both polarizations of a lane share one sine table.
module tg_foe_rotator #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire [                   23:0] phase_base,
    input  wire [                   23:0] freq,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam PH_W = 24;
  localparam INDEX_W = 12;
  localparam [PH_W-1:0] INDEX_HALF = 1 << (PH_W - INDEX_W - 1);

  // lane offsets
  reg [PH_W-1:0] lane_offset_reg[0:NSYM-1];
  reg [PH_W-1:0] base_reg;
  reg [NSYM*CW-1:0] x_stage1_reg;
  reg [NSYM*CW-1:0] y_stage1_reg;

  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_offset
      localparam [PH_W-1:0] LANE = k;
      always @(posedge clk) begin
        lane_offset_reg[k] <= freq * LANE;
      end
    end
  endgenerate

  // Half a table step rides along with the base, so the lane sums give the rounded table index
  // and the lanes need no rounding adder of their own.
  always @(posedge clk) begin
    base_reg     <= phase_base + INDEX_HALF;
    x_stage1_reg <= in_x_data;
    y_stage1_reg <= in_y_data;
  end

  // lane phases
  reg [INDEX_W-1:0] lane_index_reg[0:NSYM-1];
  reg [NSYM*CW-1:0] x_stage2_reg;
  reg [NSYM*CW-1:0] y_stage2_reg;

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_phase
      // The bits below the table index are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PH_W-1:0] lane_phase = base_reg + lane_offset_reg[k];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        lane_index_reg[k] <= lane_phase[PH_W-1:PH_W-INDEX_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    x_stage2_reg <= x_stage1_reg;
    y_stage2_reg <= y_stage1_reg;
  end

  // derotation
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_lane
      tg_foe_rotator_lane u_lane (
          .clk       (clk),
          .index     (lane_index_reg[k]),
          .in_x_data (x_stage2_reg[k*CW+:CW]),
          .in_y_data (y_stage2_reg[k*CW+:CW]),
          .out_x_data(out_x_data[k*CW+:CW]),
          .out_y_data(out_y_data[k*CW+:CW])
      );
    end
  endgenerate

endmodule
