`include "tg_defs.vh"

// Blind phase search for 16QAM on one polarization. Each lane slice turns its symbol by the 32
// test phases and gives 5-bit distances to the nearest 16QAM point. Per test phase the
// distances of all lanes go through one shared window, and the test phase with the smallest
// sum is the lane's estimate, delayed to line up with the fourth-power path's CORDIC.
module tg_cpr_bps #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           ctrl_clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire [                    3:0] window,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_data,
    output wire [    `TG_NSYM(NS)*16-1:0] phase,
    output wire [                    9:0] lane0_best,
    output wire [                    9:0] lane0_opposite
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam TESTS = 32;
  localparam TEST_W = 5;
  localparam DIST_W = 5;
  localparam WSUM_W = DIST_W + 5;
  localparam ALIGN = 10;
  // the search input register of tg_cpr and the four stages of a lane
  localparam TERM_STAGES = 5;

  // lane slices
  wire [TESTS*DIST_W-1:0] distance[0:NSYM-1];

  genvar k;
  genvar b;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_lane
      tg_cpr_bps_lane u_lane (
          .clk     (clk),
          .in_data (in_data[k*CW+:CW]),
          .distance(distance[k])
      );
    end
  endgenerate

  // one shared window per test phase
  wire [NSYM*WSUM_W-1:0] phase_sums[0:TESTS-1];

  generate
    for (b = 0; b < TESTS; b = b + 1) begin : g_test
      wire [NSYM*WSUM_W-1:0] terms;

      for (k = 0; k < NSYM; k = k + 1) begin : g_term
        assign terms[k*WSUM_W+:WSUM_W] = {
          {(WSUM_W - DIST_W) {1'b0}}, distance[k][b*DIST_W+:DIST_W]
        };
      end

      tg_cpr_window #(
          .NS         (NS),
          .WIDTH      (WSUM_W),
          .TERM_STAGES(TERM_STAGES)
      ) u_window (
          .clk     (clk),
          .ctrl_clk(ctrl_clk),
          .rst_n   (rst_n),
          .in_valid(in_valid),
          .window  (window),
          .terms   (terms),
          .sums    (phase_sums[b])
      );
    end
  endgenerate

  // smallest sum per lane
  genvar j;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_search
      wire [TESTS*WSUM_W-1:0] sums;
      wire [      TEST_W-1:0] best;

      for (b = 0; b < TESTS; b = b + 1) begin : g_gather
        assign sums[b*WSUM_W+:WSUM_W] = phase_sums[b][k*WSUM_W+:WSUM_W];
      end

      tg_cpr_argmin #(
          .WIDTH (WSUM_W),
          .LEVELS(TEST_W)
      ) u_argmin (
          .clk   (clk),
          .values(sums),
          .index (best)
      );

      // Lane 0 also keeps its sums until the search is done, for the lock metric.
      if (k == 0) begin : g_metric
        localparam SEARCH = 3;
        reg  [TESTS*WSUM_W-1:0] sums_reg                                       [0:SEARCH-1];
        reg  [      WSUM_W-1:0] best_sum_reg                                   [ 0:ALIGN-1];
        reg  [      WSUM_W-1:0] opposite_sum_reg                               [ 0:ALIGN-1];
        wire [      TEST_W-1:0] opposite = {~best[TEST_W-1], best[TEST_W-2:0]};

        always @(posedge clk) begin
          sums_reg[0] <= sums;
        end

        for (j = 1; j < SEARCH; j = j + 1) begin : g_wait
          always @(posedge clk) begin
            sums_reg[j] <= sums_reg[j-1];
          end
        end

        always @(posedge clk) begin
          best_sum_reg[0]     <= sums_reg[SEARCH-1][best*WSUM_W+:WSUM_W];
          opposite_sum_reg[0] <= sums_reg[SEARCH-1][opposite*WSUM_W+:WSUM_W];
        end

        for (j = 1; j < ALIGN; j = j + 1) begin : g_align_sum
          always @(posedge clk) begin
            best_sum_reg[j]     <= best_sum_reg[j-1];
            opposite_sum_reg[j] <= opposite_sum_reg[j-1];
          end
        end

        assign lane0_best     = best_sum_reg[ALIGN-1];
        assign lane0_opposite = opposite_sum_reg[ALIGN-1];
      end

      // align with the fourth-power path
      reg [TEST_W-1:0] best_reg[0:ALIGN-1];

      always @(posedge clk) begin
        best_reg[0] <= best;
      end

      for (j = 1; j < ALIGN; j = j + 1) begin : g_align
        always @(posedge clk) begin
          best_reg[j] <= best_reg[j-1];
        end
      end

      // (best - 16) * 512
      assign phase[k*16+:16] = {
        {3{~best_reg[ALIGN-1][TEST_W-1]}}, best_reg[ALIGN-1][TEST_W-2:0], 9'd0
      };
    end
  endgenerate

endmodule
