// Output gating, command and bounded-progress rules of tg_seq
`include "tg_defs.vh"

module tg_seq_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`TG_SEQ_STATES*16-1:0] cfg_timeouts,
    input wire [                  3:0] cfg_fallback_limit,
    input wire                         los,
    input wire                         tr_lock,
    input wire                         mimo_lock,
    input wire                         src_ok,
    input wire                         fine_lock,
    input wire                         cpr_lock,
    input wire                         frm_lock,
    input wire                         frm_conj,
    input wire                         conj_moved,
    input wire                         tr_restart,
    input wire                         mimo_taps_reset,
    input wire                         mimo_y_restart,
    input wire                         mimo_center_en,
    input wire                         tr_freewheel,
    input wire                         out_enable,
    input wire                         lock_down,
    input wire [        `TG_SEQ_W-1:0] state,
    input wire                         state_change,
    input wire                         timeout
);

  localparam UNIT = 64;
  localparam TIME_W = 24;
  localparam HOP_W = 12;
  localparam CHAIN = 10;
  localparam ROWS = 5;

  wire [15:0] field = (state < `TG_SEQ_STATES) ? cfg_timeouts[state*16+:16] : 16'd0;
  wire [15:0] field_eff = (field == 16'd0) ? 16'd1 : field;

  // Longest timeout seen since the state was entered
  reg [15:0] field_max_reg;
  reg [TIME_W-1:0] in_state_reg;
  reg [HOP_W-1:0] hops_reg;

  wire anchor = (state == `TG_SEQ_TRACK) || (state == `TG_SEQ_COLD) || (state == `TG_SEQ_IDLE);

  always @(posedge clk) begin
    if (!rst_n || state_change) begin
      field_max_reg <= field_eff;
      in_state_reg  <= 1;
    end else begin
      if (field_eff > field_max_reg) field_max_reg <= field_eff;
      if (in_state_reg != {TIME_W{1'b1}}) in_state_reg <= in_state_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || anchor) begin
      hops_reg <= '0;
    end else if (state_change && hops_reg != {HOP_W{1'b1}}) begin
      hops_reg <= hops_reg + 1'b1;
    end
  end

  wire [TIME_W-1:0] state_bound = TIME_W'(field_max_reg) * UNIT + UNIT;
  wire [ HOP_W-1:0] hop_bound = HOP_W'(CHAIN * (ROWS * (cfg_fallback_limit + 2) + 1));

  // No output while a lock is down
  a_out_enable_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_enable |-> !los && tr_lock && mimo_lock && src_ok && fine_lock && cpr_lock && frm_lock);

  a_out_enable_track :
  assert property (@(posedge clk) disable iff (!rst_n) out_enable |-> state == `TG_SEQ_TRACK);

  a_lock_down :
  assert property (@(posedge clk) disable iff (!rst_n) lock_down == !out_enable);

  // Bounded time in every state but IDLE and TRACK
  a_state_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !state_change && state != `TG_SEQ_IDLE && state != `TG_SEQ_TRACK |-> in_state_reg <= state_bound)
  else $error("state %0d held %0d cycles, bound %0d", state, in_state_reg, state_bound);

  // Bounded number of states between two visits to TRACK or a restart
  a_progress_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hops_reg <= hop_bound);

  // proven bound of 45 L + 17 states between anchors, fallback counters included
  a_progress_proven :
  assert property (@(posedge clk) disable iff (!rst_n)
      hops_reg <= HOP_W'(45 * cfg_fallback_limit + 17));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state < `TG_SEQ_STATES);

  // Pulses and commands belong to their states
  a_state_change :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> state_change == (state != $past(
      state
  )));

  a_timeout_cold :
  assert property (@(posedge clk) disable iff (!rst_n) timeout |-> state == `TG_SEQ_COLD);

  a_restart_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_restart || mimo_taps_reset |->
      state == `TG_SEQ_IDLE || state == `TG_SEQ_COLD || state == `TG_SEQ_SETTLE);

  a_y_restart_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_y_restart |-> state == `TG_SEQ_Y_RESTART);

  a_centering_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_center_en |-> state == `TG_SEQ_EQUALIZE);

  // TRACK with a conjugated frame only once the conjugation was moved to ingress
  a_conj_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_change && state == `TG_SEQ_TRACK |-> !$past(frm_conj) || $past(conj_moved));

  a_freewheel_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_freewheel == (state == `TG_SEQ_LOS_HOLD));

endmodule

bind tg_seq tg_seq_checker u_tg_seq_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timeouts      (cfg_timeouts),
    .cfg_fallback_limit(cfg_fallback_limit),
    .los               (los),
    .tr_lock           (tr_lock),
    .mimo_lock         (mimo_lock),
    .src_ok            (src_ok),
    .fine_lock         (fine_lock),
    .cpr_lock          (cpr_lock),
    .frm_lock          (frm_lock),
    .frm_conj          (frm_conj),
    .conj_moved        (conj_moved_reg),
    .tr_restart        (tr_restart),
    .mimo_taps_reset   (mimo_taps_reset),
    .mimo_y_restart    (mimo_y_restart),
    .mimo_center_en    (mimo_center_en),
    .tr_freewheel      (tr_freewheel),
    .out_enable        (out_enable),
    .lock_down         (lock_down),
    .state             (state),
    .state_change      (state_change),
    .timeout           (timeout)
);
