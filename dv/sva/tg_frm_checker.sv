// Bound assertions for tg_frm: bubbles, slips, block count per superframe and lock state
module tg_frm_checker #(
    parameter NS = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    out_valid,
    input logic                    out_suspect,
    input logic                    out_header,
    input logic                    out_last,
    input logic                    frm_lock,
    input logic                    slip,
    input logic [             1:0] frm_hypothesis,
    input logic                    pilot_valid,
    input logic [$clog2(NS/2)-1:0] pilot_lane_x,
    input logic [$clog2(NS/2)-1:0] pilot_lane_y,
    input logic [       NS*24-1:0] window_x,
    input logic [       NS*24-1:0] window_y,
    input logic [     NS/2*24-1:0] aligned_x,
    input logic [     NS/2*24-1:0] aligned_y
);

  // Block index since the last header, and whether the sequence was broken by a loss
  logic [6:0] index_reg;
  logic seen_reg;
  logic broken_reg;
  wire [6:0] index_next = index_reg + 7'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_reg  <= 7'd0;
      seen_reg   <= 1'b0;
      broken_reg <= 1'b1;
    end else begin
      if (out_valid && out_header) begin
        index_reg  <= 7'd0;
        seen_reg   <= 1'b1;
        broken_reg <= !frm_lock;
      end else if (out_valid) begin
        index_reg <= index_next;
      end
      if (!frm_lock && !(out_valid && out_header)) begin
        broken_reg <= 1'b1;
      end
    end
  end

  // Bubbles carry no block
  a_bubble_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(in_valid) |-> !out_valid && !slip);

  // Slips only on flagged data blocks
  a_slip_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) slip |-> out_valid && out_suspect && !out_header);

  // 63 data blocks between headers, tlast on the last one
  a_data_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_header && seen_reg && !broken_reg |-> index_next <= 7'd63 &&
      out_last == (index_next == 7'd63));

  a_header_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_header && seen_reg && !broken_reg |-> index_reg == 7'd63);

  a_first_is_header :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !seen_reg |-> out_header);

  // Lock state
  a_pilot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_valid == frm_lock);

  a_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n) frm_lock && $past(
      frm_lock
  ) |-> $stable(
      frm_hypothesis
  ) && $stable(
      pilot_lane_x
  ) && $stable(
      pilot_lane_y
  ));

  // the lane rotators match a plain shift of the window by the pilot lane
  logic [NS*24-1:0] shifted_x;
  logic [NS*24-1:0] shifted_y;
  assign shifted_x = window_x >> (pilot_lane_x * 24);
  assign shifted_y = window_y >> (pilot_lane_y * 24);

  a_align_x :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_x == shifted_x[NS/2*24-1:0]);

  a_align_y :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_y == shifted_y[NS/2*24-1:0]);

  c_slip :
  cover property (@(posedge clk) slip);

  c_superframe :
  cover property (@(posedge clk) out_valid && out_last);

endmodule

bind tg_frm tg_frm_checker #(
    .NS(NS)
) u_tg_frm_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .out_valid     (out_valid),
    .out_suspect   (out_suspect),
    .out_header    (out_header),
    .out_last      (out_last),
    .frm_lock      (frm_lock),
    .slip          (slip),
    .frm_hypothesis(frm_hypothesis),
    .pilot_valid   (pilot_valid),
    .pilot_lane_x  (pilot_lane_x),
    .pilot_lane_y  (pilot_lane_y),
    .window_x      (window_x),
    .window_y      (window_y),
    .aligned_x     (aligned_x),
    .aligned_y     (aligned_y)
);
