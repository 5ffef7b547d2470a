`include "tg_defs.vh"

// Tongatapu-DSP receive DSP top level.
// The datapath is a straight chain from the ADC lanes to the FEC stream, each unit passing one
// vector per cycle with a valid and an in-band suspect flag. tg_seq steers the chain from the
// units' lock signals and tg_csr holds the registers, counters and event log behind APB.
module tg_top #(
    parameter NS = 128
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         s_adc_valid,
    input  wire [     NS*`TG_ADC_W-1:0] s_adc_xi_data,
    input  wire [     NS*`TG_ADC_W-1:0] s_adc_xq_data,
    input  wire [     NS*`TG_ADC_W-1:0] s_adc_yi_data,
    input  wire [     NS*`TG_ADC_W-1:0] s_adc_yq_data,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [  `TG_TDATA_W(NS)-1:0] m_axis_tdata,
    output wire [  `TG_TKEEP_W(NS)-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire                         m_axis_tuser,
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [                 15:0] s_apb_paddr,
    input  wire [                 31:0] s_apb_pwdata,
    input  wire [                  3:0] s_apb_pstrb,
    input  wire [                  2:0] s_apb_pprot,
    output wire [                 31:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CIDX_W = `TG_CIDX_W(NS);
  localparam LANE_W = `TG_LANE_W(NS);
  localparam CLIP_W = $clog2(4 * NS + 1);

  // Datapath reset
  wire soft_rst;
  reg  dp_rst_n_reg;

  always @(posedge clk) begin
    dp_rst_n_reg <= rst_n & ~soft_rst;
  end

  // Configuration
  wire                         cfg_mode;
  wire                         seq_cfg_enable;
  wire [`TG_SEQ_STATES*16-1:0] seq_cfg_timeouts;
  wire [                  3:0] seq_cfg_fallback_limit;
  wire [                 15:0] ingress_cfg_deskew;
  wire [                  3:0] ingress_cfg_dc_shift;
  wire                         ingress_cfg_gsop_en;
  wire [                  3:0] ingress_cfg_gsop_period;
  wire                         ingress_cfg_conj;
  wire                         ingress_cfg_swap;
  wire [                 15:0] ingress_cfg_los_threshold;
  wire [                  4:0] ingress_cfg_los_window;
  wire [           CIDX_W-1:0] cdc_coef_addr;
  wire                         cdc_coef_wr_en;
  wire [         `TG_COEF_W:0] cdc_coef_wr_data;
  wire [       `TG_COEF_W-1:0] cdc_coef_rd_data;
  wire                         cdc_swap_req;
  wire [           CIDX_W-1:0] cdc_cfg_spec_lo;
  wire [           CIDX_W-1:0] cdc_cfg_spec_hi;
  wire [                  4:0] tr_cfg_kp_shift;
  wire [                  4:0] tr_cfg_ki_shift;
  wire [                  7:0] tr_cfg_centroid_weight;
  wire [                 15:0] tr_cfg_lock_on;
  wire [                 15:0] tr_cfg_lock_off;
  wire [                  4:0] mimo_cfg_mu_shift;
  wire [                 15:0] mimo_cfg_cma_r2;
  wire [                 47:0] mimo_cfg_rde_r2;
  wire [                  4:0] mimo_cfg_step_min;
  wire [                  4:0] mimo_cfg_step_max;
  wire [                  7:0] mimo_cfg_center_thresh;
  wire [                  7:0] mimo_cfg_mucma_gamma;
  wire [                 15:0] mimo_cfg_lock_thresh;
  wire [                  3:0] srcmon_cfg_win_log2;
  wire [                  7:0] srcmon_cfg_src_thresh;
  wire [                  3:0] srcmon_cfg_src_count;
  wire [                 15:0] foe_cfg_kappa;
  wire [                  3:0] foe_cfg_coarse_avg_log2;
  wire [                  4:0] foe_cfg_fine_shift;
  wire [                 15:0] foe_cfg_disagree_bound;
  wire [                  3:0] cpr_cfg_window;
  wire [                 15:0] cpr_cfg_lock_thresh;
  wire [                  7:0] frm_cfg_hunt_thresh;
  wire [                  3:0] frm_cfg_lock_hits;
  wire [                  3:0] frm_cfg_loss_misses;
  wire [                  7:0] demap_cfg_llr_scale;
  wire [                  4:0] demap_cfg_mon_win_log2;

  // Sequencer commands
  wire                 seq_conj;
  wire                 seq_swap;
  wire                 tr_restart;
  wire                 tr_freewheel;
  wire                 mimo_taps_reset;
  wire                 mimo_hold;
  wire                 mimo_center_en;
  wire                 mimo_y_restart;
  wire                 mimo_mucma_en;
  wire                 src_restart;
  wire                 foe_coarse_run;
  wire                 foe_fine_en;
  wire                 foe_freq_hold;
  wire                 cpr_restart;
  wire                 frm_hunt_en;
  wire                 out_enable;
  wire                 lock_down;
  wire [`TG_SEQ_W-1:0] seq_state;
  wire                 seq_state_change;
  wire                 seq_timeout;

  // Unit status
  wire                                 ingress_los;
  wire                                 ingress_gsop_settled;
  wire [                   CLIP_W-1:0] ingress_clip_samples;
  wire                                 cdc_swap_pending;
  wire                                 cdc_active_bank;
  wire                                 cdc_parity_err;
  wire [                   CIDX_W-1:0] cdc_parity_index;
  wire                                 cdc_spec_valid;
  wire [               `TG_SPEC_W-1:0] cdc_spec_pos;
  wire [               `TG_SPEC_W-1:0] cdc_spec_neg;
  wire                                 tr_lock;
  wire                                 tr_repack_overflow;
  wire                                 tr_repack_underflow;
  wire [                          8:0] tr_repack_fill;
  wire [                         15:0] tr_freq;
  wire                                 mimo_lock;
  wire signed [                   7:0] mimo_centroid;
  wire                                 mimo_tap_saturated;
  wire                                 src_ok;
  wire                                 src_loss;
  wire [     `TG_SRC_LAGS*2*16-1:0]    mucma_corr;
  wire                                 foe_coarse_done;
  wire                                 foe_fine_lock;
  wire                                 foe_fine_loop_lock;
  wire                                 foe_disagree;
  wire [                         31:0] foe_freq;
  wire                                 cpr_lock;
  wire                                 frm_lock;
  wire                                 frm_slip;
  wire [                          1:0] frm_hypothesis;
  wire                                 frm_pilot_valid;
  wire [                   LANE_W-1:0] frm_pilot_lane_x;
  wire [                   LANE_W-1:0] frm_pilot_lane_y;
  wire                                 demap_drop;
  wire                                 demap_mon_valid;
  wire [                         15:0] demap_mon_snr_db;
  wire [                         15:0] demap_mon_q_db;
  wire [                         15:0] demap_mon_evm;
  wire [                          7:0] demap_pilot_bit_errors;
  wire [                          7:0] demap_header_bit_errors;

  // Datapath vectors
  wire                        ingress_valid;
  wire                        ingress_suspect;
  wire [     NS*`TG_CW-1:0]   ingress_x_data;
  wire [     NS*`TG_CW-1:0]   ingress_y_data;
  wire                        shifted_valid;
  wire                        shifted_suspect;
  wire [     NS*`TG_CW-1:0]   shifted_x_data;
  wire [     NS*`TG_CW-1:0]   shifted_y_data;
  wire [              23:0]   foe_coarse_word;
  wire                        cdc_valid;
  wire                        cdc_suspect;
  wire [     NS*`TG_CW-1:0]   cdc_x_data;
  wire [     NS*`TG_CW-1:0]   cdc_y_data;
  wire                        tr_valid;
  wire                        tr_suspect;
  wire [     NS*`TG_CW-1:0]   tr_x_data;
  wire [     NS*`TG_CW-1:0]   tr_y_data;
  wire                        mimo_valid;
  wire                        mimo_suspect;
  wire                        equalized_suspect;
  wire [   NSYM*`TG_CW-1:0]   mimo_x_data;
  wire [   NSYM*`TG_CW-1:0]   mimo_y_data;
  wire                        foe_valid;
  wire                        foe_suspect;
  wire [   NSYM*`TG_CW-1:0]   foe_x_data;
  wire [   NSYM*`TG_CW-1:0]   foe_y_data;
  wire                        cpr_valid;
  wire                        cpr_suspect;
  wire [   NSYM*`TG_CW-1:0]   cpr_x_data;
  wire [   NSYM*`TG_CW-1:0]   cpr_y_data;
  wire                        frm_valid;
  wire                        frm_suspect;
  wire                        frm_header;
  wire                        frm_last;
  wire [   NSYM*`TG_CW-1:0]   frm_x_data;
  wire [   NSYM*`TG_CW-1:0]   frm_y_data;
  wire [        NSYM*2-1:0]   frm_x_ref;
  wire [        NSYM*2-1:0]   frm_y_ref;

  tg_ingress #(
      .NS(NS)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (dp_rst_n_reg),
      .s_adc_valid      (s_adc_valid),
      .s_adc_xi_data    (s_adc_xi_data),
      .s_adc_xq_data    (s_adc_xq_data),
      .s_adc_yi_data    (s_adc_yi_data),
      .s_adc_yq_data    (s_adc_yq_data),
      .cfg_deskew       (ingress_cfg_deskew),
      .cfg_dc_shift     (ingress_cfg_dc_shift),
      .cfg_gsop_en      (ingress_cfg_gsop_en),
      .cfg_gsop_period  (ingress_cfg_gsop_period),
      .cfg_conj         (ingress_cfg_conj),
      .cfg_swap         (ingress_cfg_swap),
      .cfg_los_threshold(ingress_cfg_los_threshold),
      .cfg_los_window   (ingress_cfg_los_window),
      .seq_conj         (seq_conj),
      .seq_swap         (seq_swap),
      .out_valid        (ingress_valid),
      .out_suspect      (ingress_suspect),
      .out_x_data       (ingress_x_data),
      .out_y_data       (ingress_y_data),
      .los              (ingress_los),
      .gsop_settled     (ingress_gsop_settled),
      .clip_samples     (ingress_clip_samples)
  );

  // The coarse frequency offset is removed ahead of the CD equalizer, so the matched filter in its
  // coefficients sees the signal at baseband
  tg_foe_prerotator #(
      .NS(NS)
  ) u_prerotator (
      .clk        (clk),
      .rst_n      (dp_rst_n_reg),
      .seq_restart(tr_restart),
      .in_valid   (ingress_valid),
      .in_suspect (ingress_suspect),
      .in_x_data  (ingress_x_data),
      .in_y_data  (ingress_y_data),
      .word       (foe_coarse_word),
      .out_valid  (shifted_valid),
      .out_suspect(shifted_suspect),
      .out_x_data (shifted_x_data),
      .out_y_data (shifted_y_data)
  );

  tg_cdc #(
      .NS(NS)
  ) u_cdc (
      .clk         (clk),
      .rst_n       (dp_rst_n_reg),
      .csr_rst_n   (rst_n),
      .in_valid    (shifted_valid),
      .in_suspect  (shifted_suspect),
      .in_x_data   (shifted_x_data),
      .in_y_data   (shifted_y_data),
      .coef_addr   (cdc_coef_addr),
      .coef_wr_en  (cdc_coef_wr_en),
      .coef_wr_data(cdc_coef_wr_data),
      .coef_rd_data(cdc_coef_rd_data),
      .swap_req    (cdc_swap_req),
      .swap_pending(cdc_swap_pending),
      .active_bank (cdc_active_bank),
      .cfg_spec_lo (cdc_cfg_spec_lo),
      .cfg_spec_hi (cdc_cfg_spec_hi),
      .out_valid   (cdc_valid),
      .out_suspect (cdc_suspect),
      .out_x_data  (cdc_x_data),
      .out_y_data  (cdc_y_data),
      .spec_valid  (cdc_spec_valid),
      .spec_pos    (cdc_spec_pos),
      .spec_neg    (cdc_spec_neg),
      .parity_err  (cdc_parity_err),
      .parity_index(cdc_parity_index)
  );

  tg_tr #(
      .NS(NS)
  ) u_tr (
      .clk                (clk),
      .rst_n              (dp_rst_n_reg),
      .in_valid           (cdc_valid),
      .in_suspect         (cdc_suspect),
      .in_x_data          (cdc_x_data),
      .in_y_data          (cdc_y_data),
      .cfg_kp_shift       (tr_cfg_kp_shift),
      .cfg_ki_shift       (tr_cfg_ki_shift),
      .cfg_centroid_weight(tr_cfg_centroid_weight),
      .cfg_lock_on        (tr_cfg_lock_on),
      .cfg_lock_off       (tr_cfg_lock_off),
      .mimo_centroid      (mimo_centroid),
      .mimo_lock          (mimo_lock),
      .seq_restart        (tr_restart),
      .seq_freewheel      (tr_freewheel),
      .out_valid          (tr_valid),
      .out_suspect        (tr_suspect),
      .out_x_data         (tr_x_data),
      .out_y_data         (tr_y_data),
      .tr_lock            (tr_lock),
      .repack_overflow    (tr_repack_overflow),
      .repack_underflow   (tr_repack_underflow),
      .repack_fill        (tr_repack_fill),
      .tr_freq            (tr_freq)
  );

  tg_mimo #(
      .NS(NS)
  ) u_mimo (
      .clk              (clk),
      .rst_n            (dp_rst_n_reg),
      .in_valid         (tr_valid),
      .in_suspect       (tr_suspect),
      .in_x_data        (tr_x_data),
      .in_y_data        (tr_y_data),
      .cfg_mode         (cfg_mode),
      .cfg_mu_shift     (mimo_cfg_mu_shift),
      .cfg_cma_r2       (mimo_cfg_cma_r2),
      .cfg_rde_r2       (mimo_cfg_rde_r2),
      .cfg_step_min     (mimo_cfg_step_min),
      .cfg_step_max     (mimo_cfg_step_max),
      .cfg_center_thresh(mimo_cfg_center_thresh),
      .cfg_mucma_gamma  (mimo_cfg_mucma_gamma),
      .cfg_lock_thresh  (mimo_cfg_lock_thresh),
      .seq_taps_reset   (mimo_taps_reset),
      .seq_hold         (mimo_hold),
      .seq_center_en    (mimo_center_en),
      .seq_y_restart    (mimo_y_restart),
      .seq_mucma_en     (mimo_mucma_en),
      .mucma_corr       (mucma_corr),
      .out_valid        (mimo_valid),
      .out_suspect      (mimo_suspect),
      .out_x_data       (mimo_x_data),
      .out_y_data       (mimo_y_data),
      .mimo_lock        (mimo_lock),
      .mimo_centroid    (mimo_centroid),
      .tap_saturated    (mimo_tap_saturated)
  );

  // The source monitor shares the equalizer's advance so the MUCMA loop delay is fixed in vectors
  tg_srcmon #(
      .NS(NS)
  ) u_srcmon (
      .clk           (clk),
      .rst_n         (dp_rst_n_reg),
      .in_adv        (tr_valid),
      .in_x_data     (mimo_x_data),
      .in_y_data     (mimo_y_data),
      .cfg_win_log2  (srcmon_cfg_win_log2),
      .cfg_src_thresh(srcmon_cfg_src_thresh),
      .cfg_src_count (srcmon_cfg_src_count),
      .seq_restart   (src_restart),
      .src_ok        (src_ok),
      .src_loss      (src_loss),
      .mucma_corr    (mucma_corr)
  );

  // The source monitor has no datapath of its own, so a source loss is carried in-band from the
  // equalizer output on. Symbols that passed while it lasted stay flagged after the lock returns.
  assign equalized_suspect = mimo_suspect || !src_ok;

  tg_foe #(
      .NS(NS)
  ) u_foe (
      .clk                (clk),
      .rst_n              (dp_rst_n_reg),
      .in_valid           (mimo_valid),
      .in_suspect         (equalized_suspect),
      .in_x_data          (mimo_x_data),
      .in_y_data          (mimo_y_data),
      .spec_valid         (cdc_spec_valid),
      .spec_pos           (cdc_spec_pos),
      .spec_neg           (cdc_spec_neg),
      .cfg_mode           (cfg_mode),
      .cfg_kappa          (foe_cfg_kappa),
      .cfg_coarse_avg_log2(foe_cfg_coarse_avg_log2),
      .cfg_fine_shift     (foe_cfg_fine_shift),
      .cfg_disagree_bound (foe_cfg_disagree_bound),
      .pilot_valid        (frm_pilot_valid),
      .pilot_lane_x       (frm_pilot_lane_x),
      .pilot_lane_y       (frm_pilot_lane_y),
      .seq_coarse_run     (foe_coarse_run),
      .seq_fine_en        (foe_fine_en),
      .seq_freq_hold      (foe_freq_hold),
      .seq_restart        (tr_restart),
      .front_valid        (ingress_valid),
      .coarse_word        (foe_coarse_word),
      .out_valid          (foe_valid),
      .out_suspect        (foe_suspect),
      .out_x_data         (foe_x_data),
      .out_y_data         (foe_y_data),
      .coarse_done        (foe_coarse_done),
      .fine_lock          (foe_fine_lock),
      .fine_loop_lock     (foe_fine_loop_lock),
      .disagree           (foe_disagree),
      .foe_freq           (foe_freq)
  );

  tg_cpr #(
      .NS(NS)
  ) u_cpr (
      .clk            (clk),
      .rst_n          (dp_rst_n_reg),
      .in_valid       (foe_valid),
      .in_suspect     (foe_suspect),
      .in_x_data      (foe_x_data),
      .in_y_data      (foe_y_data),
      .cfg_mode       (cfg_mode),
      .cfg_cpr_window (cpr_cfg_window),
      .cfg_lock_thresh(cpr_cfg_lock_thresh),
      .seq_restart    (cpr_restart),
      .out_valid      (cpr_valid),
      .out_suspect    (cpr_suspect),
      .out_x_data     (cpr_x_data),
      .out_y_data     (cpr_y_data),
      .cpr_lock       (cpr_lock)
  );

  tg_frm #(
      .NS(NS)
  ) u_frm (
      .clk            (clk),
      .rst_n          (dp_rst_n_reg),
      .in_valid       (cpr_valid),
      .in_suspect     (cpr_suspect),
      .in_x_data      (cpr_x_data),
      .in_y_data      (cpr_y_data),
      .cfg_mode       (cfg_mode),
      .cfg_hunt_thresh(frm_cfg_hunt_thresh),
      .cfg_lock_hits  (frm_cfg_lock_hits),
      .cfg_loss_misses(frm_cfg_loss_misses),
      .seq_hunt_en    (frm_hunt_en),
      .out_valid      (frm_valid),
      .out_suspect    (frm_suspect),
      .out_header     (frm_header),
      .out_last       (frm_last),
      .out_x_data     (frm_x_data),
      .out_y_data     (frm_y_data),
      .out_x_ref      (frm_x_ref),
      .out_y_ref      (frm_y_ref),
      .frm_lock       (frm_lock),
      .slip           (frm_slip),
      .frm_hypothesis (frm_hypothesis),
      .pilot_valid    (frm_pilot_valid),
      .pilot_lane_x   (frm_pilot_lane_x),
      .pilot_lane_y   (frm_pilot_lane_y)
  );

  tg_demap #(
      .NS(NS)
  ) u_demap (
      .clk              (clk),
      .rst_n            (rst_n),
      .soft_rst         (soft_rst),
      .in_valid         (frm_valid),
      .in_suspect       (frm_suspect),
      .in_header        (frm_header),
      .in_last          (frm_last),
      .in_x_data        (frm_x_data),
      .in_y_data        (frm_y_data),
      .in_x_ref         (frm_x_ref),
      .in_y_ref         (frm_y_ref),
      .cfg_mode         (cfg_mode),
      .cfg_llr_scale    (demap_cfg_llr_scale),
      .cfg_mon_win_log2 (demap_cfg_mon_win_log2),
      .lock_down        (lock_down),
      .out_enable       (out_enable),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tkeep     (m_axis_tkeep),
      .m_axis_tlast     (m_axis_tlast),
      .m_axis_tuser     (m_axis_tuser),
      .drop             (demap_drop),
      .mon_valid        (demap_mon_valid),
      .mon_snr_db       (demap_mon_snr_db),
      .mon_q_db         (demap_mon_q_db),
      .mon_evm          (demap_mon_evm),
      .pilot_bit_errors (demap_pilot_bit_errors),
      .header_bit_errors(demap_header_bit_errors)
  );

  tg_seq u_seq (
      .clk               (clk),
      .rst_n             (dp_rst_n_reg),
      .cfg_enable        (seq_cfg_enable),
      .cfg_timeouts      (seq_cfg_timeouts),
      .cfg_fallback_limit(seq_cfg_fallback_limit),
      .los               (ingress_los),
      .gsop_settled      (ingress_gsop_settled),
      .tr_lock           (tr_lock),
      .mimo_lock         (mimo_lock),
      .src_ok            (src_ok),
      .coarse_done       (foe_coarse_done),
      .fine_lock         (foe_fine_loop_lock),
      .disagree          (foe_disagree),
      .cpr_lock          (cpr_lock),
      .frm_lock          (frm_lock),
      .frm_conj          (frm_hypothesis[0]),
      .seq_conj          (seq_conj),
      .seq_swap          (seq_swap),
      .tr_restart        (tr_restart),
      .tr_freewheel      (tr_freewheel),
      .mimo_taps_reset   (mimo_taps_reset),
      .mimo_hold         (mimo_hold),
      .mimo_center_en    (mimo_center_en),
      .mimo_y_restart    (mimo_y_restart),
      .mimo_mucma_en     (mimo_mucma_en),
      .src_restart       (src_restart),
      .foe_coarse_run    (foe_coarse_run),
      .foe_fine_en       (foe_fine_en),
      .foe_freq_hold     (foe_freq_hold),
      .cpr_restart       (cpr_restart),
      .frm_hunt_en       (frm_hunt_en),
      .out_enable        (out_enable),
      .lock_down         (lock_down),
      .state             (seq_state),
      .state_change      (seq_state_change),
      .timeout           (seq_timeout)
  );

  tg_csr #(
      .NS(NS)
  ) u_csr (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_apb_psel               (s_apb_psel),
      .s_apb_penable            (s_apb_penable),
      .s_apb_pwrite             (s_apb_pwrite),
      .s_apb_paddr              (s_apb_paddr),
      .s_apb_pwdata             (s_apb_pwdata),
      .s_apb_pstrb              (s_apb_pstrb),
      .s_apb_pprot              (s_apb_pprot),
      .s_apb_prdata             (s_apb_prdata),
      .s_apb_pready             (s_apb_pready),
      .s_apb_pslverr            (s_apb_pslverr),
      .irq                      (irq),
      .soft_rst                 (soft_rst),
      .cfg_mode                 (cfg_mode),
      .seq_cfg_enable           (seq_cfg_enable),
      .seq_cfg_timeouts         (seq_cfg_timeouts),
      .seq_cfg_fallback_limit   (seq_cfg_fallback_limit),
      .ingress_cfg_deskew       (ingress_cfg_deskew),
      .ingress_cfg_dc_shift     (ingress_cfg_dc_shift),
      .ingress_cfg_gsop_en      (ingress_cfg_gsop_en),
      .ingress_cfg_gsop_period  (ingress_cfg_gsop_period),
      .ingress_cfg_conj         (ingress_cfg_conj),
      .ingress_cfg_swap         (ingress_cfg_swap),
      .ingress_cfg_los_threshold(ingress_cfg_los_threshold),
      .ingress_cfg_los_window   (ingress_cfg_los_window),
      .cdc_coef_addr            (cdc_coef_addr),
      .cdc_coef_wr_en           (cdc_coef_wr_en),
      .cdc_coef_wr_data         (cdc_coef_wr_data),
      .cdc_swap_req             (cdc_swap_req),
      .cdc_cfg_spec_lo          (cdc_cfg_spec_lo),
      .cdc_cfg_spec_hi          (cdc_cfg_spec_hi),
      .tr_cfg_kp_shift          (tr_cfg_kp_shift),
      .tr_cfg_ki_shift          (tr_cfg_ki_shift),
      .tr_cfg_centroid_weight   (tr_cfg_centroid_weight),
      .tr_cfg_lock_on           (tr_cfg_lock_on),
      .tr_cfg_lock_off          (tr_cfg_lock_off),
      .mimo_cfg_mu_shift        (mimo_cfg_mu_shift),
      .mimo_cfg_cma_r2          (mimo_cfg_cma_r2),
      .mimo_cfg_rde_r2          (mimo_cfg_rde_r2),
      .mimo_cfg_step_min        (mimo_cfg_step_min),
      .mimo_cfg_step_max        (mimo_cfg_step_max),
      .mimo_cfg_center_thresh   (mimo_cfg_center_thresh),
      .mimo_cfg_mucma_gamma     (mimo_cfg_mucma_gamma),
      .mimo_cfg_lock_thresh     (mimo_cfg_lock_thresh),
      .srcmon_cfg_win_log2      (srcmon_cfg_win_log2),
      .srcmon_cfg_src_thresh    (srcmon_cfg_src_thresh),
      .srcmon_cfg_src_count     (srcmon_cfg_src_count),
      .foe_cfg_kappa            (foe_cfg_kappa),
      .foe_cfg_coarse_avg_log2  (foe_cfg_coarse_avg_log2),
      .foe_cfg_fine_shift       (foe_cfg_fine_shift),
      .foe_cfg_disagree_bound   (foe_cfg_disagree_bound),
      .cpr_cfg_window           (cpr_cfg_window),
      .cpr_cfg_lock_thresh      (cpr_cfg_lock_thresh),
      .frm_cfg_hunt_thresh      (frm_cfg_hunt_thresh),
      .frm_cfg_lock_hits        (frm_cfg_lock_hits),
      .frm_cfg_loss_misses      (frm_cfg_loss_misses),
      .demap_cfg_llr_scale      (demap_cfg_llr_scale),
      .demap_cfg_mon_win_log2   (demap_cfg_mon_win_log2),
      .ingress_los              (ingress_los),
      .ingress_gsop_settled     (ingress_gsop_settled),
      .ingress_clip_samples     (ingress_clip_samples),
      .cdc_coef_rd_data         (cdc_coef_rd_data),
      .cdc_swap_pending         (cdc_swap_pending),
      .cdc_active_bank          (cdc_active_bank),
      .cdc_parity_err           (cdc_parity_err),
      .cdc_parity_index         (cdc_parity_index),
      .tr_lock                  (tr_lock),
      .tr_repack_overflow       (tr_repack_overflow),
      .tr_repack_underflow      (tr_repack_underflow),
      .tr_repack_fill           (tr_repack_fill),
      .tr_freq                  ({{16{tr_freq[15]}}, tr_freq}),
      .mimo_lock                (mimo_lock),
      .mimo_centroid            (mimo_centroid),
      .mimo_tap_saturated       (mimo_tap_saturated),
      .src_ok                   (src_ok),
      .src_loss                 (src_loss),
      .foe_coarse_done          (foe_coarse_done),
      .foe_fine_lock            (foe_fine_lock),
      .foe_disagree             (foe_disagree),
      .foe_freq                 (foe_freq),
      .cpr_lock                 (cpr_lock),
      .frm_lock                 (frm_lock),
      .frm_slip                 (frm_slip),
      .frm_hypothesis           (frm_hypothesis),
      .demap_drop               (demap_drop),
      .demap_mon_valid          (demap_mon_valid),
      .demap_mon_snr_db         (demap_mon_snr_db),
      .demap_mon_q_db           (demap_mon_q_db),
      .demap_mon_evm            (demap_mon_evm),
      .demap_pilot_bit_errors   (demap_pilot_bit_errors),
      .demap_header_bit_errors  (demap_header_bit_errors),
      .seq_state                (seq_state),
      .seq_state_change         (seq_state_change),
      .seq_timeout              (seq_timeout)
  );

endmodule
