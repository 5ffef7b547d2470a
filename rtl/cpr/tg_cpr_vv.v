`include "tg_defs.vh"

// Fourth-power phase estimator for one polarization. Each symbol's fourth power is summed
// over a window of 2W+1 symbols that reaches V vectors to either side, and a quarter of the
// sum's angle is the lane's phase in [-pi/4, pi/4). Lane 0 also reports the coherent
// magnitude and the incoherent sum for the lock metric.
module tg_cpr_vv #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire [                    3:0] window,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_data,
    output wire [    `TG_NSYM(NS)*16-1:0] phase,
    output wire [                   22:0] lane0_mag,
    output wire [                   20:0] lane0_incoherent
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam DW = `TG_DW;
  localparam PROD_W = 2 * DW;
  localparam EXT_W = PROD_W + 2;
  localparam V_W = 16;
  localparam WMAX = 15;
  localparam LOOK = (WMAX + NSYM - 1) / NSYM;
  localparam SPAN = (2 * LOOK + 1) * NSYM;
  localparam CENTER = LOOK * NSYM;
  localparam LEAVES = 32;
  localparam LEVELS = 5;
  localparam SUM_W = V_W + LEVELS;
  localparam MAG_W = SUM_W + 2;
  localparam CORDIC_STAGES = 13;

  function signed [EXT_W-1:0] round_shift;
    input signed [EXT_W-1:0] value;
    input integer shift;
    begin
      round_shift = (value + (1 <<< (shift - 1))) >>> shift;
    end
  endfunction

  function signed [DW-1:0] sat_data;
    input signed [EXT_W-1:0] value;
    begin
      if (value > 2047) begin
        sat_data = 12'sd2047;
      end else if (value < -2048) begin
        sat_data = -12'sd2048;
      end else begin
        sat_data = value[DW-1:0];
      end
    end
  endfunction

  function signed [V_W-1:0] sat_power;
    input signed [EXT_W-1:0] value;
    begin
      if (value > 32767) begin
        sat_power = 16'sd32767;
      end else if (value < -32768) begin
        sat_power = -16'sd32768;
      end else begin
        sat_power = value[V_W-1:0];
      end
    end
  endfunction

  function [V_W-1:0] sat_magnitude;
    input signed [EXT_W-1:0] value;
    begin
      if (value > 65535) begin
        sat_magnitude = 16'hffff;
      end else begin
        sat_magnitude = value[V_W-1:0];
      end
    end
  endfunction

  // fourth powers, history[0] is the newest vector
  reg [NSYM*V_W-1:0] power_re_reg [0:2*LOOK];
  reg [NSYM*V_W-1:0] power_im_reg [0:2*LOOK];
  reg [NSYM*V_W-1:0] power_mag_reg[0:2*LOOK];

  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_power
      wire signed [DW-1:0] re = in_data[k*CW+:DW];
      wire signed [DW-1:0] im = in_data[k*CW+DW+:DW];
      reg signed [PROD_W-1:0] aa_reg;
      reg signed [PROD_W-1:0] bb_reg;
      reg signed [PROD_W-1:0] ab_reg;
      reg signed [DW-1:0] u_re_reg;
      reg signed [DW-1:0] u_im_reg;
      reg signed [PROD_W-1:0] rr_reg;
      reg signed [PROD_W-1:0] ii_reg;
      reg signed [PROD_W-1:0] ri_reg;

      // first squaring
      always @(posedge clk) begin
        aa_reg <= re * re;
        bb_reg <= im * im;
        ab_reg <= re * im;
      end

      wire signed [EXT_W-1:0] square_re = {{2{aa_reg[PROD_W-1]}}, aa_reg} -
          {{2{bb_reg[PROD_W-1]}}, bb_reg};
      wire signed [EXT_W-1:0] square_im = {{2{ab_reg[PROD_W-1]}}, ab_reg};

      always @(posedge clk) begin
        u_re_reg <= sat_data(round_shift(square_re, 11));
        u_im_reg <= sat_data(round_shift(square_im, 10));
      end

      // second squaring
      always @(posedge clk) begin
        rr_reg <= u_re_reg * u_re_reg;
        ii_reg <= u_im_reg * u_im_reg;
        ri_reg <= u_re_reg * u_im_reg;
      end

      wire signed [EXT_W-1:0] fourth_re = {{2{rr_reg[PROD_W-1]}}, rr_reg} -
          {{2{ii_reg[PROD_W-1]}}, ii_reg};
      wire signed [EXT_W-1:0] fourth_im = {{2{ri_reg[PROD_W-1]}}, ri_reg};
      wire signed [EXT_W-1:0] fourth_mag = {{2{rr_reg[PROD_W-1]}}, rr_reg} +
          {{2{ii_reg[PROD_W-1]}}, ii_reg};

      always @(posedge clk) begin
        power_re_reg[0][k*V_W+:V_W]  <= sat_power(round_shift(fourth_re, 7));
        power_im_reg[0][k*V_W+:V_W]  <= sat_power(round_shift(fourth_im, 6));
        power_mag_reg[0][k*V_W+:V_W] <= sat_magnitude(round_shift(fourth_mag, 7));
      end
    end
  endgenerate

  // look-ahead history
  genvar j;
  genvar i;
  generate
    for (j = 1; j <= 2 * LOOK; j = j + 1) begin : g_history
      always @(posedge clk) begin
        power_re_reg[j]  <= power_re_reg[j-1];
        power_im_reg[j]  <= power_im_reg[j-1];
        power_mag_reg[j] <= power_mag_reg[j-1];
      end
    end
  endgenerate

  // Flat symbol order, oldest first. The outer symbols of the look-ahead vectors lie beyond the
  // widest window and are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN*V_W-1:0] flat_re;
  wire [SPAN*V_W-1:0] flat_im;
  wire [SPAN*V_W-1:0] flat_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j <= 2 * LOOK; j = j + 1) begin : g_flat
      assign flat_re[(2*LOOK-j)*NSYM*V_W+:NSYM*V_W]  = power_re_reg[j];
      assign flat_im[(2*LOOK-j)*NSYM*V_W+:NSYM*V_W]  = power_im_reg[j];
      assign flat_mag[(2*LOOK-j)*NSYM*V_W+:NSYM*V_W] = power_mag_reg[j];
    end
  endgenerate

  // window sums
  wire [NSYM*SUM_W-1:0] window_re;
  wire [NSYM*SUM_W-1:0] window_im;
  wire [     SUM_W-1:0] window_mag;

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_window
      wire [LEAVES*SUM_W-1:0] leaf_re;
      wire [LEAVES*SUM_W-1:0] leaf_im;

      for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
        localparam DIST = (i > WMAX) ? i - WMAX : WMAX - i;
        if (i < 2 * WMAX + 1) begin : g_used
          localparam POS = CENTER + k + i - WMAX;
          wire in_window = (DIST == 0) || ({1'b0, window} >= DIST[4:0]);
          wire [V_W-1:0] term_re = flat_re[POS*V_W+:V_W];
          wire [V_W-1:0] term_im = flat_im[POS*V_W+:V_W];
          assign leaf_re[i*SUM_W+:SUM_W] = in_window ?
              {{(SUM_W - V_W) {term_re[V_W-1]}}, term_re} : {SUM_W{1'b0}};
          assign leaf_im[i*SUM_W+:SUM_W] = in_window ?
              {{(SUM_W - V_W) {term_im[V_W-1]}}, term_im} : {SUM_W{1'b0}};
        end else begin : g_pad
          assign leaf_re[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
          assign leaf_im[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        end
      end

      tg_cpr_tree #(
          .WIDTH (SUM_W),
          .LEVELS(LEVELS)
      ) u_tree_re (
          .clk   (clk),
          .leaves(leaf_re),
          .sum   (window_re[k*SUM_W+:SUM_W])
      );

      tg_cpr_tree #(
          .WIDTH (SUM_W),
          .LEVELS(LEVELS)
      ) u_tree_im (
          .clk   (clk),
          .leaves(leaf_im),
          .sum   (window_im[k*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // incoherent sum of lane 0
  wire [LEAVES*SUM_W-1:0] leaf_mag;

  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_mag_leaf
      localparam DIST = (i > WMAX) ? i - WMAX : WMAX - i;
      if (i < 2 * WMAX + 1) begin : g_used
        localparam POS = CENTER + i - WMAX;
        wire in_window = (DIST == 0) || ({1'b0, window} >= DIST[4:0]);
        assign leaf_mag[i*SUM_W+:SUM_W] = in_window ?
            {{(SUM_W - V_W) {1'b0}}, flat_mag[POS*V_W+:V_W]} : {SUM_W{1'b0}};
      end else begin : g_pad
        assign leaf_mag[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  tg_cpr_tree #(
      .WIDTH (SUM_W),
      .LEVELS(LEVELS)
  ) u_tree_mag (
      .clk   (clk),
      .leaves(leaf_mag),
      .sum   (window_mag)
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
    incoherent_reg[0] <= window_mag;
  end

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
