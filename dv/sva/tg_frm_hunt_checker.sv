// Count bound and best-hit rule of the tg_frm header hunt
module tg_frm_hunt_checker #(
    parameter  NS         = 128,
    // The hunt compares at most 16 differences per offset and hypothesis
    localparam NSYM       = NS / 2,
    localparam HUNT_BOUND = (NSYM < 16) ? NSYM : 16,
    localparam COUNT_W    = $clog2(HUNT_BOUND) + 1,
    localparam LEAVES     = NSYM * 4,
    localparam LEVELS     = $clog2(LEAVES)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      step,
    input logic [NS/2*4*COUNT_W-1:0] part_a,
    input logic [NS/2*4*COUNT_W-1:0] part_b,
    input logic [        LEAVES-1:0] leaf_hits,
    input logic [LEAVES*COUNT_W-1:0] leaf_counts,
    input logic [        LEAVES-1:0] hits,
    input logic                      best_any,
    input logic [        LEVELS-2:0] best_pair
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

  // Leaves delayed like the compare tree, then the best hit found by a plain search
  logic [LEAVES-1:0] hits_delay[LEVELS+1];
  logic [LEAVES*COUNT_W-1:0] counts_delay[LEVELS+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int level = 0; level <= LEVELS; level++) begin
        hits_delay[level]   <= '0;
        counts_delay[level] <= '0;
      end
    end else if (step) begin
      hits_delay[0]   <= leaf_hits;
      counts_delay[0] <= leaf_counts;
      for (int level = 1; level <= LEVELS; level++) begin
        hits_delay[level]   <= hits_delay[level-1];
        counts_delay[level] <= counts_delay[level-1];
      end
    end
  end

  // A strictly better hit at the last offset of the previous vector voids the best hit
  logic expect_any;
  logic [LEVELS-2:0] expect_pair;
  logic [COUNT_W-1:0] expect_count;
  logic edge_any;
  logic [COUNT_W-1:0] edge_count;
  always_comb begin
    edge_any   = 1'b0;
    edge_count = '0;
    for (int leaf = LEAVES - 4; leaf < LEAVES; leaf++) begin
      if (hits_delay[LEVELS][leaf] &&
          counts_delay[LEVELS][leaf*COUNT_W+:COUNT_W] >= edge_count) begin
        edge_any   = 1'b1;
        edge_count = counts_delay[LEVELS][leaf*COUNT_W+:COUNT_W];
      end
    end
    expect_any   = 1'b0;
    expect_pair  = '0;
    expect_count = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      if (hits_delay[LEVELS-1][leaf] &&
          (!expect_any || counts_delay[LEVELS-1][leaf*COUNT_W+:COUNT_W] > expect_count)) begin
        expect_any   = 1'b1;
        expect_pair  = (LEVELS - 1)'(leaf / 2);
        expect_count = counts_delay[LEVELS-1][leaf*COUNT_W+:COUNT_W];
      end
    end
    if (expect_any && edge_any && edge_count > expect_count) begin
      expect_any = 1'b0;
    end
  end

  a_hits_delay :
  assert property (@(posedge clk) disable iff (!rst_n) hits == hits_delay[LEVELS-1]);

  a_best_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      best_any == expect_any && (!expect_any || best_pair == expect_pair));

endmodule

bind tg_frm_hunt tg_frm_hunt_checker #(
    .NS(NS)
) u_tg_frm_hunt_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .step       (step),
    .part_a     (part_a_reg),
    .part_b     (part_b_reg),
    .leaf_hits  (hits_reg),
    .leaf_counts(count_reg),
    .hits       (hits),
    .best_any   (best_any),
    .best_pair  (best_pair)
);
