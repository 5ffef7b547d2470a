// Determinant timing detector. The eight tone sums of a vector are scaled to 16 bits and each
// complex tone is multiplied by its smoothed value from the vectors before, which gives
// Q = Ts^2 - Vx^2 - Vd^2 - Vc^2 with noise that enters only once. The quadrature part of Q,
// shifted by a power of two taken from the smoothed block magnitude of Q (or from the sum tone's
// power where Q vanishes), plus a term of the sum tone that turns once per symbol, is the
// detector output. The same products give a rotation
// measure for acquisition, and the in-phase part of Q against its block magnitude is the lock
// metric. The smoothers hold while the sequencer freewheels.
module tg_tr_determinant #(
    parameter NS = 128
) (
    input  wire               gclk,
    input  wire               clear,
    input  wire               in_live,
    input  wire               hold,
    input  wire               flip,
    input  wire [      287:0] tone_sums,
    input  wire [       15:0] lock_on,
    input  wire [       15:0] lock_off,
    output wire               detector_live,
    output wire signed [15:0] detector,
    output wire signed [15:0] rotation,
    output wire               metric_live,
    output wire               steady,
    output wire               unsteady,
    output wire               wrong_half,
    output wire signed [41:0] coherent,
    output wire        [41:0] magnitude
);

  localparam NSYM = NS / 2;
  localparam LOG_NSYM = $clog2(NSYM);
  localparam SUM_W = 36;
  localparam TONE_W = 16;
  localparam TONE_MAX = (1 << (TONE_W - 1)) - 1;
  localparam TONE_SHIFT = LOG_NSYM + 4;
  localparam SMOOTH_SHIFT = (LOG_NSYM < 6) ? 8 - LOG_NSYM : 2;
  localparam SMOOTH_W = TONE_W + SMOOTH_SHIFT;
  localparam PROD_W = 2 * TONE_W;
  localparam Q_W = 36;
  localparam BLOCK_LOG = (LOG_NSYM < 6) ? 6 - LOG_NSYM : 1;
  localparam BLOCK_W = BLOCK_LOG;
  localparam BLOCK_SUM_W = Q_W + BLOCK_LOG;
  localparam MEAN_W = 42;
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SHIFT_START = 5'd15;
  localparam NORM_BITS = 8;
  localparam DN_W = NORM_BITS + 2;
  localparam [MEAN_W-1:0] DN_MAX = (1 << DN_W) - 1;
  localparam SINGLE_W = 2 * TONE_W + 2;
  localparam ROOT_EXTRA = 2;
  localparam TONE_FLOOR_LOG = 20;
  localparam TONE_POWER_SHIFT = 2;

  genvar k;
  integer n;
  integer stage;
  integer term;
  integer bit_index;

  // Stage 19: tones of the vector at 16 bits
  reg signed [TONE_W-1:0] tone19_reg[0:7];
  reg [8:0] live_reg;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_scale
      wire signed [SUM_W-1:0] sum = tone_sums[k*SUM_W+:SUM_W];
      wire signed [SUM_W-1:0] scaled = sum >>> TONE_SHIFT;
      always @(posedge gclk) begin
        tone19_reg[k] <= (scaled > TONE_MAX) ? TONE_MAX[TONE_W-1:0] :
            (scaled < -TONE_MAX) ? -TONE_MAX[TONE_W-1:0] : scaled[TONE_W-1:0];
      end
    end
  endgenerate

  always @(posedge gclk) begin
    if (clear) begin
      live_reg <= 9'd0;
    end else begin
      live_reg <= {live_reg[7:0], in_live};
    end
  end

  // Stage 20: tone smoothers, and the products of each tone with the smoothed one as two halves.
  // The products take the smoothed tones as they were before the previous vector was added,
  // because the first slot of a vector reuses the last samples of the one before, and that
  // shared noise would bias the quadrature part of Q by several times its signal at NS = 8.
  // The first vector sampled after a half-symbol step of the NCO has every tone turned by half a
  // cycle. The smoothers are negated as it arrives, and so is the smoothed tone of its own
  // products, because Q would otherwise change sign until the smoothers had caught up.
  reg signed [SMOOTH_W-1:0] smooth_reg[0:7];
  reg signed [TONE_W-1:0] smooth_prev_reg[0:7];
  reg signed [TONE_W-1:0] smoothed_reg[0:7];
  wire signed [TONE_W-1:0] smoothed[0:7];
  reg [19:0] flip_reg;
  wire flip_now = flip_reg[19];
  wire flip_soon = flip_reg[18];
  wire smooth_update = live_reg[0] && !hold;

  always @(posedge gclk) begin
    if (clear) begin
      flip_reg <= 20'd0;
    end else begin
      flip_reg <= {flip_reg[18:0], flip};
    end
  end

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_smooth
      wire signed [SMOOTH_W-1:0] base = flip_now ? -smooth_reg[k] : smooth_reg[k];
      wire signed [TONE_W-1:0] held_next = smooth_update ? base[SMOOTH_W-1:SMOOTH_SHIFT] :
          smooth_prev_reg[k];
      assign smoothed[k] = smoothed_reg[k];
      always @(posedge gclk) begin
        if (clear) begin
          smooth_reg[k] <= {SMOOTH_W{1'b0}};
          smooth_prev_reg[k] <= {TONE_W{1'b0}};
        end else if (smooth_update) begin
          smooth_prev_reg[k] <= base[SMOOTH_W-1:SMOOTH_SHIFT];
          smooth_reg[k] <= base - (base >>> SMOOTH_SHIFT) +
              $signed({{(SMOOTH_W - TONE_W) {tone19_reg[k][TONE_W-1]}}, tone19_reg[k]});
        end
      end

      // The negated copy for a flip is formed a vector ahead, to keep the negation off the
      // multiplier inputs
      always @(posedge gclk) begin
        if (clear) begin
          smoothed_reg[k] <= {TONE_W{1'b0}};
        end else begin
          smoothed_reg[k] <= !flip_soon ? held_next : (held_next == -TONE_MAX - 1) ? TONE_MAX[TONE_W-1:0] :
              -held_next;
        end
      end
    end
  endgenerate

  // Product k of tone k/4, with p = k mod 4: 0 = re*re, 1 = im*im, 2 = re*im, 3 = im*re, the
  // first factor being the new tone. Products 16 and 17 are the squared in-phase and quadrature
  // parts of the smoothed sum tone. Each product is formed as an upper part times 256 plus a
  // lower part.
  reg signed [TONE_W+7:0] high20_reg[0:17];
  reg signed [TONE_W+8:0] low20_reg[0:17];

  generate
    for (k = 0; k < 18; k = k + 1) begin : g_products
      localparam T = k / 4;
      localparam P = k % 4;
      localparam RE = (T < 4) ? T : 0;
      localparam IM = RE + 4;
      wire signed [TONE_W-1:0] a = (k == 16) ? smoothed[0] : (k == 17) ? smoothed[4] :
          ((P == 0) || (P == 2)) ? tone19_reg[RE] : tone19_reg[IM];
      wire signed [TONE_W-1:0] b = (k == 16) ? smoothed[0] : (k == 17) ? smoothed[4] :
          ((P == 0) || (P == 3)) ? smoothed[RE] : smoothed[IM];
      always @(posedge gclk) begin
        high20_reg[k] <= a * $signed(b[TONE_W-1:8]);
        low20_reg[k] <= a * $signed({1'b0, b[7:0]});
      end
    end
  endgenerate

  reg signed [PROD_W-1:0] square21_reg;
  reg signed [PROD_W-1:0] square_im21_reg;

  always @(posedge gclk) begin
    square21_reg <= ({{(PROD_W - TONE_W - 8) {high20_reg[16][TONE_W+7]}}, high20_reg[16]} <<< 8) +
        {{(PROD_W - TONE_W - 9) {low20_reg[16][TONE_W+8]}}, low20_reg[16]};
    square_im21_reg <= ({{(PROD_W - TONE_W - 8) {high20_reg[17][TONE_W+7]}}, high20_reg[17]} <<< 8) +
        {{(PROD_W - TONE_W - 9) {low20_reg[17][TONE_W+8]}}, low20_reg[17]};
  end

  // Stage 21: the differences and sums of Q's terms, on the upper and lower parts apart. Put
  // together only in stage 22, each carry chain stays near 26 bits, where the difference of two
  // whole products was one chain of 33 bits that missed the clock.
  localparam PART_W = TONE_W + 10;

  reg signed [PART_W-1:0] re_high21_reg[0:3];
  reg signed [PART_W-1:0] re_low21_reg[0:3];
  reg signed [PART_W-1:0] im_high21_reg[0:3];
  reg signed [PART_W-1:0] im_low21_reg[0:3];
  reg signed [PART_W-1:0] turn_high21_reg[0:3];
  reg signed [PART_W-1:0] turn_low21_reg[0:3];

  function signed [PART_W-1:0] high_part;
    input signed [TONE_W+7:0] value;
    begin
      high_part = {{(PART_W - TONE_W - 8) {value[TONE_W+7]}}, value};
    end
  endfunction

  function signed [PART_W-1:0] low_part;
    input signed [TONE_W+8:0] value;
    begin
      low_part = {{(PART_W - TONE_W - 9) {value[TONE_W+8]}}, value};
    end
  endfunction

  function signed [PROD_W:0] join_parts;
    input signed [PART_W-1:0] high;
    input signed [PART_W-1:0] low;
    begin
      join_parts = ($signed({{(PROD_W + 1 - PART_W) {high[PART_W-1]}}, high}) <<< 8) +
          $signed({{(PROD_W + 1 - PART_W) {low[PART_W-1]}}, low});
    end
  endfunction

  // Stages 22 and 23: Q and the rotation measure. Tone 0 is the sum, 1 to 3 the projections.
  reg signed [PROD_W:0] q_re22_reg[0:3];
  reg signed [PROD_W:0] q_im22_reg[0:3];
  reg signed [PROD_W:0] turn22_reg[0:3];
  reg signed [PROD_W-1:0] square22_reg;
  reg signed [Q_W-1:0] q_re23_reg;
  reg signed [Q_W-1:0] q_im23_reg;
  reg signed [Q_W-1:0] turn23_reg;
  reg [PROD_W-1:0] square23_reg;
  reg [PROD_W-1:0] power22_reg;
  reg [PROD_W-1:0] power23_reg;
  reg negative22_reg;
  reg negative23_reg;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_tone_products
      always @(posedge gclk) begin
        re_high21_reg[k] <= high_part(high20_reg[4*k]) - high_part(high20_reg[4*k+1]);
        re_low21_reg[k] <= low_part(low20_reg[4*k]) - low_part(low20_reg[4*k+1]);
        im_high21_reg[k] <= high_part(high20_reg[4*k+2]) + high_part(high20_reg[4*k+3]);
        im_low21_reg[k] <= low_part(low20_reg[4*k+2]) + low_part(low20_reg[4*k+3]);
        turn_high21_reg[k] <= high_part(high20_reg[4*k+3]) - high_part(high20_reg[4*k+2]);
        turn_low21_reg[k] <= low_part(low20_reg[4*k+3]) - low_part(low20_reg[4*k+2]);
        q_re22_reg[k] <= join_parts(re_high21_reg[k], re_low21_reg[k]);
        q_im22_reg[k] <= join_parts(im_high21_reg[k], im_low21_reg[k]);
        turn22_reg[k] <= join_parts(turn_high21_reg[k], turn_low21_reg[k]);
      end
    end
  endgenerate

  function signed [Q_W-1:0] widen;
    input signed [PROD_W:0] value;
    begin
      widen = {{(Q_W - PROD_W - 1) {value[PROD_W]}}, value};
    end
  endfunction

  reg signed [TONE_W-1:0] sum_tone20_reg;
  reg signed [TONE_W-1:0] sum_tone21_reg;

  always @(posedge gclk) begin
    sum_tone20_reg <= smoothed[0];
    sum_tone21_reg <= sum_tone20_reg;
    square22_reg <= square21_reg;
    power22_reg <= square21_reg + square_im21_reg;
    negative22_reg <= sum_tone21_reg[TONE_W-1];
    q_re23_reg <= widen(q_re22_reg[0]) - widen(q_re22_reg[1]) - widen(q_re22_reg[2]) - widen(q_re22_reg[3]);
    q_im23_reg <= widen(q_im22_reg[0]) - widen(q_im22_reg[1]) - widen(q_im22_reg[2]) - widen(q_im22_reg[3]);
    turn23_reg <= widen(turn22_reg[0]) + widen(turn22_reg[1]) + widen(turn22_reg[2]) + widen(turn22_reg[3]);
    square23_reg <= square22_reg;
    power23_reg <= power22_reg;
    negative23_reg <= negative22_reg;
  end

  // Stage 24: normalized detector and rotation, lock smoothers and the block magnitude
  reg [SHIFT_W-1:0] shift_reg;
  reg signed [TONE_W-1:0] detector24_reg;
  reg signed [TONE_W-1:0] rotation24_reg;
  reg signed [MEAN_W-1:0] coherent_reg;
  reg [MEAN_W-1:0] magnitude_reg;
  reg signed [BLOCK_SUM_W-1:0] block_re_reg;
  reg signed [BLOCK_SUM_W-1:0] block_im_reg;
  reg [BLOCK_W-1:0] block_index_reg;
  reg started_reg;
  reg [PROD_W-1:0] square24_reg;
  reg [PROD_W-1:0] power24_reg;
  reg negative24_reg;

  function signed [TONE_W-1:0] normalize;
    input signed [Q_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg signed [Q_W-1:0] shifted;
    begin
      shifted = value >>> shift;
      normalize = (shifted > TONE_MAX) ? TONE_MAX[TONE_W-1:0] :
          (shifted < -TONE_MAX) ? -TONE_MAX[TONE_W-1:0] : shifted[TONE_W-1:0];
    end
  endfunction

  wire block_first = (block_index_reg == {BLOCK_W{1'b0}});
  wire block_last = &block_index_reg;
  wire signed [BLOCK_SUM_W-1:0] block_re_next = (block_first ? {BLOCK_SUM_W{1'b0}} : block_re_reg) +
      {{BLOCK_LOG{q_re23_reg[Q_W-1]}}, q_re23_reg};
  wire signed [BLOCK_SUM_W-1:0] block_im_next = (block_first ? {BLOCK_SUM_W{1'b0}} : block_im_reg) +
      {{BLOCK_LOG{q_im23_reg[Q_W-1]}}, q_im23_reg};
  wire [BLOCK_SUM_W-1:0] block_re_size = block_re_reg[BLOCK_SUM_W-1] ? -block_re_reg : block_re_reg;
  wire [BLOCK_SUM_W-1:0] block_im_size = block_im_reg[BLOCK_SUM_W-1] ? -block_im_reg : block_im_reg;
  // Bits below the block length only serve the carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BLOCK_SUM_W:0] block_size = {1'b0, block_re_size} + {1'b0, block_im_size};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MEAN_W-1:0] block_mean = {{(MEAN_W - BLOCK_SUM_W - 1 + BLOCK_LOG) {1'b0}}, block_size[BLOCK_SUM_W:BLOCK_LOG]};
  wire live23 = live_reg[4];
  wire block_done = live23 && !hold && block_last;

  // Stages 24 to 26: the single-period term. With the sum tone U, G Im t + Im(Q U*) turns once
  // per symbol with its zero at the principal-state midpoint, because the PDL offset of the sum
  // tone enters the two parts with opposite signs. It is scaled by about the square root of the
  // reference G (stage 25), so it fades with the sum tone where the DGD cancels it, and it joins
  // the quadrature part of Q three vectors late to keep it off the loop delay.
  reg [DN_W-1:0] magnitude25_reg;
  reg [DN_W-1:0] level25_reg;
  reg signed [TONE_W-1:0] gardner_reg[20:24];
  reg signed [TONE_W-1:0] sum_re_reg[20:24];
  reg signed [TONE_W-1:0] sum_im_reg[20:24];
  reg signed [TONE_W-1:0] q_re24_reg;
  reg signed [TONE_W-1:0] q_im24_reg;
  wire [SHIFT_W:0] root_shift;
  reg [SHIFT_W:0] root_shift_reg[24:26];
  reg [1:0] single_on_reg;
  reg signed [TONE_W+7:0] term_high25_reg[0:2];
  reg signed [TONE_W+8:0] term_low25_reg[0:2];
  reg signed [SINGLE_W-1:0] single26_reg;

  always @(posedge gclk) begin
    gardner_reg[20] <= tone19_reg[4];
    sum_re_reg[20] <= smoothed[0];
    sum_im_reg[20] <= smoothed[4];
    for (stage = 21; stage <= 24; stage = stage + 1) begin
      gardner_reg[stage] <= gardner_reg[stage-1];
      sum_re_reg[stage] <= sum_re_reg[stage-1];
      sum_im_reg[stage] <= sum_im_reg[stage-1];
    end
  end

  wire signed [TONE_W-1:0] level24 = {{(TONE_W - DN_W) {1'b0}}, level25_reg};
  wire signed [TONE_W-1:0] term_a[0:2];
  wire signed [TONE_W-1:0] term_b[0:2];
  assign term_a[0] = gardner_reg[24];
  assign term_b[0] = level24;
  assign term_a[1] = q_im24_reg;
  assign term_b[1] = sum_re_reg[24];
  assign term_a[2] = q_re24_reg;
  assign term_b[2] = sum_im_reg[24];

  function signed [SINGLE_W-1:0] assemble;
    input signed [TONE_W+7:0] high;
    input signed [TONE_W+8:0] low;
    begin
      assemble = ({{(SINGLE_W - TONE_W - 8) {high[TONE_W+7]}}, high} <<< 8) +
          {{(SINGLE_W - TONE_W - 9) {low[TONE_W+8]}}, low};
    end
  endfunction

  always @(posedge gclk) begin
    q_re24_reg <= normalize(q_re23_reg, shift_reg);
    q_im24_reg <= normalize(q_im23_reg, shift_reg);
    root_shift_reg[24] <= root_shift;
    root_shift_reg[25] <= root_shift_reg[24];
    root_shift_reg[26] <= root_shift_reg[25];
    for (term = 0; term < 3; term = term + 1) begin
      term_high25_reg[term] <= term_a[term] * $signed(term_b[term][TONE_W-1:8]);
      term_low25_reg[term] <= term_a[term] * $signed({1'b0, term_b[term][7:0]});
    end
  end

  always @(posedge gclk) begin
    if (clear) begin
      single_on_reg <= 2'd0;
      single26_reg <= {SINGLE_W{1'b0}};
    end else begin
      single_on_reg <= {single_on_reg[0], started_reg};
      single26_reg <= single_on_reg[1] ? assemble(term_high25_reg[0], term_low25_reg[0]) +
          assemble(term_high25_reg[1], term_low25_reg[1]) - assemble(term_high25_reg[2], term_low25_reg[2]) :
          {SINGLE_W{1'b0}};
    end
  end

  wire signed [SINGLE_W-1:0] single_scaled = single26_reg >>> root_shift_reg[26];
  wire signed [TONE_W-1:0] quadrature = normalize(q_im23_reg, shift_reg);
  wire signed [SINGLE_W:0] detector_sum = {{(SINGLE_W + 1 - TONE_W) {quadrature[TONE_W-1]}}, quadrature} +
      {single_scaled[SINGLE_W-1], single_scaled};

  always @(posedge gclk) begin
    detector24_reg <= (detector_sum > TONE_MAX) ? TONE_MAX[TONE_W-1:0] :
        (detector_sum < -TONE_MAX) ? -TONE_MAX[TONE_W-1:0] : detector_sum[TONE_W-1:0];
    rotation24_reg <= normalize(turn23_reg, shift_reg);
    square24_reg <= square23_reg;
    power24_reg <= power23_reg;
    negative24_reg <= negative23_reg;
  end

  // The block sums are taken in the vector after the block's last one, so the magnitude mean
  // is updated one vector late
  reg block_ready_reg;

  always @(posedge gclk) begin
    if (clear) begin
      coherent_reg <= {MEAN_W{1'b0}};
      magnitude_reg <= {MEAN_W{1'b0}};
      block_re_reg <= {BLOCK_SUM_W{1'b0}};
      block_im_reg <= {BLOCK_SUM_W{1'b0}};
      block_index_reg <= {BLOCK_W{1'b0}};
      block_ready_reg <= 1'b0;
      started_reg <= 1'b0;
    end else begin
      block_ready_reg <= block_done;
      if (live23 && !hold) begin
        coherent_reg <= coherent_reg - (coherent_reg >>> 6) +
            $signed({{(MEAN_W - Q_W) {q_re23_reg[Q_W-1]}}, q_re23_reg});
        block_re_reg <= block_re_next;
        block_im_reg <= block_im_next;
        block_index_reg <= block_index_reg + 1'b1;
      end
      // The first block loads the mean at once, so the normalization does not start from zero
      if (block_ready_reg) begin
        magnitude_reg <= started_reg ? magnitude_reg - (magnitude_reg >> 2) + block_mean : block_mean << 2;
        started_reg <= 1'b1;
      end
    end
  end

  // Stage 25: shifts from the reference, the normalized metric and the half-symbol test. The
  // reference is the magnitude mean, or a quarter of the smoothed sum tone's power where that is
  // larger. On a rank-one channel (one source on both inputs) Q is noise, and a shift from its
  // magnitude alone would raise the gain of q and of the single-period term without bound.
  wire [MEAN_W-1:0] magnitude_mean = magnitude_reg >> 2;
  wire signed [MEAN_W-1:0] coherent_mean = coherent_reg >>> 6;
  wire [MEAN_W-1:0] tone_power = {{(MEAN_W - PROD_W) {1'b0}}, power24_reg >> TONE_POWER_SHIFT};
  wire [MEAN_W-1:0] reference = (tone_power > magnitude_mean) ? tone_power : magnitude_mean;

  reg [SHIFT_W:0] leading;
  always @(*) begin
    leading = {(SHIFT_W + 1) {1'b0}};
    for (n = NORM_BITS; n < MEAN_W; n = n + 1) begin
      if (reference[n]) begin
        leading = n[SHIFT_W:0] - NORM_BITS[SHIFT_W:0];
      end
    end
  end

  reg [SHIFT_W:0] highest;
  always @(*) begin
    highest = {(SHIFT_W + 1) {1'b0}};
    for (bit_index = 0; bit_index < MEAN_W; bit_index = bit_index + 1) begin
      if (reference[bit_index]) begin
        highest = bit_index[SHIFT_W:0];
      end
    end
  end
  assign root_shift = (highest >> 1) + ROOT_EXTRA[SHIFT_W:0];

  wire [SHIFT_W-1:0] shift_next = started_reg ? ((leading > 31) ? 5'd31 : leading[SHIFT_W-1:0]) :
      SHIFT_START;

  reg signed [TONE_W-1:0] coherent25_reg;
  reg wrong25_reg;
  reg tone25_reg;

  wire signed [MEAN_W-1:0] coherent_shifted = coherent_mean >>> shift_reg;
  wire [MEAN_W-1:0] magnitude_shifted = magnitude_mean >> shift_reg;
  wire [MEAN_W-1:0] reference_shifted = reference >> shift_reg;

  always @(posedge gclk) begin
    if (clear) begin
      shift_reg <= SHIFT_START;
    end else begin
      shift_reg <= shift_next;
    end
    coherent25_reg <= (coherent_shifted > TONE_MAX) ? TONE_MAX[TONE_W-1:0] :
        (coherent_shifted < -TONE_MAX) ? -TONE_MAX[TONE_W-1:0] : coherent_shifted[TONE_W-1:0];
    magnitude25_reg <= (magnitude_shifted > DN_MAX) ? DN_MAX[DN_W-1:0] : magnitude_shifted[DN_W-1:0];
    level25_reg <= (reference_shifted > DN_MAX) ? DN_MAX[DN_W-1:0] : reference_shifted[DN_W-1:0];
    wrong25_reg <= negative24_reg && ({{(MEAN_W - PROD_W) {1'b0}}, square24_reg} >= (magnitude_mean >> 2));
    tone25_reg <= |magnitude_mean[MEAN_W-1:TONE_FLOOR_LOG];
  end

  // Stages 26 and 27: threshold products and the comparisons. Below the tone floor the ratio
  // of two near-zero sums means nothing, so it counts as unsteady.
  reg signed [TONE_W+16:0] level26_reg;
  reg [DN_W+15:0] on26_reg;
  reg [DN_W+15:0] off26_reg;
  reg tone26_reg;
  reg steady27_reg;
  reg unsteady27_reg;

  always @(posedge gclk) begin
    level26_reg <= $signed({coherent25_reg, 17'd0}) >>> 1;
    on26_reg <= magnitude25_reg * lock_on;
    off26_reg <= magnitude25_reg * lock_off;
    tone26_reg <= tone25_reg;
    steady27_reg <= tone26_reg &&
        (level26_reg >= $signed({{(TONE_W - DN_W + 1) {1'b0}}, on26_reg}));
    unsteady27_reg <= !tone26_reg ||
        (level26_reg < $signed({{(TONE_W - DN_W + 1) {1'b0}}, off26_reg}));
  end

  assign detector_live = live_reg[5];
  assign detector = detector24_reg;
  assign rotation = rotation24_reg;
  assign metric_live = live_reg[8];
  assign steady = steady27_reg;
  assign unsteady = unsteady27_reg;
  assign wrong_half = wrong25_reg;
  assign coherent = coherent_reg;
  assign magnitude = magnitude_reg;

endmodule
