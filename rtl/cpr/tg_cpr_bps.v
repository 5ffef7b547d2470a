`include "tg_defs.vh"

// Blind phase search for 16QAM on one polarization. Every symbol is turned by 32 test phases
// across a quarter turn, each rotated symbol's squared distance to the nearest 16QAM point is
// summed over the same sliding window as the fourth-power path, and the test phase with the
// smallest sum is the lane's estimate. The result is delayed to line up with the CORDIC.
module tg_cpr_bps #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire [                    3:0] window,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_data,
    output wire [    `TG_NSYM(NS)*16-1:0] phase,
    output wire [                   20:0] lane0_best,
    output wire [                   20:0] lane0_opposite
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam DW = `TG_DW;
  localparam AMP_W = 14;
  localparam PROD_W = DW + AMP_W;
  localparam SUM_W = PROD_W + 1;
  localparam TESTS = 32;
  localparam TEST_W = 5;
  localparam PHASE_STEP = 512;
  localparam D_W = 16;
  localparam ERR_W = 12;
  localparam SQ_W = 2 * ERR_W;
  localparam WMAX = 15;
  localparam LOOK = (WMAX + NSYM - 1) / NSYM;
  localparam SPAN = (2 * LOOK + 1) * NSYM;
  localparam CENTER = LOOK * NSYM;
  localparam LEAVES = 32;
  localparam LEVELS = 5;
  localparam WSUM_W = D_W + LEVELS;
  localparam ALIGN = 10;
  localparam INNER = 229;
  localparam OUTER = 687;
  localparam EDGE = 458;

  // Nearest 16QAM level of one component and the error from it
  function signed [ERR_W-1:0] level_error;
    input signed [DW-1:0] value;
    begin
      if (value >= EDGE) begin
        level_error = value - OUTER;
      end else if (value >= 0) begin
        level_error = value - INNER;
      end else if (value >= -EDGE) begin
        level_error = value + INNER;
      end else begin
        level_error = value + OUTER;
      end
    end
  endfunction

  // Each test phase keeps its own distance history, flattened with the oldest symbol first.
  // Keeping the histories apart, rather than in one wide word, keeps every select narrow.
  genvar b;
  genvar k;
  genvar j;
  generate
    for (b = 0; b < TESTS; b = b + 1) begin : g_path
      localparam integer TEST_TURN = b * PHASE_STEP + 65536 - (TESTS / 2) * PHASE_STEP;
      localparam [15:0] TEST_PHASE = TEST_TURN[15:0];
      wire [AMP_W-1:0] test_cos;
      wire [AMP_W-1:0] test_sin;
      // The outer symbols of the look-ahead vectors lie beyond the widest window.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SPAN*D_W-1:0] flat;
      /* verilator lint_on UNUSEDSIGNAL */

      tg_sincos u_test (
          .phase  (TEST_PHASE),
          .cos_out(test_cos),
          .sin_out(test_sin)
      );

      for (k = 0; k < NSYM; k = k + 1) begin : g_lane
        wire signed [DW-1:0] re = in_data[k*CW+:DW];
        wire signed [DW-1:0] im = in_data[k*CW+DW+:DW];
        wire signed [AMP_W-1:0] c = test_cos;
        wire signed [AMP_W-1:0] s = test_sin;
        reg signed [PROD_W-1:0] re_cos_reg;
        reg signed [PROD_W-1:0] im_sin_reg;
        reg signed [PROD_W-1:0] im_cos_reg;
        reg signed [PROD_W-1:0] re_sin_reg;
        reg signed [DW-1:0] rot_re_reg;
        reg signed [DW-1:0] rot_im_reg;
        reg [SQ_W-1:0] err_re_sq_reg;
        reg [SQ_W-1:0] err_im_sq_reg;
        reg [D_W-1:0] history_reg[0:2*LOOK];

        // rotation products
        always @(posedge clk) begin
          re_cos_reg <= re * c;
          im_sin_reg <= im * s;
          im_cos_reg <= im * c;
          re_sin_reg <= re * s;
        end

        // round and saturate as in the derotator
        wire signed [SUM_W-1:0] re_sum = re_cos_reg + im_sin_reg + (1 <<< 12);
        wire signed [SUM_W-1:0] im_sum = im_cos_reg - re_sin_reg + (1 <<< 12);
        wire signed [SUM_W-1:0] re_shift = re_sum >>> 13;
        wire signed [SUM_W-1:0] im_shift = im_sum >>> 13;

        always @(posedge clk) begin
          rot_re_reg <= (re_shift > 2047) ? 12'sd2047 :
              (re_shift < -2048) ? -12'sd2048 : re_shift[DW-1:0];
          rot_im_reg <= (im_shift > 2047) ? 12'sd2047 :
              (im_shift < -2048) ? -12'sd2048 : im_shift[DW-1:0];
        end

        // squared error to the nearest point
        wire signed [ERR_W-1:0] err_re = level_error(rot_re_reg);
        wire signed [ERR_W-1:0] err_im = level_error(rot_im_reg);

        always @(posedge clk) begin
          err_re_sq_reg <= err_re * err_re;
          err_im_sq_reg <= err_im * err_im;
        end

        // The distance is kept in units of 64, so its low bits drop out.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SQ_W:0] distance = {1'b0, err_re_sq_reg} + {1'b0, err_im_sq_reg};
        /* verilator lint_on UNUSEDSIGNAL */

        // distance history, index 0 is the newest vector
        always @(posedge clk) begin
          history_reg[0] <= (distance[SQ_W:6] > 19'h0ffff) ? 16'hffff : distance[6+D_W-1:6];
        end

        for (j = 1; j <= 2 * LOOK; j = j + 1) begin : g_history
          always @(posedge clk) begin
            history_reg[j] <= history_reg[j-1];
          end
        end

        for (j = 0; j <= 2 * LOOK; j = j + 1) begin : g_flat
          assign flat[((2*LOOK-j)*NSYM+k)*D_W+:D_W] = history_reg[j];
        end
      end
    end
  endgenerate

  // window sums per lane and test phase, then the smallest
  genvar i;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_search
      wire [TESTS*WSUM_W-1:0] sums;

      for (b = 0; b < TESTS; b = b + 1) begin : g_sum
        wire [LEAVES*WSUM_W-1:0] leaves;

        for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
          localparam DIST = (i > WMAX) ? i - WMAX : WMAX - i;
          if (i < 2 * WMAX + 1) begin : g_used
            localparam POS = CENTER + k + i - WMAX;
            wire in_window = (DIST == 0) || ({1'b0, window} >= DIST[4:0]);
            wire [D_W-1:0] term = g_path[b].flat[POS*D_W+:D_W];
            assign leaves[i*WSUM_W+:WSUM_W] = in_window ? {{(WSUM_W - D_W) {1'b0}}, term} :
                {WSUM_W{1'b0}};
          end else begin : g_pad
            assign leaves[i*WSUM_W+:WSUM_W] = {WSUM_W{1'b0}};
          end
        end

        tg_cpr_tree #(
            .WIDTH (WSUM_W),
            .LEVELS(LEVELS)
        ) u_tree (
            .clk   (clk),
            .leaves(leaves),
            .sum   (sums[b*WSUM_W+:WSUM_W])
        );
      end

      wire [TEST_W-1:0] best;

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
        reg [TESTS*WSUM_W-1:0] sums_reg[0:SEARCH-1];
        reg [WSUM_W-1:0] best_sum_reg[0:ALIGN-1];
        reg [WSUM_W-1:0] opposite_sum_reg[0:ALIGN-1];
        wire [TEST_W-1:0] opposite = {~best[TEST_W-1], best[TEST_W-2:0]};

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
