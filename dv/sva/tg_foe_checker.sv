// Bound assertions for tg_foe: valid and freeze protocol, flagging, hold, term ranges and the
// pre-rotator word
module tg_foe_checker #(
    parameter NS = 128
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               seq_coarse_run,
    input logic               seq_fine_en,
    input logic               seq_freq_hold,
    input logic               seq_restart,
    input logic               out_valid,
    input logic               out_suspect,
    input logic [NS/2*24-1:0] out_x_data,
    input logic [NS/2*24-1:0] out_y_data,
    input logic               coarse_done,
    input logic               fine_lock,
    input logic               fine_loop_lock,
    input logic               disagree,
    input logic [       31:0] foe_freq,
    input logic [       23:0] spread_avg,
    input logic [       23:0] coarse_word,
    input logic [       23:0] coarse_estimate,
    input logic               load_coarse,
    input logic               transfer_en,
    input logic               settle,
    input logic               coarse_run
);

  logic signed [15:0] fine_term;
  assign fine_term = foe_freq[15:0];

  // valid timing and freeze
  a_valid_delay :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> out_valid == $past(in_valid));

  a_freeze :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && !$past(
      in_valid
  ) |-> $stable(
      out_x_data
  ) && $stable(
      out_y_data
  ) && $stable(
      fine_term
  ));

  // the word moves only on a valid vector, except for the restart that clears it
  a_word_freeze :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && !$past(
      in_valid
  ) && !$past(
      seq_restart
  ) |-> $stable(
      coarse_word
  ));

  // flagging
  a_unlocked_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && seq_fine_en && !fine_lock |-> out_suspect);

  a_lock_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) fine_lock |-> seq_fine_en);

  // tg_seq gates the loop's own lock with the state that drives seq_fine_en
  a_loop_lock :
  assert property (@(posedge clk) disable iff (!rst_n) fine_lock == (fine_loop_lock && seq_fine_en));

  // hold freezes both terms
  a_hold :
  assert property (@(posedge clk) rst_n && seq_freq_hold |=> $stable(foe_freq));

  // pre-rotator word: range, load rule, transfer size, restart
  logic signed [23:0] word_signed;
  logic signed [25:0] load_sum;
  logic signed [23:0] load_expected;
  logic signed [25:0] word_step;
  logic               stale_reg;
  logic        [23:0] previous_word_reg;

  assign word_signed = coarse_word;
  assign load_sum = 26'(signed'(coarse_word)) + 26'(signed'(coarse_estimate));
  // An estimate below 2^18 in magnitude goes to the fine term and leaves the word alone
  assign load_expected = (signed'(coarse_estimate) < 24'sd262144 &&
                          signed'(coarse_estimate) > -24'sd262144) ? coarse_word :
      load_sum > 26'sd4194303 ? 24'sd4194303 :
      load_sum < -26'sd4194304 ? -24'sd4194304 : load_sum[23:0];
  assign word_step = 26'(signed'(coarse_word)) - 26'(signed'(previous_word_reg));

  always_ff @(posedge clk) begin
    previous_word_reg <= coarse_word;
  end

  a_word_range :
  assert property (@(posedge clk) rst_n |-> word_signed >= -24'sd4194304 &&
                                             word_signed <= 24'sd4194303);

  a_word_load :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_restart && in_valid && load_coarse |=>
                   word_signed == $past(
      load_expected
  ));

  a_word_transfer :
  assert property (@(posedge clk) rst_n && $past(
      rst_n && !seq_restart && in_valid && !load_coarse
  ) |-> word_step >= -26'sd16384 && word_step <= 26'sd16384);

  a_word_moves_on_load_or_transfer :
  assert property (@(posedge clk) rst_n && $past(
      rst_n && !seq_restart && !(in_valid && (load_coarse || transfer_en))
  ) |-> $stable(
      coarse_word
  ));

  a_word_restart :
  assert property (@(posedge clk) rst_n && $past(rst_n && seq_restart) |-> coarse_word == 24'd0);

  a_word_hold :
  assert property (@(posedge clk) rst_n && !seq_restart && seq_freq_hold |=> $stable(coarse_word));

  // A load takes an estimate measured entirely with the current word, so an estimate is loaded
  // at most once: after a load the estimator must have been cleared before the next one.
  a_load_not_settling :
  assert property (@(posedge clk) disable iff (!rst_n) load_coarse |-> !settle && coarse_run);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= 1'b0;
    end else if (in_valid && load_coarse) begin
      stale_reg <= 1'b1;
    end else if (!coarse_done) begin
      stale_reg <= 1'b0;
    end
  end

  a_load_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) load_coarse |-> !stale_reg);

  a_settle_holds_estimator :
  assert property (@(posedge clk) disable iff (!rst_n) settle |-> !coarse_run);

  a_disagree_not_settling :
  assert property (@(posedge clk) rst_n && disagree |-> !$past(settle));

  // fine range is Rs/8, 8192 in 16-bit phase units
  a_fine_range :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> fine_term >= -16'sd8192 && fine_term <= 16'sd8192);

  // mean error magnitude never passes 2^23
  a_spread_range :
  assert property (@(posedge clk) rst_n |-> spread_avg <= 24'd8388608);

  // coarse status
  a_done_needs_run :
  assert property (@(posedge clk) rst_n && !seq_coarse_run |=> !coarse_done);

  a_disagree_needs_done :
  assert property (@(posedge clk) rst_n && disagree |-> $past(coarse_done));

  a_disagree_needs_lock :
  assert property (@(posedge clk) rst_n && $past(rst_n) && disagree |-> $past(fine_lock));

  c_fine_lock :
  cover property (@(posedge clk) !fine_lock ##1 fine_lock);

  c_disagree :
  cover property (@(posedge clk) !disagree ##1 disagree);

endmodule

bind tg_foe tg_foe_checker #(
    .NS(NS)
) u_tg_foe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .seq_coarse_run (seq_coarse_run),
    .seq_fine_en    (seq_fine_en),
    .seq_freq_hold  (seq_freq_hold),
    .seq_restart    (seq_restart),
    .out_valid      (out_valid),
    .out_suspect    (out_suspect),
    .out_x_data     (out_x_data),
    .out_y_data     (out_y_data),
    .coarse_done    (coarse_done),
    .fine_lock      (fine_lock),
    .fine_loop_lock (fine_loop_lock),
    .disagree       (disagree),
    .foe_freq       (foe_freq),
    .spread_avg     (spread_avg_reg),
    .coarse_word    (coarse_word),
    .coarse_estimate(coarse_estimate),
    .load_coarse    (load_coarse),
    .transfer_en    (transfer_en),
    .settle         (settle_reg),
    .coarse_run     (coarse_run)
);
