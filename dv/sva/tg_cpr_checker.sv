// Bound assertions for tg_cpr: valid and freeze protocol, flagging and the unwrap step bound
module tg_cpr_checker #(
    parameter NS = 128
) (
    input logic               clk,
    input logic               rst_n,
    input logic               data_clk,
    input logic               in_valid,
    input logic               seq_restart,
    input logic               out_valid,
    input logic               out_suspect,
    input logic [NS/2*24-1:0] out_x_data,
    input logic [NS/2*24-1:0] out_y_data,
    input logic               cpr_lock,
    input logic [NS/2*16-1:0] unwrapped_x,
    input logic [NS/2*16-1:0] unwrapped_y,
    input logic               unwrapped_valid_x,
    input logic               unwrapped_valid_y
);

  localparam NSYM = NS / 2;
  localparam int STEP_LIMIT = 8192;

  // True when no adjacent lanes, nor the first lane and the previous vector's last, differ by
  // more than an eighth of a turn
  function automatic logic steps_ok(input logic [NSYM*16-1:0] phases, input logic [15:0] last);
    logic [15:0] earlier;
    logic signed [15:0] step;
    steps_ok = 1'b1;
    earlier  = last;
    for (int k = 0; k < NSYM; k++) begin
      step = phases[k*16+:16] - earlier;
      if (step < -STEP_LIMIT || step > STEP_LIMIT) steps_ok = 1'b0;
      earlier = phases[k*16+:16];
    end
  endfunction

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
  ));

  // flagging while unlocked
  a_unlocked_flagged :
  assert property (@(posedge clk) out_valid && !cpr_lock |-> out_suspect);

  a_restart_unlocks :
  assert property (@(posedge clk) rst_n && seq_restart |=> !cpr_lock);

  // unwrap step bound, one check per vector
  a_unwrap_step_x :
  assert property (@(posedge data_clk) unwrapped_valid_x && $past(
      unwrapped_valid_x
  ) |-> steps_ok(
      unwrapped_x, $past(unwrapped_x[(NSYM-1)*16+:16])
  ));

  a_unwrap_step_y :
  assert property (@(posedge data_clk) unwrapped_valid_y && $past(
      unwrapped_valid_y
  ) |-> steps_ok(
      unwrapped_y, $past(unwrapped_y[(NSYM-1)*16+:16])
  ));

  c_locked :
  cover property (@(posedge clk) !cpr_lock ##1 cpr_lock);

endmodule

bind tg_cpr tg_cpr_checker #(
    .NS(NS)
) u_tg_cpr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .data_clk         (data_clk),
    .in_valid         (in_valid),
    .seq_restart      (seq_restart),
    .out_valid        (out_valid),
    .out_suspect      (out_suspect),
    .out_x_data       (out_x_data),
    .out_y_data       (out_y_data),
    .cpr_lock         (cpr_lock),
    .unwrapped_x      (unwrapped_x),
    .unwrapped_y      (unwrapped_y),
    .unwrapped_valid_x(unwrapped_valid_x),
    .unwrapped_valid_y(unwrapped_valid_y)
);
