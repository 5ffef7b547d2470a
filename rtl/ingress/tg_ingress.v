`include "tg_defs.vh"

// ADC front end. The four lanes are deskewed, DC-corrected and orthonormalized per polarization by
// a GSOP matrix whose coefficients come from window statistics on every eighth lane, then
// conjugated and swapped as configured. The datapath runs on the free clock and carries bubbles
// along with a fixed latency of eight cycles; statistics, DC and loss-of-signal state move only on
// valid vectors.
module tg_ingress #(
    parameter NS = 128
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_adc_valid,
    input  wire [  NS*`TG_ADC_W-1:0] s_adc_xi_data,
    input  wire [  NS*`TG_ADC_W-1:0] s_adc_xq_data,
    input  wire [  NS*`TG_ADC_W-1:0] s_adc_yi_data,
    input  wire [  NS*`TG_ADC_W-1:0] s_adc_yq_data,
    input  wire [              15:0] cfg_deskew,
    input  wire [               3:0] cfg_dc_shift,
    input  wire                      cfg_gsop_en,
    input  wire [               3:0] cfg_gsop_period,
    input  wire                      cfg_conj,
    input  wire                      cfg_swap,
    input  wire [              15:0] cfg_los_threshold,
    input  wire [               4:0] cfg_los_window,
    input  wire                      seq_conj,
    input  wire                      seq_swap,
    output wire                      out_valid,
    output wire                      out_suspect,
    output wire [     NS*`TG_CW-1:0] out_x_data,
    output wire [     NS*`TG_CW-1:0] out_y_data,
    output wire                      los,
    output wire                      gsop_settled,
    output wire [$clog2(4*NS+1)-1:0] clip_samples
);

  localparam AW = `TG_ADC_W;
  localparam DW = `TG_DW;
  localparam LOG_NS = $clog2(NS);
  localparam NDEC = NS / 8;
  localparam LOG_NDEC = $clog2(NDEC);
  localparam HIST = 15;
  localparam DELAY_W = 4;
  localparam SUM_W = AW + LOG_NS;
  localparam DC_FRAC = 24;
  localparam DC_W = DC_FRAC + 8;
  localparam DIFF_W = DC_W + 2;
  localparam COEF_W = 16;
  localparam PROD_W = DW + COEF_W;
  localparam SQ_W = 2 * DW;
  localparam VSUM_W = SQ_W + LOG_NDEC + 1;
  localparam ACC_W = 48;
  localparam IDX_W = 23;
  localparam CLIP_W = $clog2(4 * NS + 1);
  localparam OUT_MAX = 2047;
  localparam FIXED_GAIN = 16'sd2048;
  localparam LANES = 4;

  localparam LANE_XI = 0;
  localparam LANE_XQ = 1;
  localparam LANE_YI = 2;
  localparam LANE_YQ = 3;

  genvar lane;
  genvar n;
  genvar j;

  // Input register
  reg             valid0_reg;
  reg [NS*AW-1:0] raw0_reg   [0:LANES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid0_reg <= 1'b0;
    end else begin
      valid0_reg <= s_adc_valid;
    end
    raw0_reg[LANE_XI] <= s_adc_xi_data;
    raw0_reg[LANE_XQ] <= s_adc_xq_data;
    raw0_reg[LANE_YI] <= s_adc_yi_data;
    raw0_reg[LANE_YQ] <= s_adc_yq_data;
  end

  // Clip count, six stages to meet the output
  localparam CLIP_STAGES = 6;
  wire [LANES*NS-1:0] clip_flags;
  wire [  CLIP_W-1:0] clip6_count;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_clip
      for (n = 0; n < NS; n = n + 1) begin : g_sample
        wire [AW-1:0] sample = raw0_reg[lane][n*AW+:AW];
        assign clip_flags[lane*NS+n] = (sample == 8'h80) || (sample == 8'h7F);
      end
    end
  endgenerate

  tg_ingress_count #(
      .IN_N  (LANES * NS),
      .OUT_W (CLIP_W),
      .STAGES(CLIP_STAGES)
  ) u_clip_count (
      .clk  (clk),
      .flags(clip_flags),
      .count(clip6_count)
  );

  // Deskew
  reg               valid1_reg;
  reg [HIST*AW-1:0] hist_reg   [0:LANES-1];
  reg [  NS*AW-1:0] skew1_reg  [0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_deskew
      wire [DELAY_W-1:0] delay = cfg_deskew[lane*DELAY_W+:DELAY_W];
      wire [DELAY_W-1:0] pick = HIST[DELAY_W-1:0] - delay;
      wire [(NS+HIST)*AW-1:0] extended = {raw0_reg[lane], hist_reg[lane]};

      always @(posedge clk) begin
        if (valid0_reg) begin
          hist_reg[lane] <= extended[NS*AW+:HIST*AW];
        end
      end

      for (n = 0; n < NS; n = n + 1) begin : g_sample
        // the 16 samples that sample n can take, oldest first
        wire [(HIST+1)*AW-1:0] taps = extended[n*AW+:(HIST+1)*AW];

        always @(posedge clk) begin
          skew1_reg[lane][n*AW+:AW] <= taps[pick*AW+:AW];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= valid0_reg;
    end
  end

  // Lane sums for the DC estimate
  reg                    valid2_reg;
  reg        [NS*AW-1:0] vec2_reg   [0:LANES-1];
  reg signed [SUM_W-1:0] sum2_reg   [0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_sum
      reg signed [SUM_W-1:0] lane_total;
      integer sum_index;
      always @(*) begin
        lane_total = {SUM_W{1'b0}};
        for (sum_index = 0; sum_index < NS; sum_index = sum_index + 1) begin
          lane_total = lane_total +
              {{(SUM_W - AW) {skew1_reg[lane][sum_index*AW+AW-1]}}, skew1_reg[lane][sum_index*AW+:AW]};
        end
      end

      always @(posedge clk) begin
        sum2_reg[lane] <= lane_total;
        vec2_reg[lane] <= skew1_reg[lane];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  // DC removal. The shift is registered on entry, because from tg_csr it arrives too late to
  // steer the shifter inside the one-cycle estimate loop.
  reg        [      3:0] dc_shift_reg;

  always @(posedge clk) begin
    dc_shift_reg <= cfg_dc_shift;
  end

  reg                    valid3_reg;
  reg        [NS*DW-1:0] vec3_reg   [0:LANES-1];
  reg signed [ DC_W-1:0] dc_reg     [0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_dc
      wire signed [DIFF_W-1:0] mean_scaled = {{(DIFF_W - SUM_W) {sum2_reg[lane][SUM_W-1]}}, sum2_reg[lane]} <<< (DC_FRAC - LOG_NS);
      wire signed [DIFF_W-1:0] dc_wide = {{(DIFF_W - DC_W) {dc_reg[lane][DC_W-1]}}, dc_reg[lane]};
      wire signed [DIFF_W-1:0] dc_step = (mean_scaled - dc_wide) >>> dc_shift_reg;
      // The estimate stays between its old value and the vector mean, and the rounded
      // estimate fits 12 bits, so the upper bits of both sums are sign copies
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIFF_W-1:0] dc_next = dc_wide + dc_step;
      wire signed [DC_W-1:0] dc_round = (dc_reg[lane] + (32'sd1 <<< (DC_FRAC - 3))) >>> (DC_FRAC - 2);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (!rst_n) begin
          dc_reg[lane] <= {DC_W{1'b0}};
        end else if (valid2_reg) begin
          dc_reg[lane] <= dc_next[DC_W-1:0];
        end
      end

      for (n = 0; n < NS; n = n + 1) begin : g_sub
        wire signed [DW-1:0] sample4 = {
          {(DW - AW - 2) {vec2_reg[lane][n*AW+AW-1]}}, vec2_reg[lane][n*AW+:AW], 2'b00
        };
        always @(posedge clk) begin
          vec3_reg[lane][n*DW+:DW] <= sample4 - dc_round[DW-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  // Window count and coefficient load
  reg [IDX_W-1:0] index3_reg;
  wire [IDX_W-1:0]         window_mask = ({{(IDX_W - 1) {1'b0}}, 1'b1} << ({1'b0, cfg_gsop_period} + 5'd8)) - 1'b1;
  wire window_last3 = valid3_reg && ((index3_reg & window_mask) == window_mask);
  wire window_early3 = !index3_reg[{1'b0, cfg_gsop_period}+5'd7];
  localparam EXPONENT_INT = 8 + LOG_NDEC;
  localparam [5:0] EXPONENT_BASE = EXPONENT_INT[5:0];
  wire        [       5:0] exponent = {2'b00, cfg_gsop_period} + EXPONENT_BASE;

  wire                     gsop_done;
  wire                     gsop_good;
  wire signed [COEF_W-1:0] pend_m11                                            [0:1];
  wire signed [COEF_W-1:0] pend_m21                                            [0:1];
  wire signed [COEF_W-1:0] pend_m22                                            [0:1];
  reg                      pending_good_reg;
  reg                      applied_reg;
  reg                      settled_reg;
  reg                      window_los_reg;
  reg                      early_los_reg;
  reg                      snap_los_reg;
  reg signed  [COEF_W-1:0] m11_reg                                             [0:1];
  reg signed  [COEF_W-1:0] m21_reg                                             [0:1];
  reg signed  [COEF_W-1:0] m22_reg                                             [0:1];

  wire load_matrix = window_last3 && pending_good_reg && !early_los_reg;

  integer                  pol_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      index3_reg <= {IDX_W{1'b0}};
      pending_good_reg <= 1'b0;
      applied_reg <= 1'b0;
      for (pol_index = 0; pol_index < 2; pol_index = pol_index + 1) begin
        m11_reg[pol_index] <= FIXED_GAIN;
        m21_reg[pol_index] <= 16'sd0;
        m22_reg[pol_index] <= FIXED_GAIN;
      end
    end else begin
      if (valid3_reg) begin
        index3_reg <= index3_reg + 1'b1;
      end
      if (gsop_done) begin
        pending_good_reg <= gsop_good && !snap_los_reg;
      end else if (window_last3) begin
        pending_good_reg <= 1'b0;
      end
      if (load_matrix) begin
        applied_reg <= 1'b1;
        for (pol_index = 0; pol_index < 2; pol_index = pol_index + 1) begin
          m11_reg[pol_index] <= pend_m11[pol_index];
          m21_reg[pol_index] <= pend_m21[pol_index];
          m22_reg[pol_index] <= pend_m22[pol_index];
        end
      end
    end
  end

  // The settled flag waits for the first vector that meets the new matrix, which may come several
  // bubbles after the load.
  always @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= 1'b0;
    end else if (valid2_reg && (applied_reg || load_matrix)) begin
      settled_reg <= 1'b1;
    end
  end

  // Matrix products, two stages
  reg             valid4_reg;
  reg             valid5_reg;
  reg             last4_reg;
  reg             last5_reg;
  reg             early4_reg;
  reg             early5_reg;
  reg             start_susp4_reg;
  reg             start_susp5_reg;

  reg             valid6_reg;
  reg             susp6_reg;
  reg [NS*DW-1:0] out6_reg        [0:LANES-1];

  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_matrix
      for (n = 0; n < NS; n = n + 1) begin : g_sample
        wire signed [DW-1:0] sample_i = vec3_reg[2*pol][n*DW+:DW];
        wire signed [DW-1:0] sample_q = vec3_reg[2*pol+1][n*DW+:DW];
        reg signed [PROD_W-1:0] p11_4_reg;
        reg signed [PROD_W-1:0] p21_4_reg;
        reg signed [PROD_W-1:0] p22_4_reg;
        reg signed [PROD_W-1:0] p11_5_reg;
        reg signed [PROD_W-1:0] p21_5_reg;
        reg signed [PROD_W-1:0] p22_5_reg;
        wire signed [PROD_W+1:0] sum_i = {{2{p11_5_reg[PROD_W-1]}}, p11_5_reg} + 30'sd512;
        wire signed [PROD_W+1:0] sum_q = {{2{p21_5_reg[PROD_W-1]}}, p21_5_reg} +
            {{2{p22_5_reg[PROD_W-1]}}, p22_5_reg} + 30'sd512;
        wire signed [PROD_W+1:0] scaled_i = sum_i >>> 10;
        wire signed [PROD_W+1:0] scaled_q = sum_q >>> 10;

        // The GSOP enable picks between products rather than coefficients, so that the
        // port reaches no multiplier
        always @(posedge clk) begin
          p11_4_reg <= cfg_gsop_en ? sample_i * m11_reg[pol] : sample_i * FIXED_GAIN;
          p21_4_reg <= cfg_gsop_en ? sample_i * m21_reg[pol] : $signed({PROD_W{1'b0}});
          p22_4_reg <= cfg_gsop_en ? sample_q * m22_reg[pol] : sample_q * FIXED_GAIN;
          p11_5_reg <= p11_4_reg;
          p21_5_reg <= p21_4_reg;
          p22_5_reg <= p22_4_reg;
          out6_reg[2*pol][n*DW+:DW] <= (scaled_i > OUT_MAX) ? 12'sd2047 :
              (scaled_i < -OUT_MAX) ? -12'sd2047 : scaled_i[DW-1:0];
          out6_reg[2*pol+1][n*DW+:DW] <= (scaled_q > OUT_MAX) ? 12'sd2047 :
              (scaled_q < -OUT_MAX) ? -12'sd2047 : scaled_q[DW-1:0];
        end
      end
    end
  endgenerate

  // Statistics on lanes 8j + ((k + floor(k/64)) mod 8). Every lane position comes equally often
  // in a window, which cancels the power difference between symbol instants and midpoints. The
  // extra step once per 64 vectors keeps the choice from repeating with the superframe, or the
  // same known symbols would feed the sums in every superframe and bias them at 0 Hz.
  wire              [2:0] phase3 = index3_reg[2:0] + index3_reg[8:6];

  reg        [VSUM_W-1:0] vec_sii5_reg           [0:1];
  reg        [VSUM_W-1:0] vec_sqq5_reg           [0:1];
  reg signed [VSUM_W-1:0] vec_siq5_reg           [0:1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_stats
      reg [SQ_W*NDEC-1:0] sq_ii4_reg;
      reg [SQ_W*NDEC-1:0] sq_qq4_reg;
      reg [SQ_W*NDEC-1:0] sq_iq4_reg;

      for (j = 0; j < NDEC; j = j + 1) begin : g_dec
        wire signed [  DW-1:0] dec_i = vec3_reg[2*pol][(8*j+phase3)*DW+:DW];
        wire signed [  DW-1:0] dec_q = vec3_reg[2*pol+1][(8*j+phase3)*DW+:DW];
        wire signed [SQ_W-1:0] prod_ii = dec_i * dec_i;
        wire signed [SQ_W-1:0] prod_qq = dec_q * dec_q;
        wire signed [SQ_W-1:0] prod_iq = dec_i * dec_q;
        always @(posedge clk) begin
          sq_ii4_reg[j*SQ_W+:SQ_W] <= prod_ii;
          sq_qq4_reg[j*SQ_W+:SQ_W] <= prod_qq;
          sq_iq4_reg[j*SQ_W+:SQ_W] <= prod_iq;
        end
      end

      reg [VSUM_W-1:0] total_ii;
      reg [VSUM_W-1:0] total_qq;
      reg signed [VSUM_W-1:0] total_iq;
      integer dec_index;
      always @(*) begin
        total_ii = {VSUM_W{1'b0}};
        total_qq = {VSUM_W{1'b0}};
        total_iq = {VSUM_W{1'b0}};
        for (dec_index = 0; dec_index < NDEC; dec_index = dec_index + 1) begin
          total_ii = total_ii + {{(VSUM_W - SQ_W) {1'b0}}, sq_ii4_reg[dec_index*SQ_W+:SQ_W]};
          total_qq = total_qq + {{(VSUM_W - SQ_W) {1'b0}}, sq_qq4_reg[dec_index*SQ_W+:SQ_W]};
          total_iq = total_iq + {{(VSUM_W - SQ_W) {sq_iq4_reg[dec_index*SQ_W+SQ_W-1]}},
              sq_iq4_reg[dec_index*SQ_W+:SQ_W]};
        end
      end

      always @(posedge clk) begin
        vec_sii5_reg[pol] <= total_ii;
        vec_sqq5_reg[pol] <= total_qq;
        vec_siq5_reg[pol] <= total_iq;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg <= 1'b0;
      valid5_reg <= 1'b0;
      valid6_reg <= 1'b0;
    end else begin
      valid4_reg <= valid3_reg;
      valid5_reg <= valid4_reg;
      valid6_reg <= valid5_reg;
    end
    last4_reg <= window_last3;
    last5_reg <= last4_reg;
    early4_reg <= window_early3;
    early5_reg <= early4_reg;
    start_susp4_reg <= cfg_gsop_en && !applied_reg;
    start_susp5_reg <= start_susp4_reg;
  end

  // Window accumulation
  reg         [ACC_W-1:0] acc_sii_reg    [0:1];
  reg         [ACC_W-1:0] acc_sqq_reg    [0:1];
  reg signed  [ACC_W-1:0] acc_siq_reg    [0:1];
  reg         [ACC_W-1:0] snap_sii_reg   [0:1];
  reg         [ACC_W-1:0] snap_sqq_reg   [0:1];
  reg signed  [ACC_W-1:0] snap_siq_reg   [0:1];
  reg                     gsop_start_reg;

  wire        [ACC_W-1:0] next_sii       [0:1];
  wire        [ACC_W-1:0] next_sqq       [0:1];
  wire signed [ACC_W-1:0] next_siq       [0:1];

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_acc
      assign next_sii[pol] = acc_sii_reg[pol] + {{(ACC_W - VSUM_W) {1'b0}}, vec_sii5_reg[pol]};
      assign next_sqq[pol] = acc_sqq_reg[pol] + {{(ACC_W - VSUM_W) {1'b0}}, vec_sqq5_reg[pol]};
      assign next_siq[pol] = acc_siq_reg[pol] +
          {{(ACC_W - VSUM_W) {vec_siq5_reg[pol][VSUM_W-1]}}, vec_siq5_reg[pol]};

      always @(posedge clk) begin
        if (!rst_n) begin
          acc_sii_reg[pol] <= {ACC_W{1'b0}};
          acc_sqq_reg[pol] <= {ACC_W{1'b0}};
          acc_siq_reg[pol] <= {ACC_W{1'b0}};
        end else if (valid5_reg) begin
          if (last5_reg) begin
            acc_sii_reg[pol]  <= {ACC_W{1'b0}};
            acc_sqq_reg[pol]  <= {ACC_W{1'b0}};
            acc_siq_reg[pol]  <= {ACC_W{1'b0}};
            snap_sii_reg[pol] <= next_sii[pol];
            snap_sqq_reg[pol] <= next_sqq[pol];
            snap_siq_reg[pol] <= next_siq[pol];
          end else begin
            acc_sii_reg[pol] <= next_sii[pol];
            acc_sqq_reg[pol] <= next_sqq[pol];
            acc_siq_reg[pol] <= next_siq[pol];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      gsop_start_reg <= 1'b0;
    end else begin
      gsop_start_reg <= valid5_reg && last5_reg;
    end
  end

  tg_ingress_gsop u_gsop (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (gsop_start_reg),
      .exponent(exponent),
      .x_sii   (snap_sii_reg[0]),
      .x_sqq   (snap_sqq_reg[0]),
      .x_siq   (snap_siq_reg[0]),
      .y_sii   (snap_sii_reg[1]),
      .y_sqq   (snap_sqq_reg[1]),
      .y_siq   (snap_siq_reg[1]),
      .done    (gsop_done),
      .good    (gsop_good),
      .x_m11   (pend_m11[0]),
      .x_m21   (pend_m21[0]),
      .x_m22   (pend_m22[0]),
      .y_m11   (pend_m11[1]),
      .y_m21   (pend_m21[1]),
      .y_m22   (pend_m22[1])
  );

  // Loss of signal
  localparam POW_W = VSUM_W + 2;
  localparam LOS_CNT_W = 6;

  wire [POW_W-1:0] power_total = {2'b00, vec_sii5_reg[0]} + {2'b00, vec_sqq5_reg[0]} +
      {2'b00, vec_sii5_reg[1]} + {2'b00, vec_sqq5_reg[1]};
  wire [POW_W-1:0] power_mean = power_total >> (2 + LOG_NDEC);
  wire power_low = power_mean < {{(POW_W - 16) {1'b0}}, cfg_los_threshold};
  wire power_high = power_mean >= {{(POW_W - 17) {1'b0}}, cfg_los_threshold, 1'b0};
  reg los_reg;
  reg [LOS_CNT_W-1:0] los_count_reg;
  wire los_run = los_reg ? power_high : power_low;
  wire los_flip = los_run && (los_count_reg == {1'b0, cfg_los_window});
  wire los_next = los_flip ? !los_reg : los_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      los_reg <= 1'b0;
      los_count_reg <= {LOS_CNT_W{1'b0}};
    end else if (valid5_reg) begin
      los_reg <= los_next;
      if (!los_run || los_flip) begin
        los_count_reg <= {LOS_CNT_W{1'b0}};
      end else begin
        los_count_reg <= los_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    susp6_reg <= start_susp5_reg || los_next;
  end

  // Windows seen under loss of signal. A result is dropped when los was set after any vector of
  // its own window or of the first half of the next one, which catches the dead vectors ahead of
  // the declaration, so the matrices hold through the loss and resume from their old values.
  always @(posedge clk) begin
    if (!rst_n) begin
      window_los_reg <= 1'b0;
      early_los_reg  <= 1'b0;
      snap_los_reg   <= 1'b0;
    end else if (valid5_reg) begin
      if (last5_reg) begin
        window_los_reg <= 1'b0;
        early_los_reg  <= 1'b0;
        snap_los_reg   <= window_los_reg || los_next;
      end else begin
        window_los_reg <= window_los_reg || los_next;
        early_los_reg  <= early_los_reg || (early5_reg && los_next);
      end
    end
  end

  // Conjugation and swap
  reg               valid7_reg;
  reg               susp7_reg;
  reg  [CLIP_W-1:0] clip7_reg;
  reg  [ NS*DW-1:0] out7_reg                   [0:LANES-1];

  wire              conj = cfg_conj ^ seq_conj;
  wire              swap = cfg_swap ^ seq_swap;

  generate
    for (n = 0; n < NS; n = n + 1) begin : g_conj
      wire signed [DW-1:0] x_q = out6_reg[LANE_XQ][n*DW+:DW];
      wire signed [DW-1:0] y_q = out6_reg[LANE_YQ][n*DW+:DW];
      wire [DW-1:0] x_q_conj = conj ? -x_q : x_q;
      wire [DW-1:0] y_q_conj = conj ? -y_q : y_q;

      always @(posedge clk) begin
        out7_reg[LANE_XI][n*DW+:DW] <= swap ? out6_reg[LANE_YI][n*DW+:DW] : out6_reg[LANE_XI][n*DW+:DW];
        out7_reg[LANE_XQ][n*DW+:DW] <= swap ? y_q_conj : x_q_conj;
        out7_reg[LANE_YI][n*DW+:DW] <= swap ? out6_reg[LANE_XI][n*DW+:DW] : out6_reg[LANE_YI][n*DW+:DW];
        out7_reg[LANE_YQ][n*DW+:DW] <= swap ? x_q_conj : y_q_conj;
      end

      assign out_x_data[n*`TG_CW+:`TG_CW] = {
        out7_reg[LANE_XQ][n*DW+:DW], out7_reg[LANE_XI][n*DW+:DW]
      };
      assign out_y_data[n*`TG_CW+:`TG_CW] = {
        out7_reg[LANE_YQ][n*DW+:DW], out7_reg[LANE_YI][n*DW+:DW]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid7_reg <= 1'b0;
      susp7_reg  <= 1'b0;
      clip7_reg  <= {CLIP_W{1'b0}};
    end else begin
      valid7_reg <= valid6_reg;
      if (valid6_reg) begin
        susp7_reg <= susp6_reg;
        clip7_reg <= clip6_count;
      end else begin
        clip7_reg <= {CLIP_W{1'b0}};
      end
    end
  end

  assign out_valid = valid7_reg;
  assign out_suspect = susp7_reg;
  assign los = los_reg;
  assign gsop_settled = settled_reg;
  assign clip_samples = clip7_reg;

endmodule
