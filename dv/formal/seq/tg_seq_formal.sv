// Formal harness of tg_seq: free lock inputs, configuration constant after reset
`include "tg_defs.vh"

module tg_seq_formal (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         cfg_enable,
    input wire [`TG_SEQ_STATES*16-1:0] cfg_timeouts,
    input wire [                  3:0] cfg_fallback_limit,
    input wire                         los,
    input wire                         gsop_settled,
    input wire                         tr_lock,
    input wire                         mimo_lock,
    input wire                         src_ok,
    input wire                         coarse_done,
    input wire                         fine_lock,
    input wire                         disagree,
    input wire                         cpr_lock,
    input wire                         frm_lock,
    input wire                         frm_conj
);

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // Start in reset, and hold the configuration from then on
  always @(*) begin
    if (init_reg) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (!init_reg) begin
      assume (cfg_timeouts == $past(cfg_timeouts));
      assume (cfg_fallback_limit == $past(cfg_fallback_limit));
    end
  end

  tg_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_enable        (cfg_enable),
      .cfg_timeouts      (cfg_timeouts),
      .cfg_fallback_limit(cfg_fallback_limit),
      .los               (los),
      .gsop_settled      (gsop_settled),
      .tr_lock           (tr_lock),
      .mimo_lock         (mimo_lock),
      .src_ok            (src_ok),
      .coarse_done       (coarse_done),
      .fine_lock         (fine_lock),
      .disagree          (disagree),
      .cpr_lock          (cpr_lock),
      .frm_lock          (frm_lock),
      .frm_conj          (frm_conj),
      .seq_conj          (),
      .seq_swap          (),
      .tr_restart        (),
      .tr_freewheel      (),
      .mimo_taps_reset   (),
      .mimo_hold         (),
      .mimo_center_en    (),
      .mimo_y_restart    (),
      .mimo_mucma_en     (),
      .src_restart       (),
      .foe_coarse_run    (),
      .foe_fine_en       (),
      .foe_freq_hold     (),
      .cpr_restart       (),
      .frm_hunt_en       (),
      .out_enable        (),
      .lock_down         (),
      .state             (),
      .state_change      (),
      .timeout           ()
  );

endmodule
