// Valid, freeze and centering rules of tg_mimo
`include "tg_defs.vh"

module tg_mimo_checker #(
    parameter NS = 128
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           in_valid,
    input wire                           seq_center_en,
    input wire                           out_valid,
    input wire                           out_suspect,
    input wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    input wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    input wire                           valid_q,
    input wire                           taps_reset_q,
    input wire                           hold_q,
    input wire                           center_en_q,
    input wire                           y_restart_q,
    input wire                           y_reload,
    input wire                           shift_late,
    input wire                           shift_early,
    input wire [4*`TG_NTAP*2*`TG_TW-1:0] taps,
    input wire                           retry,
    input wire                           mimo_lock
);

  wire shift = shift_late || shift_early;

  // Output valid is the input valid two cycles later
  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##2 out_valid);

  a_bubble_follows :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##2 !out_valid);

  // A bubble freezes the output registers
  a_bubble_freezes_output :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##2 $stable(
      out_x_data
  ) && $stable(
      out_y_data
  ) && $stable(
      out_suspect
  ));

  // Taps move only on a valid vector or a tap reset
  a_taps_frozen_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_q && !taps_reset_q |=> $stable(taps));

  a_hold_freezes_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_q && !taps_reset_q && !y_restart_q && !y_reload && !shift |=> $stable(
      taps
  ));

  // Centering only while enabled
  a_shift_needs_center_en :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> center_en_q && valid_q);

  a_no_shift_after_center_off :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_center_en |=> !shift);

  a_shift_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n) !(shift_late && shift_early));

  c_shift :
  cover property (@(posedge clk) disable iff (!rst_n) shift);

  // A retry restarts an unlocked, adapting equalizer only
  a_retry_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) retry |-> valid_q && !hold_q && !mimo_lock);

  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry);

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(mimo_lock));

endmodule

bind tg_mimo tg_mimo_checker #(
    .NS(NS)
) u_tg_mimo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .seq_center_en(seq_center_en),
    .out_valid    (out_valid),
    .out_suspect  (out_suspect),
    .out_x_data   (out_x_data),
    .out_y_data   (out_y_data),
    .valid_q      (valid_q),
    .taps_reset_q (taps_reset_q),
    .hold_q       (hold_q),
    .center_en_q  (center_en_q),
    .y_restart_q  (y_restart_q),
    .y_reload     (y_reload),
    .shift_late   (shift_late),
    .shift_early  (shift_early),
    .taps         (taps),
    .retry        (retry),
    .mimo_lock    (mimo_lock)
);
