// Bound assertions for tg_cpr: valid and freeze protocol, flagging, the unwrap step bound, and
// the ranges of the window sums and test rotations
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
  localparam int FILL = 16;
  localparam int LOOK = (15 + NSYM - 1) / NSYM;
  localparam int LEVELS = $clog2(NSYM);
  localparam int PREFIX = (LEVELS + 1) / 2;
  // valid vectors seen when the unwrap output holds input vector FILL + LOOK at the earliest
  localparam int START_SEEN = FILL + LOOK + (20 + LOOK + LEVELS) + PREFIX + 2;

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
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !cpr_lock |-> out_suspect);

  a_restart_unlocks :
  assert property (@(posedge clk) rst_n && seq_restart |=> !cpr_lock);

  // unwrap step bound, one check per vector
  a_unwrap_step_x :
  assert property (@(posedge data_clk) disable iff (!rst_n) unwrapped_valid_x && $past(
      unwrapped_valid_x
  ) |-> steps_ok(
      unwrapped_x, $past(unwrapped_x[(NSYM-1)*16+:16])
  ));

  a_unwrap_step_y :
  assert property (@(posedge data_clk) disable iff (!rst_n) unwrapped_valid_y && $past(
      unwrapped_valid_y
  ) |-> steps_ok(
      unwrapped_y, $past(unwrapped_y[(NSYM-1)*16+:16])
  ));

  // unwrap start past the leftovers of the upstream pipelines
  int seen;

  always @(posedge clk) begin
    if (!rst_n || seq_restart) begin
      seen <= 0;
    end else if (in_valid && seen < START_SEEN) begin
      seen <= seen + 1;
    end
  end

  a_unwrap_start :
  assert property (@(posedge clk) disable iff (!rst_n) unwrapped_valid_x || unwrapped_valid_y |->
                   seen >= START_SEEN);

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

// Every window sum equals the plain sum of its 2W+1 terms, and that sum fits the window width,
// so the wrap of the running sums never shows. Terms are read as signed; a non-negative
// stream may use the full width as unsigned.
module tg_cpr_window_checker #(
    parameter NS          = 128,
    parameter WIDTH       = 21,
    parameter TERM_STAGES = 0
) (
    input logic                    clk,
    input logic                    ctrl_clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [             3:0] window,
    input logic [NS/2*WIDTH-1:0] terms,
    input logic [NS/2*WIDTH-1:0] sums
);

  localparam int NSYM = NS / 2;
  localparam int WMAX = 15;
  localparam int LOOK = (WMAX + NSYM - 1) / NSYM;
  localparam int CENTER = LOOK * NSYM;
  localparam int NEWEST = $clog2(NSYM) + 1;
  localparam int OLDEST = NEWEST + 2 * LOOK;
  // the running sums leave out the terms of the first TERM_STAGES vectors after reset
  localparam int FIRST = OLDEST + TERM_STAGES;

  // terms of the last valid vectors, [0] the latest
  logic [OLDEST:0][NSYM*WIDTH-1:0] history;
  int filled;

  always @(posedge clk) begin
    history <= {history[OLDEST-1:0], terms};
  end

  always @(posedge ctrl_clk) begin
    if (!rst_n) begin
      filled <= 0;
    end else if (in_valid && filled <= FIRST) begin
      filled <= filled + 1;
    end
  end

  function automatic logic sums_ok(input logic [OLDEST:0][NSYM*WIDTH-1:0] past,
                                   input logic [NSYM*WIDTH-1:0] got, input logic [3:0] half);
    longint total;
    logic [WIDTH-1:0] term;
    int position;
    sums_ok = 1'b1;
    for (int k = 0; k < NSYM; k++) begin
      total = 0;
      for (int d = -int'(half); d <= int'(half); d++) begin
        position = CENTER + k + d;
        term = past[OLDEST-position/NSYM][(position%NSYM)*WIDTH+:WIDTH];
        total += longint'($signed(term));
      end
      if (total < -(longint'(1) << (WIDTH - 1)) || total >= (longint'(1) << WIDTH)) sums_ok = 1'b0;
      if (total[WIDTH-1:0] != got[k*WIDTH+:WIDTH]) sums_ok = 1'b0;
    end
  endfunction

  a_window_sum :
  assert property (@(posedge clk) rst_n && filled > FIRST |-> sums_ok(history, sums, window));

endmodule

// The test rotation stays within 11,636 before rounding, so its saturation is never active.
module tg_cpr_bps_lane_checker (
    input logic            clk,
    input logic [32*2*16-1:0] turned,
    input logic [  32*5-1:0] distance
);

  localparam int LIMIT = 11636;

  function automatic logic turned_ok(input logic [32*2*16-1:0] values);
    logic signed [15:0] value;
    turned_ok = 1'b1;
    for (int i = 0; i < 64; i++) begin
      value = values[i*16+:16];
      if (value > LIMIT || value < -LIMIT) turned_ok = 1'b0;
    end
  endfunction

  a_rotation_bound :
  assert property (@(posedge clk) !$isunknown(turned) |-> turned_ok(turned));

  c_distance_limit :
  cover property (@(posedge clk) distance[4:0] == 5'd31);

endmodule

bind tg_cpr_window tg_cpr_window_checker #(
    .NS         (NS),
    .WIDTH      (WIDTH),
    .TERM_STAGES(TERM_STAGES)
) u_tg_cpr_window_checker (
    .clk     (clk),
    .ctrl_clk(ctrl_clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .window  (window),
    .terms   (terms),
    .sums    (sums)
);

bind tg_cpr_bps_lane tg_cpr_bps_lane_checker u_tg_cpr_bps_lane_checker (
    .clk     (clk),
    .turned  (turned),
    .distance(distance)
);
