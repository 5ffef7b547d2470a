// Bound assertions for tg_foe: valid and freeze protocol, flagging, hold and term ranges
module tg_foe_checker #(
    parameter NS = 128
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               seq_coarse_run,
    input logic               seq_fine_en,
    input logic               seq_freq_hold,
    input logic               out_valid,
    input logic               out_suspect,
    input logic [NS/2*24-1:0] out_x_data,
    input logic [NS/2*24-1:0] out_y_data,
    input logic               coarse_done,
    input logic               fine_lock,
    input logic               disagree,
    input logic [       31:0] foe_freq,
    input logic [       23:0] spread_avg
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
      foe_freq
  ));

  // flagging
  a_unlocked_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && seq_fine_en && !fine_lock |-> out_suspect);

  a_lock_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) fine_lock |-> seq_fine_en);

  // hold freezes both terms
  a_hold :
  assert property (@(posedge clk) rst_n && seq_freq_hold |=> $stable(foe_freq));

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

  c_fine_lock :
  cover property (@(posedge clk) !fine_lock ##1 fine_lock);

  c_disagree :
  cover property (@(posedge clk) !disagree ##1 disagree);

endmodule

bind tg_foe tg_foe_checker #(
    .NS(NS)
) u_tg_foe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .seq_coarse_run(seq_coarse_run),
    .seq_fine_en   (seq_fine_en),
    .seq_freq_hold (seq_freq_hold),
    .out_valid     (out_valid),
    .out_suspect   (out_suspect),
    .out_x_data    (out_x_data),
    .out_y_data    (out_y_data),
    .coarse_done   (coarse_done),
    .fine_lock     (fine_lock),
    .disagree      (disagree),
    .foe_freq      (foe_freq),
    .spread_avg    (spread_avg_reg)
);
