`include "tg_defs.vh"

// Per-block power sums over a positive and a negative bin range, both
// polarizations together, for the coarse frequency estimator. Squares take
// two stages, a registered adder tree sums the lanes, and the four cycles of
// a block are added before the single saturation to 32 bits.
module tg_cdc_spec #(
    parameter NS    = 8,
    parameter BIN_W = 18
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      bin_valid,
    input  wire [               1:0] bin_cyc,
    input  wire [  2*NS*2*BIN_W-1:0] bins_x,
    input  wire [  2*NS*2*BIN_W-1:0] bins_y,
    input  wire [`TG_CIDX_W(NS)-1:0] cfg_spec_lo,
    input  wire [`TG_CIDX_W(NS)-1:0] cfg_spec_hi,
    output reg                       spec_valid,
    output reg  [    `TG_SPEC_W-1:0] spec_pos,
    output reg  [    `TG_SPEC_W-1:0] spec_neg
);
  localparam N = 8 * NS;
  localparam P = 2 * NS;
  localparam LOG_N = $clog2(N);
  localparam LOG_P = $clog2(P);
  localparam STAGES = (LOG_P + 1) / 2;
  localparam IDX_W = LOG_N;
  localparam SB = LOG_N / 2 - 2;
  localparam PS = LOG_N - 2 * SB;
  localparam POWER_W = 2 * BIN_W - PS;
  localparam TERMS = 2 * P;
  localparam LEVELS = $clog2(TERMS);

  // natural bin index of lane p in cycle c
  function [IDX_W-1:0] bin_index;
    input [1:0] cycle;
    input [LOG_P-1:0] lane;
    integer stage;
    integer digit_w;
    integer bit_index;
    reg [LOG_P-1:0] k2;
    begin
      k2 = {LOG_P{1'b0}};
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        digit_w = (stage == STAGES - 1 && (LOG_P % 2) == 1) ? 1 : 2;
        for (bit_index = 0; bit_index < digit_w; bit_index = bit_index + 1) begin
          k2[2*stage+bit_index] = lane[LOG_P-2*stage-digit_w+bit_index];
        end
      end
      bin_index = {k2, cycle};
    end
  endfunction

  // tag delay: squares 2, tree LEVELS
  localparam DELAY = 2 + LEVELS;
  reg     [DELAY-1:0] valid_pipe_reg;
  reg     [      1:0] cyc_pipe_reg   [0:DELAY-1];

  integer             stage_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {DELAY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[DELAY-2:0], bin_valid};
    end
  end

  always @(posedge clk) begin
    cyc_pipe_reg[0] <= bin_cyc;
    for (stage_index = 1; stage_index < DELAY; stage_index = stage_index + 1) begin
      cyc_pipe_reg[stage_index] <= cyc_pipe_reg[stage_index-1];
    end
  end

  // squares and masks
  wire [TERMS*POWER_W-1:0] pos_terms;
  wire [TERMS*POWER_W-1:0] neg_terms;
  wire [  2*P*2*BIN_W-1:0] all_bins = {bins_y, bins_x};

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      localparam integer LANE_INDEX = term % P;
      localparam [LOG_P-1:0] LANE = LANE_INDEX[LOG_P-1:0];

      tg_cdc_spec_term #(
          .BIN_W(BIN_W),
          .IDX_W(IDX_W),
          .PS   (PS)
      ) u_term (
          .clk        (clk),
          .positive   (bin_index(bin_cyc, LANE)),
          .cfg_spec_lo(cfg_spec_lo),
          .cfg_spec_hi(cfg_spec_hi),
          .bin        (all_bins[term*2*BIN_W+:2*BIN_W]),
          .pos_term   (pos_terms[term*POWER_W+:POWER_W]),
          .neg_term   (neg_terms[term*POWER_W+:POWER_W])
      );
    end
  endgenerate

  // Adder trees in split form. Every node keeps its low SPEC_W bits, the carry out of their last
  // add and its high bits apart, and the carry joins the high bits one level later. We do this
  // because a full-width node (up to 45 bits at NS = 128) was built as a ripple chain that missed
  // the clock. The low add is a carry-select add, because a 32-bit ripple chain still missed.
  localparam SPLIT = `TG_SPEC_W;
  localparam HIGH0_W = POWER_W - SPLIT + 1;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = TERMS >> level;
      localparam HIGH_W = HIGH0_W + level;
      wire [ NODES*SPLIT-1:0] pos_low;
      wire [ NODES*SPLIT-1:0] neg_low;
      wire [       NODES-1:0] pos_carry;
      wire [       NODES-1:0] neg_carry;
      wire [NODES*HIGH_W-1:0] pos_high;
      wire [NODES*HIGH_W-1:0] neg_high;
      if (level == 0) begin : g_leaf
        for (node = 0; node < NODES; node = node + 1) begin : g_split
          wire [POWER_W:0] pos_term = {1'b0, pos_terms[node*POWER_W+:POWER_W]};
          wire [POWER_W:0] neg_term = {1'b0, neg_terms[node*POWER_W+:POWER_W]};
          assign pos_low[node*SPLIT+:SPLIT] = pos_term[SPLIT-1:0];
          assign neg_low[node*SPLIT+:SPLIT] = neg_term[SPLIT-1:0];
          assign pos_high[node*HIGH_W+:HIGH_W] = pos_term[POWER_W:SPLIT];
          assign neg_high[node*HIGH_W+:HIGH_W] = neg_term[POWER_W:SPLIT];
        end
        assign pos_carry = {NODES{1'b0}};
        assign neg_carry = {NODES{1'b0}};
      end else begin : g_node
        for (node = 0; node < NODES; node = node + 1) begin : g_add
          localparam LEFT = 2 * node;
          localparam RIGHT = 2 * node + 1;
          reg [SPLIT-1:0] pos_low_reg;
          reg [SPLIT-1:0] neg_low_reg;
          reg pos_carry_reg;
          reg neg_carry_reg;
          reg [HIGH_W-1:0] pos_high_reg;
          reg [HIGH_W-1:0] neg_high_reg;
          wire [HIGH_W-2:0] pos_high_a = g_level[level-1].pos_high[LEFT*(HIGH_W-1)+:HIGH_W-1];
          wire [HIGH_W-2:0] pos_high_b = g_level[level-1].pos_high[RIGHT*(HIGH_W-1)+:HIGH_W-1];
          wire [HIGH_W-2:0] neg_high_a = g_level[level-1].neg_high[LEFT*(HIGH_W-1)+:HIGH_W-1];
          wire [HIGH_W-2:0] neg_high_b = g_level[level-1].neg_high[RIGHT*(HIGH_W-1)+:HIGH_W-1];
          wire [1:0] pos_carries = {1'b0, g_level[level-1].pos_carry[LEFT]} +
              {1'b0, g_level[level-1].pos_carry[RIGHT]};
          wire [1:0] neg_carries = {1'b0, g_level[level-1].neg_carry[LEFT]} +
              {1'b0, g_level[level-1].neg_carry[RIGHT]};

          wire [SPLIT:0] pos_low_sum;
          wire [SPLIT:0] neg_low_sum;

          tg_cdc_add #(
              .W(SPLIT)
          ) u_add_pos (
              .a  (g_level[level-1].pos_low[LEFT*SPLIT+:SPLIT]),
              .b  (g_level[level-1].pos_low[RIGHT*SPLIT+:SPLIT]),
              .sum(pos_low_sum)
          );

          tg_cdc_add #(
              .W(SPLIT)
          ) u_add_neg (
              .a  (g_level[level-1].neg_low[LEFT*SPLIT+:SPLIT]),
              .b  (g_level[level-1].neg_low[RIGHT*SPLIT+:SPLIT]),
              .sum(neg_low_sum)
          );

          always @(posedge clk) begin
            {pos_carry_reg, pos_low_reg} <= pos_low_sum;
            {neg_carry_reg, neg_low_reg} <= neg_low_sum;
            pos_high_reg <= {1'b0, pos_high_a} + {1'b0, pos_high_b} +
                {{(HIGH_W - 2) {1'b0}}, pos_carries};
            neg_high_reg <= {1'b0, neg_high_a} + {1'b0, neg_high_b} +
                {{(HIGH_W - 2) {1'b0}}, neg_carries};
          end

          assign pos_low[node*SPLIT+:SPLIT] = pos_low_reg;
          assign neg_low[node*SPLIT+:SPLIT] = neg_low_reg;
          assign pos_carry[node] = pos_carry_reg;
          assign neg_carry[node] = neg_carry_reg;
          assign pos_high[node*HIGH_W+:HIGH_W] = pos_high_reg;
          assign neg_high[node*HIGH_W+:HIGH_W] = neg_high_reg;
        end
      end
    end
  endgenerate

  // block sums, in the same split form
  localparam CYCLE_HIGH_W = HIGH0_W + LEVELS;
  localparam ACC_HIGH_W = CYCLE_HIGH_W + 2;
  wire [SPLIT-1:0] pos_cycle_low = g_level[LEVELS].pos_low;
  wire [SPLIT-1:0] neg_cycle_low = g_level[LEVELS].neg_low;
  wire pos_cycle_carry = g_level[LEVELS].pos_carry;
  wire neg_cycle_carry = g_level[LEVELS].neg_carry;
  wire [ACC_HIGH_W-1:0] pos_cycle_high = {2'b00, g_level[LEVELS].pos_high};
  wire [ACC_HIGH_W-1:0] neg_cycle_high = {2'b00, g_level[LEVELS].neg_high};

  reg [SPLIT-1:0] pos_acc_low_reg;
  reg [SPLIT-1:0] neg_acc_low_reg;
  reg pos_acc_carry_reg;
  reg neg_acc_carry_reg;
  reg [ACC_HIGH_W-1:0] pos_acc_high_reg;
  reg [ACC_HIGH_W-1:0] neg_acc_high_reg;
  wire cycle_valid = valid_pipe_reg[DELAY-1];
  wire [1:0] cycle_index = cyc_pipe_reg[DELAY-1];
  wire [SPLIT:0] pos_low_total;
  wire [SPLIT:0] neg_low_total;

  tg_cdc_add #(
      .W(SPLIT)
  ) u_total_pos (
      .a  (pos_acc_low_reg),
      .b  (pos_cycle_low),
      .sum(pos_low_total)
  );

  tg_cdc_add #(
      .W(SPLIT)
  ) u_total_neg (
      .a  (neg_acc_low_reg),
      .b  (neg_cycle_low),
      .sum(neg_low_total)
  );
  wire [1:0] pos_acc_carries = {1'b0, pos_acc_carry_reg} + {1'b0, pos_cycle_carry};
  wire [1:0] neg_acc_carries = {1'b0, neg_acc_carry_reg} + {1'b0, neg_cycle_carry};

  always @(posedge clk) begin
    if (cycle_valid) begin
      if (cycle_index == 2'd0) begin
        pos_acc_low_reg   <= pos_cycle_low;
        neg_acc_low_reg   <= neg_cycle_low;
        pos_acc_carry_reg <= pos_cycle_carry;
        neg_acc_carry_reg <= neg_cycle_carry;
        pos_acc_high_reg  <= pos_cycle_high;
        neg_acc_high_reg  <= neg_cycle_high;
      end else begin
        {pos_acc_carry_reg, pos_acc_low_reg} <= pos_low_total;
        {neg_acc_carry_reg, neg_acc_low_reg} <= neg_low_total;
        pos_acc_high_reg <= pos_acc_high_reg + pos_cycle_high +
            {{(ACC_HIGH_W - 2) {1'b0}}, pos_acc_carries};
        neg_acc_high_reg <= neg_acc_high_reg + neg_cycle_high +
            {{(ACC_HIGH_W - 2) {1'b0}}, neg_acc_carries};
      end
    end
  end

  // Every part is a sum of powers, so the block sum reaches 2^SPEC_W exactly when a high part, a
  // pending carry or the carry of the last low add is set. The high parts need no add here.
  wire pos_over = pos_low_total[SPLIT] | pos_acc_carry_reg | pos_cycle_carry |
      (|pos_acc_high_reg) | (|pos_cycle_high);
  wire neg_over = neg_low_total[SPLIT] | neg_acc_carry_reg | neg_cycle_carry |
      (|neg_acc_high_reg) | (|neg_cycle_high);

  always @(posedge clk) begin
    if (!rst_n) begin
      spec_valid <= 1'b0;
      spec_pos   <= {`TG_SPEC_W{1'b0}};
      spec_neg   <= {`TG_SPEC_W{1'b0}};
    end else begin
      spec_valid <= cycle_valid && cycle_index == 2'd3;
      if (cycle_valid && cycle_index == 2'd3) begin
        spec_pos <= pos_over ? {`TG_SPEC_W{1'b1}} : pos_low_total[SPLIT-1:0];
        spec_neg <= neg_over ? {`TG_SPEC_W{1'b1}} : neg_low_total[SPLIT-1:0];
      end
    end
  end

endmodule
