`include "tg_defs.vh"

// NCO phase rotator for both polarizations. Lane k of a vector is turned back by
// phi0 + k*freq, both 24-bit with a full turn of 2^24. The lane phases take two register
// stages and the derotation three, so a vector comes out four valid vectors after it went in.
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

  always @(posedge clk) begin
    base_reg     <= phase_base;
    x_stage1_reg <= in_x_data;
    y_stage1_reg <= in_y_data;
  end

  // lane phases
  reg [15:0] lane_phase_reg[0:NSYM-1];
  reg [NSYM*CW-1:0] x_stage2_reg;
  reg [NSYM*CW-1:0] y_stage2_reg;

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_phase
      // The low byte is below the table phase and is dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PH_W-1:0] lane_phase = base_reg + lane_offset_reg[k];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        lane_phase_reg[k] <= lane_phase[PH_W-1:8];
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
      tg_derotate u_derotate_x (
          .clk     (clk),
          .in_data (x_stage2_reg[k*CW+:CW]),
          .phase   (lane_phase_reg[k]),
          .out_data(out_x_data[k*CW+:CW])
      );

      tg_derotate u_derotate_y (
          .clk     (clk),
          .in_data (y_stage2_reg[k*CW+:CW]),
          .phase   (lane_phase_reg[k]),
          .out_data(out_y_data[k*CW+:CW])
      );
    end
  endgenerate

endmodule
