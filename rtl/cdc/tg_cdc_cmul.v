`include "tg_defs.vh"

// Complex multiply in two register stages, rounded half up by SHIFT bits.
// Each real product is split on the B operand into a low unsigned part and a
// high signed part, so neither half is wider than the stage can take.
module tg_cdc_cmul #(
    parameter AW    = 16,
    parameter BW    = 16,
    parameter SHIFT = 14,
    parameter OW    = AW + BW + 1 - SHIFT
) (
    input  wire            clk,
    input  wire [2*AW-1:0] a,
    input  wire [2*BW-1:0] b,
    output reg  [2*OW-1:0] p
);
  localparam LOW_W = BW / 2;
  localparam HIGH_W = BW - LOW_W;
  localparam LP_W = AW + LOW_W + 1;
  localparam HP_W = AW + HIGH_W;
  localparam SUM_W = AW + BW + 2;
  localparam signed [SUM_W-1:0] ROUND = $signed({{(SUM_W - 1) {1'b0}}, 1'b1}) <<< (SHIFT - 1);

  // operands widened to the product they feed
  wire signed [LP_W-1:0] a_re_low = $signed({{(LP_W - AW) {a[AW-1]}}, a[AW-1:0]});
  wire signed [LP_W-1:0] a_im_low = $signed({{(LP_W - AW) {a[2*AW-1]}}, a[2*AW-1:AW]});
  wire signed [HP_W-1:0] a_re_high = $signed({{(HP_W - AW) {a[AW-1]}}, a[AW-1:0]});
  wire signed [HP_W-1:0] a_im_high = $signed({{(HP_W - AW) {a[2*AW-1]}}, a[2*AW-1:AW]});
  wire signed [LP_W-1:0] b_re_low = $signed({{(LP_W - LOW_W) {1'b0}}, b[LOW_W-1:0]});
  wire signed [LP_W-1:0] b_im_low = $signed({{(LP_W - LOW_W) {1'b0}}, b[BW+LOW_W-1:BW]});
  wire signed [HP_W-1:0] b_re_high = $signed({{(HP_W - HIGH_W) {b[BW-1]}}, b[BW-1:LOW_W]});
  wire signed [HP_W-1:0] b_im_high = $signed({{(HP_W - HIGH_W) {b[2*BW-1]}}, b[2*BW-1:BW+LOW_W]});

  // partial products
  reg signed  [LP_W-1:0] rr_low_reg;
  reg signed  [LP_W-1:0] ii_low_reg;
  reg signed  [LP_W-1:0] ri_low_reg;
  reg signed  [LP_W-1:0] ir_low_reg;
  reg signed  [HP_W-1:0] rr_high_reg;
  reg signed  [HP_W-1:0] ii_high_reg;
  reg signed  [HP_W-1:0] ri_high_reg;
  reg signed  [HP_W-1:0] ir_high_reg;

  always @(posedge clk) begin
    rr_low_reg  <= a_re_low * b_re_low;
    ii_low_reg  <= a_im_low * b_im_low;
    ri_low_reg  <= a_re_low * b_im_low;
    ir_low_reg  <= a_im_low * b_re_low;
    rr_high_reg <= a_re_high * b_re_high;
    ii_high_reg <= a_im_high * b_im_high;
    ri_high_reg <= a_re_high * b_im_high;
    ir_high_reg <= a_im_high * b_re_high;
  end

  // combine and round
  wire signed [SUM_W-1:0] rr_high = $signed(
      {{(SUM_W - HP_W) {rr_high_reg[HP_W-1]}}, rr_high_reg}
  ) <<< LOW_W;
  wire signed [SUM_W-1:0] ii_high = $signed(
      {{(SUM_W - HP_W) {ii_high_reg[HP_W-1]}}, ii_high_reg}
  ) <<< LOW_W;
  wire signed [SUM_W-1:0] ri_high = $signed(
      {{(SUM_W - HP_W) {ri_high_reg[HP_W-1]}}, ri_high_reg}
  ) <<< LOW_W;
  wire signed [SUM_W-1:0] ir_high = $signed(
      {{(SUM_W - HP_W) {ir_high_reg[HP_W-1]}}, ir_high_reg}
  ) <<< LOW_W;
  wire signed [SUM_W-1:0] rr_low = $signed({{(SUM_W - LP_W) {rr_low_reg[LP_W-1]}}, rr_low_reg});
  wire signed [SUM_W-1:0] ii_low = $signed({{(SUM_W - LP_W) {ii_low_reg[LP_W-1]}}, ii_low_reg});
  wire signed [SUM_W-1:0] ri_low = $signed({{(SUM_W - LP_W) {ri_low_reg[LP_W-1]}}, ri_low_reg});
  wire signed [SUM_W-1:0] ir_low = $signed({{(SUM_W - LP_W) {ir_low_reg[LP_W-1]}}, ir_low_reg});
  // The real sum subtracts by inverting, so its constant carries the two missing ones. Each sum
  // is reduced to two rows by carry-save adds and finished by one carry-select add.
  localparam [SUM_W-1:0] ROUND_RE = ROUND + 2;
  localparam [SUM_W-1:0] ROUND_IM = ROUND;

  `include "tg_csa.vh"

  wire [SUM_W-1:0] re_s0 = csa_sum(rr_high, ~ii_high, rr_low);
  wire [SUM_W-1:0] re_c0 = csa_carry(rr_high, ~ii_high, rr_low);
  wire [SUM_W-1:0] re_s1 = csa_sum(re_s0, re_c0, ~ii_low);
  wire [SUM_W-1:0] re_c1 = csa_carry(re_s0, re_c0, ~ii_low);
  wire [SUM_W-1:0] re_s2 = csa_sum(re_s1, re_c1, ROUND_RE);
  wire [SUM_W-1:0] re_c2 = csa_carry(re_s1, re_c1, ROUND_RE);
  wire [SUM_W-1:0] im_s0 = csa_sum(ri_high, ir_high, ri_low);
  wire [SUM_W-1:0] im_c0 = csa_carry(ri_high, ir_high, ri_low);
  wire [SUM_W-1:0] im_s1 = csa_sum(im_s0, im_c0, ir_low);
  wire [SUM_W-1:0] im_c1 = csa_carry(im_s0, im_c0, ir_low);
  wire [SUM_W-1:0] im_s2 = csa_sum(im_s1, im_c1, ROUND_IM);
  wire [SUM_W-1:0] im_c2 = csa_carry(im_s1, im_c1, ROUND_IM);

  // The carry out is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SUM_W:0] re_total;
  wire [  SUM_W:0] im_total;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cdc_add #(
      .W(SUM_W)
  ) u_add_re (
      .a  (re_s2),
      .b  (re_c2),
      .sum(re_total)
  );

  tg_cdc_add #(
      .W(SUM_W)
  ) u_add_im (
      .a  (im_s2),
      .b  (im_c2),
      .sum(im_total)
  );

  wire signed [SUM_W-1:0] re_sum = $signed(re_total[SUM_W-1:0]);
  wire signed [SUM_W-1:0] im_sum = $signed(im_total[SUM_W-1:0]);

  // Only OW bits of the shifted sums are kept; the callers size OW so the
  // dropped high bits are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] re_shift = re_sum >>> SHIFT;
  wire signed [SUM_W-1:0] im_shift = im_sum >>> SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    p <= {im_shift[OW-1:0], re_shift[OW-1:0]};
  end

endmodule
