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
  localparam SUM_W = POWER_W + LEVELS;
  localparam TOTAL_W = SUM_W + 2;
  localparam [TOTAL_W-1:0] SPEC_MAX = {{(TOTAL_W - `TG_SPEC_W) {1'b0}}, {`TG_SPEC_W{1'b1}}};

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

  // adder trees
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = TERMS >> level;
      localparam NODE_W = POWER_W + level;
      wire [NODES*NODE_W-1:0] pos_sum;
      wire [NODES*NODE_W-1:0] neg_sum;
      if (level == 0) begin : g_leaf
        assign pos_sum = pos_terms;
        assign neg_sum = neg_terms;
      end else begin : g_node
        for (node = 0; node < NODES; node = node + 1) begin : g_add
          reg  [NODE_W-1:0] pos_reg;
          reg  [NODE_W-1:0] neg_reg;
          wire [NODE_W-2:0] pos_a = g_level[level-1].pos_sum[(2*node)*(NODE_W-1)+:NODE_W-1];
          wire [NODE_W-2:0] pos_b = g_level[level-1].pos_sum[(2*node+1)*(NODE_W-1)+:NODE_W-1];
          wire [NODE_W-2:0] neg_a = g_level[level-1].neg_sum[(2*node)*(NODE_W-1)+:NODE_W-1];
          wire [NODE_W-2:0] neg_b = g_level[level-1].neg_sum[(2*node+1)*(NODE_W-1)+:NODE_W-1];
          always @(posedge clk) begin
            pos_reg <= {1'b0, pos_a} + {1'b0, pos_b};
            neg_reg <= {1'b0, neg_a} + {1'b0, neg_b};
          end
          assign pos_sum[node*NODE_W+:NODE_W] = pos_reg;
          assign neg_sum[node*NODE_W+:NODE_W] = neg_reg;
        end
      end
    end
  endgenerate

  wire [  SUM_W-1:0] pos_cycle = g_level[LEVELS].pos_sum;
  wire [  SUM_W-1:0] neg_cycle = g_level[LEVELS].neg_sum;

  // block sums
  reg  [TOTAL_W-1:0] pos_acc_reg;
  reg  [TOTAL_W-1:0] neg_acc_reg;
  wire               cycle_valid = valid_pipe_reg[DELAY-1];
  wire [        1:0] cycle_index = cyc_pipe_reg[DELAY-1];
  wire [TOTAL_W-1:0] pos_total = pos_acc_reg + {{(TOTAL_W - SUM_W) {1'b0}}, pos_cycle};
  wire [TOTAL_W-1:0] neg_total = neg_acc_reg + {{(TOTAL_W - SUM_W) {1'b0}}, neg_cycle};

  always @(posedge clk) begin
    if (cycle_valid) begin
      if (cycle_index == 2'd0) begin
        pos_acc_reg <= {{(TOTAL_W - SUM_W) {1'b0}}, pos_cycle};
        neg_acc_reg <= {{(TOTAL_W - SUM_W) {1'b0}}, neg_cycle};
      end else begin
        pos_acc_reg <= pos_total;
        neg_acc_reg <= neg_total;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      spec_valid <= 1'b0;
      spec_pos   <= {`TG_SPEC_W{1'b0}};
      spec_neg   <= {`TG_SPEC_W{1'b0}};
    end else begin
      spec_valid <= cycle_valid && cycle_index == 2'd3;
      if (cycle_valid && cycle_index == 2'd3) begin
        spec_pos <= (pos_total > SPEC_MAX) ? SPEC_MAX[`TG_SPEC_W-1:0] : pos_total[`TG_SPEC_W-1:0];
        spec_neg <= (neg_total > SPEC_MAX) ? SPEC_MAX[`TG_SPEC_W-1:0] : neg_total[`TG_SPEC_W-1:0];
      end
    end
  end

endmodule
