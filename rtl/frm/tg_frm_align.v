`include "tg_defs.vh"

// Lane aligner of one polarization. The block starts at lane OFFSET of a two-vector window,
// and a rotator of log2(NSYM) stages of 2:1 lane multiplexers moves it to lane 0.
module tg_frm_align #(
    parameter NS = 128
) (
    input  wire [2*`TG_NSYM(NS)*`TG_CW-1:0] window,
    input  wire [       `TG_LANE_W(NS)-1:0] offset,
    output wire [  `TG_NSYM(NS)*`TG_CW-1:0] aligned
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LANE_W = `TG_LANE_W(NS);
  localparam CW = `TG_CW;

  // stage s shifts by 2^s lanes
  wire [2*NSYM*CW-1:0] stage_data[0:LANE_W];

  assign stage_data[0] = window;

  genvar s;
  generate
    for (s = 0; s < LANE_W; s = s + 1) begin : g_stage
      localparam SHIFT = 1 << s;
      wire [2*NSYM*CW-1:0] shifted = {{SHIFT * CW{1'b0}}, stage_data[s][2*NSYM*CW-1:SHIFT*CW]};
      assign stage_data[s+1] = offset[s] ? shifted : stage_data[s];
    end
  endgenerate

  assign aligned = stage_data[LANE_W][NSYM*CW-1:0];

endmodule
