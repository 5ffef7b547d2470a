`include "tg_defs.vh"

// Fourth-power phase estimator for one polarization. Each symbol's fourth power is summed
// over a window of 2W+1 symbols that reaches V vectors to either side, and a quarter of the
// sum's angle is the lane's phase in [-pi/4, pi/4). Lane 0 also reports the coherent
// magnitude and the incoherent sum for the lock metric.
module tg_cpr_vv #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           ctrl_clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire [                    3:0] window,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_data,
    output wire [    `TG_NSYM(NS)*16-1:0] phase,
    output wire [                   22:0] lane0_mag,
    output wire [                   20:0] lane0_incoherent
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam V_W = 16;
  localparam SUM_W = 21;
  localparam MAG_W = SUM_W + 2;
  localparam CORDIC_STAGES = 13;
  localparam POWER_STAGES = 5;

  // fourth powers
  wire [NSYM*SUM_W-1:0] terms_re;
  wire [NSYM*SUM_W-1:0] terms_im;
  wire [NSYM*SUM_W-1:0] terms_mag;

  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_power
      wire [V_W-1:0] v_re;
      wire [V_W-1:0] v_im;
      wire [V_W-1:0] v_mag;

      tg_cpr_power u_power (
          .clk      (clk),
          .in_data  (in_data[k*CW+:CW]),
          .power_re (v_re),
          .power_im (v_im),
          .power_mag(v_mag)
      );

      assign terms_re[k*SUM_W+:SUM_W]  = {{(SUM_W - V_W) {v_re[V_W-1]}}, v_re};
      assign terms_im[k*SUM_W+:SUM_W]  = {{(SUM_W - V_W) {v_im[V_W-1]}}, v_im};
      assign terms_mag[k*SUM_W+:SUM_W] = {{(SUM_W - V_W) {1'b0}}, v_mag};
    end
  endgenerate

  // window sums
  wire [NSYM*SUM_W-1:0] window_re;
  wire [NSYM*SUM_W-1:0] window_im;
  // Only lane 0 of the incoherent sums is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NSYM*SUM_W-1:0] window_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cpr_window #(
      .NS         (NS),
      .WIDTH      (SUM_W),
      .TERM_STAGES(POWER_STAGES)
  ) u_window_re (
      .clk     (clk),
      .ctrl_clk(ctrl_clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .window  (window),
      .terms   (terms_re),
      .sums    (window_re)
  );

  tg_cpr_window #(
      .NS         (NS),
      .WIDTH      (SUM_W),
      .TERM_STAGES(POWER_STAGES)
  ) u_window_im (
      .clk     (clk),
      .ctrl_clk(ctrl_clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .window  (window),
      .terms   (terms_im),
      .sums    (window_im)
  );

  tg_cpr_window #(
      .NS         (NS),
      .WIDTH      (SUM_W),
      .TERM_STAGES(POWER_STAGES)
  ) u_window_mag (
      .clk     (clk),
      .ctrl_clk(ctrl_clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .window  (window),
      .terms   (terms_mag),
      .sums    (window_mag)
  );

  // angles
  wire [MAG_W-1:0] lane_mag[0:NSYM-1];

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_angle
      // The division by four drops the two lowest angle bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] angle;
      /* verilator lint_on UNUSEDSIGNAL */

      tg_atan2 #(
          .IN_W(SUM_W),
          .ITER(CORDIC_STAGES - 1)
      ) u_atan2 (
          .clk  (clk),
          .in_x (window_re[k*SUM_W+:SUM_W]),
          .in_y (window_im[k*SUM_W+:SUM_W]),
          .angle(angle),
          .mag  (lane_mag[k])
      );

      // add half a turn, then divide by four
      assign phase[k*16+:16] = {{2{~angle[15]}}, ~angle[15], angle[14:2]};
    end
  endgenerate

  // incoherent sum aligned with the CORDIC output
  reg [SUM_W-1:0] incoherent_reg[0:CORDIC_STAGES-1];

  always @(posedge clk) begin
    incoherent_reg[0] <= window_mag[SUM_W-1:0];
  end

  genvar j;
  generate
    for (j = 1; j < CORDIC_STAGES; j = j + 1) begin : g_align
      always @(posedge clk) begin
        incoherent_reg[j] <= incoherent_reg[j-1];
      end
    end
  endgenerate

  assign lane0_mag        = lane_mag[0];
  assign lane0_incoherent = incoherent_reg[CORDIC_STAGES-1];

endmodule
