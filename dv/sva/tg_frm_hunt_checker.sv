// Count bound of the tg_frm header hunt
module tg_frm_hunt_checker #(
    parameter  NS         = 128,
    // The hunt compares at most 16 differences per offset and hypothesis
    localparam NSYM       = NS / 2,
    localparam HUNT_BOUND = (NSYM < 16) ? NSYM : 16,
    localparam COUNT_W    = $clog2(HUNT_BOUND) + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [NS/2*4*COUNT_W-1:0] part_a,
    input logic [NS/2*4*COUNT_W-1:0] part_b
);

  logic over;
  always_comb begin
    over = 1'b0;
    for (int index = 0; index < NSYM * 4; index++) begin
      if (part_a[index*COUNT_W+:COUNT_W] > COUNT_W'(HUNT_BOUND / 2) ||
          part_b[index*COUNT_W+:COUNT_W] > COUNT_W'(HUNT_BOUND - HUNT_BOUND / 2)) begin
        over = 1'b1;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !over);

endmodule

bind tg_frm_hunt tg_frm_hunt_checker #(
    .NS(NS)
) u_tg_frm_hunt_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .part_a(part_a_reg),
    .part_b(part_b_reg)
);
