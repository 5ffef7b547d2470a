// Advance, loss and restart rules of tg_srcmon
`include "tg_defs.vh"

module tg_srcmon_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         in_adv,
    input wire                         seq_restart,
    input wire                         src_ok,
    input wire                         src_loss,
    input wire [`TG_SRC_LAGS*2*16-1:0] mucma_corr
);

  // One pulse per declared loss, with the lock already down
  a_loss_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) src_loss |=> !src_loss);

  a_loss_drops_ok :
  assert property (@(posedge clk) disable iff (!rst_n) src_loss |-> !src_ok);

  // Only a reset or seq_restart raises src_ok again
  a_ok_rises_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      src_ok
  ) |-> $past(
      !rst_n
  ) || $past(
      seq_restart, 2
  ));

  // Without an advance or a restart nothing moves
  a_frozen_without_advance :
  assert property (@(posedge clk) (!in_adv && !seq_restart) ##1 rst_n |=> $stable(
      mucma_corr
  ) && $stable(
      src_ok
  ));

  c_loss :
  cover property (@(posedge clk) disable iff (!rst_n) src_loss);

endmodule

bind tg_srcmon tg_srcmon_checker u_tg_srcmon_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_adv     (in_adv),
    .seq_restart(seq_restart),
    .src_ok     (src_ok),
    .src_loss   (src_loss),
    .mucma_corr (mucma_corr)
);
