`include "tg_defs.vh"

// Timing recovery. An NCO lays out the symbol positions inside each input vector, the Farrow
// interpolators produce a symbol and a midpoint per position, and the determinant of the 2x2
// clock-tone matrix drives a PI loop filter onto the NCO, helped by the rotation of that matrix
// until lock. The loop runs on a clock gated by the input valid, so its delays are whole vectors;
// the re-packer behind it runs on the free clock and turns the varying number of pairs per vector
// into full output vectors and bubbles.
module tg_tr #(
    parameter NS = 128
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire                        in_suspect,
    input  wire        [NS*`TG_CW-1:0] in_x_data,
    input  wire        [NS*`TG_CW-1:0] in_y_data,
    input  wire        [          4:0] cfg_kp_shift,
    input  wire        [          4:0] cfg_ki_shift,
    input  wire        [          7:0] cfg_centroid_weight,
    input  wire        [         15:0] cfg_lock_on,
    input  wire        [         15:0] cfg_lock_off,
    input  wire signed [          7:0] mimo_centroid,
    input  wire                        mimo_lock,
    input  wire                        seq_restart,
    input  wire                        seq_freewheel,
    output wire                        out_valid,
    output wire                        out_suspect,
    output wire        [NS*`TG_CW-1:0] out_x_data,
    output wire        [NS*`TG_CW-1:0] out_y_data,
    output wire                        tr_lock,
    output wire                        repack_overflow,
    output wire                        repack_underflow,
    output wire        [          8:0] repack_fill,
    output wire        [         15:0] tr_freq
);

  localparam NSYM = NS / 2;
  localparam SLOTS = NSYM + 1;
  localparam LOG_NSYM = $clog2(NSYM);
  localparam CNT_W = $clog2(NSYM + 2);
  localparam CW = `TG_CW;
  localparam PAIR_W = 4 * CW;
  localparam FRAC = 24;
  localparam POS_W = 28;
  localparam OFFSET_W = FRAC + 2;
  localparam WINDOW = 8;
  localparam [OFFSET_W-1:0] START_ONE = 1 << FRAC;
  localparam F_W = 16;
  localparam IFP_W = F_W + 8;
  localparam ERR_W = 24;
  localparam ERR_MAX = (1 << (ERR_W - 1)) - 1;
  localparam PROP_MAX = 1 << 20;
  // The integrator is held to +-488 ppm. The idle cycle drains one vector in 1,024, about
  // 977 ppm, so the re-packer cannot overflow at any frequency the loop can reach.
  localparam F_MAX = (1 << (F_W - 2)) - 1;
  localparam F_MIN = -(1 << (F_W - 2));
  localparam MEAN_SHIFT = 10;
  localparam MEAN_W = F_W + MEAN_SHIFT + 2;
  localparam WIN_BASE = NS - 6;
  localparam TAIL = NS - WIN_BASE;
  localparam SPAN_W = (NS + TAIL) * CW;
  localparam QS_W = 29;
  localparam WARM = 256;
  localparam TONE_W = 16;
  localparam TURN_SHIFT = (LOG_NSYM < 6) ? 12 - 2 * LOG_NSYM : 0;
  localparam signed [F_W-1:0] TONE_REACH = 8192;
  localparam MIN_POWER = 16;
  localparam signed [POS_W-1:0] POS_HALF = 1 << FRAC;
  localparam RUN_W = 7;
  localparam [RUN_W-1:0] RUN_FULL = 48;
  localparam [RUN_W-1:0] RUN_SHORT = 8;
  localparam HALF_W = 6;
  localparam [HALF_W-1:0] HALF_LAST = {HALF_W{1'b1}};

  genvar i;

  // Clock gate: vectors, reset and restart reach the loop
  wire clear = !rst_n || seq_restart;
  wire gclk;

  tg_clock_gate u_gate (
      .clk    (clk),
      .en     (in_valid || clear),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  // Holdover and lock state (free clock, see below)
  reg lock_reg;
  reg hold_reg;
  reg released_reg;
  wire freewheel = seq_freewheel || hold_reg;
  wire mute = seq_freewheel || (hold_reg && !released_reg);

  // Loop error (stage 18) and its scaled copies (stage 19). The gain shifts get a stage of their
  // own so that the NCO update starts from registers.
  reg signed [ERR_W-1:0] err_reg;
  reg signed [21:0] gain_prop_reg;
  reg signed [ERR_W-1:0] gain_freq_reg;
  reg half_step_reg;
  reg half_move_reg;
  wire half_step;
  reg signed [POS_W-1:0] pos_reg;

  wire signed [ERR_W+13:0] err_wide14 = $signed({{14{err_reg[ERR_W-1]}}, err_reg}) <<< 13;
  wire signed [ERR_W+13:0] prop_wide = err_wide14 >>> cfg_kp_shift;
  wire signed [21:0] prop_sat = (prop_wide > PROP_MAX) ? PROP_MAX[21:0] :
      (prop_wide < -PROP_MAX) ? -PROP_MAX[21:0] : prop_wide[21:0];

  always @(posedge gclk) begin
    if (clear) begin
      gain_prop_reg <= 22'sd0;
      gain_freq_reg <= {ERR_W{1'b0}};
      half_step_reg <= 1'b0;
      half_move_reg <= 1'b0;
    end else begin
      gain_prop_reg <= prop_sat;
      gain_freq_reg <= err_reg >>> cfg_ki_shift;
      half_step_reg <= half_step;
      half_move_reg <= half_step_reg;
    end
  end

  reg signed [F_W-1:0] freq_reg;
  reg signed [MEAN_W-1:0] freq_mean_reg;
  wire signed [ERR_W-1:0] freq_step = gain_freq_reg;
  reg signed [TONE_W-1:0] turn_reg;
  // The rotation may only push the integrator out to +-250 ppm. Noise would otherwise run it
  // into the limit, where the loop cannot pull it back.
  wire tone_outward = (turn_reg[TONE_W-1] && (freq_reg >= TONE_REACH)) ||
      (!turn_reg[TONE_W-1] && (freq_reg <= -TONE_REACH));
  wire signed [TONE_W-1:0] tone_step = (lock_reg || tone_outward) ? {TONE_W{1'b0}} : turn_reg;
  wire signed [ERR_W+1:0] freq_sum = {{(ERR_W + 2 - F_W) {freq_reg[F_W-1]}}, freq_reg} -
      {{2{freq_step[ERR_W-1]}}, freq_step} - {{(ERR_W + 2 - TONE_W) {tone_step[TONE_W-1]}}, tone_step};
  wire signed [MEAN_W-MEAN_SHIFT-1:0] freq_mean = freq_mean_reg[MEAN_W-1:MEAN_SHIFT];
  wire signed [F_W-1:0] freq_mean_sat = (freq_mean > F_MAX) ? F_MAX[F_W-1:0] :
      (freq_mean < F_MIN) ? F_MIN[F_W-1:0] : freq_mean[F_W-1:0];
  wire signed [F_W-1:0]    freq_next = freewheel ? freq_mean_sat :
      (freq_sum > F_MAX) ? F_MAX[F_W-1:0] : (freq_sum < F_MIN) ? F_MIN[F_W-1:0] : freq_sum[F_W-1:0];

  // Mean frequency over about 2^MEAN_SHIFT vectors, frozen in holdover, which every holdover
  // freewheels on. The last integrator value carries the loop noise (11 ppm RMS at NS = 8), and
  // at the fall of a lock it is at its least trustworthy. From
  // NS = 64 on the mean also takes the proportional step per symbol, because the slow integrator
  // settles over many thousand vectors there and the proportional path makes up the rest. At
  // smaller NS the phase jitter of a vector would swamp that term.
  wire signed [MEAN_W-1:0] prop_per_symbol = (LOG_NSYM >= 5) ?
      $signed({{(MEAN_W - 22) {gain_prop_reg[21]}}, gain_prop_reg}) >>> LOG_NSYM : $signed({MEAN_W{1'b0}});
  wire signed [MEAN_W-1:0] freq_mean_next = freq_mean_reg - (freq_mean_reg >>> MEAN_SHIFT) +
      $signed({{(MEAN_W - F_W) {freq_reg[F_W-1]}}, freq_reg}) - prop_per_symbol;

  // NCO step candidates for NSYM - 1, NSYM and NSYM + 1 symbols, with and without the
  // proportional step. Each candidate is one sum. The mute is registered beside them and picks
  // the muted set in the NCO update, so seq_freewheel starts no adder. Synthesis would otherwise
  // fold a select in front of the registers into the sums. Once seq_freewheel has been seen during
  // the unit's own hold, its fall unmutes the proportional path while the integrator stays frozen,
  // because after a long loss of signal the phase could not pull in again otherwise.
  wire signed [POS_W-1:0] freq_wide = {{(POS_W - F_W) {freq_reg[F_W-1]}}, freq_reg};
  wire signed [POS_W-1:0] prop_wide28 = {{(POS_W - 22) {gain_prop_reg[21]}}, gain_prop_reg};
  wire signed [POS_W-1:0] step_mid = freq_wide <<< LOG_NSYM;
  wire signed [POS_W-1:0] step_less = (freq_wide <<< LOG_NSYM) - freq_wide - (28'sd1 <<< 25);
  wire signed [POS_W-1:0] step_more = (freq_wide <<< LOG_NSYM) + freq_wide + (28'sd1 <<< 25);
  wire signed [POS_W-1:0] move_less = (freq_wide <<< LOG_NSYM) - freq_wide - (28'sd1 <<< 25) -
      prop_wide28;
  wire signed [POS_W-1:0] move_mid = (freq_wide <<< LOG_NSYM) - prop_wide28;
  wire signed [POS_W-1:0] move_more = (freq_wide <<< LOG_NSYM) + freq_wide + (28'sd1 <<< 25) -
      prop_wide28;

  reg signed [POS_W-1:0] step_less_reg;
  reg signed [POS_W-1:0] step_mid_reg;
  reg signed [POS_W-1:0] step_more_reg;
  reg step_hold_reg;
  reg signed [POS_W-1:0] move_less_reg;
  reg signed [POS_W-1:0] move_mid_reg;
  reg signed [POS_W-1:0] move_more_reg;
  reg signed [F_W-1:0] freq_lay_reg;
  reg live0_reg;

  wire signed [POS_W-1:0] ahead_less = pos_reg + step_less_reg;
  wire signed [POS_W-1:0] ahead_mid = pos_reg + step_mid_reg;
  wire [CNT_W-1:0]        count_now = !ahead_less[POS_W-1] ? NSYM[CNT_W-1:0] - 1'b1 :
      !ahead_mid[POS_W-1] ? NSYM[CNT_W-1:0] : NSYM[CNT_W-1:0] + 1'b1;
  wire signed [POS_W-1:0] next_less = step_hold_reg ? step_less_reg : move_less_reg;
  wire signed [POS_W-1:0] next_mid = step_hold_reg ? step_mid_reg : move_mid_reg;
  wire signed [POS_W-1:0] next_more = step_hold_reg ? step_more_reg : move_more_reg;
  wire signed [POS_W-1:0] pos_sum = pos_reg + (!ahead_less[POS_W-1] ? next_less :
      !ahead_mid[POS_W-1] ? next_mid : next_more);

  // The half-symbol step moves the NCO by one sample, back when the next symbol lies a sample or
  // more into the window and forward otherwise, so the position stays inside its range. Only the
  // integer bits change, so it adds a 4-bit step behind the position sum.
  wire [POS_W-FRAC-1:0] pos_whole = pos_sum[POS_W-1:FRAC];
  wire [POS_W-FRAC-1:0] pos_whole_half = (pos_sum >= POS_HALF) ? pos_whole - 1'b1 : pos_whole + 1'b1;
  wire signed [POS_W-1:0] pos_next = half_move_reg ? {pos_whole_half, pos_sum[FRAC-1:0]} : pos_sum;

  // Stage 0: input vector and NCO
  reg [NS*CW-1:0] cur_x_reg;
  reg [NS*CW-1:0] cur_y_reg;
  reg [TAIL*CW-1:0] prev_x_reg;
  reg [TAIL*CW-1:0] prev_y_reg;
  reg cur_susp_reg;
  reg prev_susp_reg;

  always @(posedge gclk) begin
    if (clear) begin
      live0_reg <= 1'b0;
      pos_reg <= {POS_W{1'b0}};
      freq_reg <= {F_W{1'b0}};
      freq_mean_reg <= {MEAN_W{1'b0}};
      freq_lay_reg <= {F_W{1'b0}};
      step_less_reg <= {POS_W{1'b0}};
      step_mid_reg <= {POS_W{1'b0}};
      step_more_reg <= {POS_W{1'b0}};
      step_hold_reg <= 1'b0;
      released_reg <= 1'b0;
      move_less_reg <= {POS_W{1'b0}};
      move_mid_reg <= {POS_W{1'b0}};
      move_more_reg <= {POS_W{1'b0}};
    end else begin
      live0_reg <= 1'b1;
      pos_reg <= live0_reg ? pos_next : {POS_W{1'b0}};
      freq_reg <= freq_next;
      if (!freewheel) begin
        freq_mean_reg <= freq_mean_next;
      end
      freq_lay_reg <= freq_reg;
      step_less_reg <= step_less;
      step_mid_reg <= step_mid;
      step_more_reg <= step_more;
      step_hold_reg <= mute;
      released_reg <= hold_reg && (released_reg || seq_freewheel);
      move_less_reg <= move_less;
      move_mid_reg <= move_mid;
      move_more_reg <= move_more;
    end
    prev_x_reg <= cur_x_reg[NS*CW-1:WIN_BASE*CW];
    prev_y_reg <= cur_y_reg[NS*CW-1:WIN_BASE*CW];
    prev_susp_reg <= cur_susp_reg;
  end

  // The vector before vector 0 is zero, so the first pairs after a clear are defined
  always @(posedge gclk) begin
    if (clear) begin
      cur_x_reg <= {NS * CW{1'b0}};
      cur_y_reg <= {NS * CW{1'b0}};
      cur_susp_reg <= 1'b0;
    end else begin
      cur_x_reg <= in_x_data;
      cur_y_reg <= in_y_data;
      cur_susp_reg <= in_suspect;
    end
  end

  // Stages 1 to 3: slot positions
  reg        [  SPAN_W-1:0] buf1_x_reg;
  reg        [  SPAN_W-1:0] buf1_y_reg;
  reg        [  SPAN_W-1:0] buf2_x_reg;
  reg        [  SPAN_W-1:0] buf2_y_reg;
  reg        [  SPAN_W-1:0] buf3_x_reg;
  reg        [  SPAN_W-1:0] buf3_y_reg;
  reg        [OFFSET_W-1:0] pos1_reg;
  reg        [OFFSET_W-1:0] pos2_reg;
  reg signed [     F_W-1:0] freq1_reg;
  reg        [   CNT_W-1:0] count_reg  [1:11];
  reg                       susp_reg   [1:11];
  reg        [        11:1] live_reg;

  always @(posedge gclk) begin
    buf1_x_reg <= {cur_x_reg, prev_x_reg};
    buf1_y_reg <= {cur_y_reg, prev_y_reg};
    buf2_x_reg <= buf1_x_reg;
    buf2_y_reg <= buf1_y_reg;
    buf3_x_reg <= buf2_x_reg;
    buf3_y_reg <= buf2_y_reg;
    pos1_reg <= pos_reg[OFFSET_W-1:0];
    pos2_reg <= pos1_reg;
    freq1_reg <= freq_lay_reg;
    count_reg[1] <= count_now;
    susp_reg[1] <= cur_susp_reg || prev_susp_reg;
  end

  integer stage;
  always @(posedge gclk) begin
    for (stage = 2; stage <= 11; stage = stage + 1) begin
      count_reg[stage] <= count_reg[stage-1];
      susp_reg[stage]  <= susp_reg[stage-1];
    end
  end

  always @(posedge gclk) begin
    if (clear) begin
      live_reg <= 11'd0;
    end else begin
      live_reg <= {live_reg[10:1], live0_reg};
    end
  end

  // Slot offsets from 2i: the product i*f, then pos + i*f. The integer part of the offset is -1
  // to 2 at any frequency the loop can reach, so a slot takes its taps from a window of eight
  // samples that starts at buffer index NS - 6 + 2i. The window of the last slot runs two samples
  // past the buffer, which are zero.
  wire [PAIR_W*SLOTS-1:0] pairs11;
  wire [SPAN_W+2*CW-1:0] window3_x = {{(2 * CW) {1'b0}}, buf3_x_reg};
  wire [SPAN_W+2*CW-1:0] window3_y = {{(2 * CW) {1'b0}}, buf3_y_reg};
  wire [OFFSET_W-1:0] pos2_offset = pos2_reg + START_ONE;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      localparam signed [7:0] SLOT = i;
      reg signed [IFP_W-1:0] ifp2_reg;
      reg [1:0] start3_reg;
      reg [9:0] mu3_reg;

      // Offset bits below mu only serve the carry
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [OFFSET_W-1:0] offset = pos2_offset + {{(OFFSET_W - IFP_W) {ifp2_reg[IFP_W-1]}}, ifp2_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge gclk) begin
        ifp2_reg <= freq1_reg * SLOT;
        start3_reg <= offset[FRAC+1:FRAC];
        mu3_reg <= offset[FRAC-1:FRAC-10];
      end

      wire [CW-1:0] sym_x;
      wire [CW-1:0] mid_x;
      wire [CW-1:0] sym_y;
      wire [CW-1:0] mid_y;

      tg_tr_farrow u_farrow (
          .gclk    (gclk),
          .start   (start3_reg),
          .mu      (mu3_reg),
          .window_x(window3_x[2*i*CW+:WINDOW*CW]),
          .window_y(window3_y[2*i*CW+:WINDOW*CW]),
          .sym_x   (sym_x),
          .mid_x   (mid_x),
          .sym_y   (sym_y),
          .mid_y   (mid_y)
      );

      assign pairs11[i*PAIR_W+:PAIR_W] = {mid_y, sym_y, mid_x, sym_x};
    end
  endgenerate

  // Lock thresholds, registered as they come from the register block
  reg [15:0] lock_on_reg;
  reg [15:0] lock_off_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_on_reg  <= 16'd0;
      lock_off_reg <= 16'd0;
    end else begin
      lock_on_reg  <= cfg_lock_on;
      lock_off_reg <= cfg_lock_off;
    end
  end

  // Stages 12 to 18: tone sums
  wire         tones_live;
  wire [287:0] tone_sums;
  wire [ 22:0] power_sum;
  wire signed [22:0] contrast_sum;

  tg_tr_tones #(
      .NS(NS)
  ) u_tones (
      .gclk     (gclk),
      .clear    (clear),
      .in_live  (live_reg[11]),
      .count    (count_reg[11]),
      .pairs    (pairs11),
      .out_live (tones_live),
      .tone_sums(tone_sums),
      .power_sum(power_sum),
      .contrast_sum(contrast_sum)
  );

  // Stages 19 to 27: determinant, rotation and lock metric
  wire                     detector_live;
  wire signed [TONE_W-1:0] detector;
  wire signed [TONE_W-1:0] rotation;
  wire                     metric_live;
  wire                     tone_steady;
  wire                     tone_unsteady;
  wire                     wrong_half;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      41:0] coherent;
  wire        [      41:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_tr_determinant #(
      .NS(NS)
  ) u_determinant (
      .gclk         (gclk),
      .clear        (clear),
      .in_live      (tones_live),
      .hold         (seq_freewheel),
      .flip         (half_move_reg),
      .tone_sums    (tone_sums),
      .lock_on      (lock_on_reg),
      .lock_off     (lock_off_reg),
      .detector_live(detector_live),
      .detector     (detector),
      .rotation     (rotation),
      .metric_live  (metric_live),
      .steady       (tone_steady),
      .unsteady     (tone_unsteady),
      .wrong_half   (wrong_half),
      .coherent     (coherent),
      .magnitude    (magnitude)
  );

  // Stage 25: loop error with the centroid term, whose product is registered with the vector
  // before so that it stays off the error path. Its inputs are registered first because they
  // come straight from other units.
  reg signed [7:0] centroid_in_reg;
  reg [7:0] centroid_weight_reg;
  reg centroid_on_reg;
  reg signed [17:0] centroid_term_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      centroid_in_reg <= 8'sd0;
      centroid_weight_reg <= 8'd0;
      centroid_on_reg <= 1'b0;
    end else begin
      centroid_in_reg <= mimo_centroid;
      centroid_weight_reg <= cfg_centroid_weight;
      centroid_on_reg <= mimo_lock;
    end
  end

  always @(posedge gclk) begin
    centroid_term_reg <= centroid_on_reg ?
        (centroid_in_reg * $signed({1'b0, centroid_weight_reg})) <<< 2 : 18'sd0;
  end

  wire signed [ERR_W:0] err_wide = {{(ERR_W + 1 - TONE_W) {detector[TONE_W-1]}}, detector} +
      {{(ERR_W + 1 - 18) {centroid_term_reg[17]}}, centroid_term_reg};
  wire signed [ERR_W-1:0] err_sat = (err_wide > ERR_MAX) ? ERR_MAX[ERR_W-1:0] :
      (err_wide < -ERR_MAX) ? -ERR_MAX[ERR_W-1:0] : err_wide[ERR_W-1:0];
  wire signed [TONE_W-1:0] turn_scaled = rotation >>> TURN_SHIFT;

  always @(posedge gclk) begin
    if (clear) begin
      err_reg  <= {ERR_W{1'b0}};
      turn_reg <= {TONE_W{1'b0}};
    end else begin
      err_reg  <= detector_live ? err_sat : {ERR_W{1'b0}};
      turn_reg <= detector_live ? turn_scaled : {TONE_W{1'b0}};
    end
  end

  // Lock detector, advancing with the loop but kept on the free clock so that re-packer errors
  // reach it in any cycle
  wire advance = in_valid && !clear;
  wire repack_error;

  // Signal power, checked in step with the threshold products
  reg [QS_W-1:0] power_smooth_reg;
  reg [16:0] pm19_reg;
  reg power_ok20_reg;
  reg power_ok21_reg;
  wire [16:0] pm_full = power_smooth_reg[QS_W-1:12];

  always @(posedge clk) begin
    if (clear) begin
      power_smooth_reg <= {QS_W{1'b0}};
    end else if (advance) begin
      if (tones_live) begin
        power_smooth_reg <= power_smooth_reg - (power_smooth_reg >> 6) + {{(QS_W - 23) {1'b0}}, power_sum};
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      pm19_reg <= pm_full;
      power_ok20_reg <= pm19_reg >= MIN_POWER;
      power_ok21_reg <= power_ok20_reg;
    end
  end

  // Amplitude contrast. Where the symbol instants carry more L1 amplitude than the midpoints, as
  // in QPSK away from a rotation near 45 degrees, its ratio is far less noisy than Q's, so the lock
  // falls only when both ratios are below the release level. Once the contrast has been steady
  // under lock, a short run of Q suffices, so a clock step drops the lock before the later stages
  // fail.
  wire amplitude_steady;
  wire amplitude_unsteady;
  reg amplitude_seen_reg;

  tg_tr_coherence #(
      .NS(NS)
  ) u_amplitude (
      .clk     (clk),
      .clear   (clear),
      .advance (advance),
      .live    (tones_live),
      .contrast(contrast_sum),
      .lock_on (lock_on_reg),
      .lock_off(lock_off_reg),
      .steady  (amplitude_steady),
      .unsteady(amplitude_unsteady)
  );

  // Decisions. A freewheel command drops the lock and restarts the warm-up, because the metric
  // is held then and a warm restart must see the returning signal before it locks.
  // While timing is locked and the equalizer is not, a sum tone that points half a symbol away
  // for 64 decisions in a row steps the NCO by one sample.
  reg [8:0] warm_reg;
  reg [HALF_W-1:0] wrong_count_reg;
  wire decide = advance && metric_live;
  reg [RUN_W-1:0] steady_run_reg;
  reg [RUN_W-1:0] unsteady_run_reg;
  wire [RUN_W-1:0] steady_run = !tone_steady ? {RUN_W{1'b0}} :
      (steady_run_reg == RUN_FULL) ? RUN_FULL : steady_run_reg + 1'b1;
  wire [RUN_W-1:0] unsteady_run = !tone_unsteady ? {RUN_W{1'b0}} :
      (unsteady_run_reg == RUN_FULL) ? RUN_FULL : unsteady_run_reg + 1'b1;
  wire lock_rise = !lock_reg && (warm_reg >= WARM) && power_ok21_reg && (steady_run == RUN_FULL);
  wire [RUN_W-1:0] fall_run = amplitude_seen_reg ? RUN_SHORT : RUN_FULL;
  wire lock_fall = lock_reg && (!power_ok21_reg || ((unsteady_run >= fall_run) && amplitude_unsteady) ||
      seq_freewheel);

  // The metric of a noisy QPSK signal at NS = 8 crosses the release level for a few tens of
  // vectors at a time, so both decisions need a run of RUN_FULL agreeing comparisons
  always @(posedge clk) begin
    if (clear) begin
      steady_run_reg   <= {RUN_W{1'b0}};
      unsteady_run_reg <= {RUN_W{1'b0}};
    end else if (decide) begin
      steady_run_reg   <= steady_run;
      unsteady_run_reg <= unsteady_run;
    end
  end
  wire half_test = lock_reg && !centroid_on_reg && wrong_half;
  assign half_step = decide && half_test && (wrong_count_reg == HALF_LAST);

  always @(posedge clk) begin
    if (clear) begin
      wrong_count_reg <= {HALF_W{1'b0}};
    end else if (decide) begin
      wrong_count_reg <= (half_test && !half_step) ? wrong_count_reg + 1'b1 : {HALF_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      lock_reg <= 1'b0;
      hold_reg <= 1'b0;
      warm_reg <= 9'd0;
      amplitude_seen_reg <= 1'b0;
    end else if (repack_error) begin
      lock_reg <= 1'b0;
      hold_reg <= 1'b1;
      warm_reg <= 9'd0;
      amplitude_seen_reg <= 1'b0;
    end else if (decide) begin
      if (lock_fall) begin
        lock_reg <= 1'b0;
        hold_reg <= 1'b1;
        warm_reg <= 9'd0;
        amplitude_seen_reg <= 1'b0;
      end else begin
        if (lock_reg && amplitude_steady) begin
          amplitude_seen_reg <= 1'b1;
        end
        if (lock_rise) begin
          lock_reg <= 1'b1;
          hold_reg <= 1'b0;
        end
        if (seq_freewheel) begin
          warm_reg <= 9'd0;
        end else if (warm_reg < WARM) begin
          warm_reg <= warm_reg + 9'd1;
        end
      end
    end
  end

  // Port copies of the lock and the integrator on the free clock, with no reader but the port.
  // Behind the loop's fan-out or the clock gate the clock tree alone would use up the output
  // budget, and the keep stops synthesis from joining them with their twins.
  wire lock_next = !clear && !repack_error &&
      (decide ? (lock_reg ? !lock_fall : lock_rise) : lock_reg);
  (* keep *) reg lock_out_reg;
  (* keep *) reg signed [F_W-1:0] freq_out_reg;

  always @(posedge clk) begin
    lock_out_reg <= lock_next;
    if (clear) begin
      freq_out_reg <= {F_W{1'b0}};
    end else if (in_valid) begin
      freq_out_reg <= freq_next;
    end
  end

  // Re-packer
  wire pairs_suspect = susp_reg[11] || !lock_reg || freewheel;

  tg_tr_repack #(
      .NS(NS)
  ) u_repack (
      .clk        (clk),
      .clear      (clear),
      .wr_en      (advance && live_reg[11]),
      .wr_count   (count_reg[11]),
      .wr_pairs   (pairs11),
      .wr_suspect (pairs_suspect),
      .out_valid  (out_valid),
      .out_suspect(out_suspect),
      .out_x_data (out_x_data),
      .out_y_data (out_y_data),
      .overflow   (repack_overflow),
      .underflow  (repack_underflow),
      .fill       (repack_fill)
  );

  assign repack_error = repack_overflow || repack_underflow;
  assign tr_lock = lock_out_reg;
  assign tr_freq = freq_out_reg;

endmodule

