`include "tg_defs.vh"

// Complex multiply by a constant in two register stages, rounded half up by SHIFT bits, with the
// same result as tg_cdc_cmul. Each of the four real products is a chain of carry-save adds, one
// per set bit of the factor, and is registered as two rows. The second stage reduces the rows of
// each sum to two and finishes with one carry-select add. Synthesis builds a product by a
// constant as shifted adds ending in a long ripple chain, which missed the clock at full size.
module tg_cdc_cmul_const #(
    parameter          AW    = 16,
    parameter          BW    = 16,
    parameter [BW-1:0] B_RE  = 0,
    parameter [BW-1:0] B_IM  = 0,
    parameter          SHIFT = 14,
    parameter          OW    = AW + BW + 1 - SHIFT
) (
    input  wire            clk,
    input  wire [2*AW-1:0] a,
    output reg  [2*OW-1:0] p
);
  localparam SUM_W = AW + BW + 2;
  localparam [SUM_W-1:0] ONE = 1;
  localparam [SUM_W-1:0] ROUND = ONE << (SHIFT - 1);

  // The sign bit of a factor weighs -2^(BW-1), and its row is inverted, so every negative
  // factor leaves a one to add. Subtracting the imaginary product inverts two more rows.
  localparam [SUM_W-1:0] RE_SIGN = {{(SUM_W - 1) {1'b0}}, B_RE[BW-1]};
  localparam [SUM_W-1:0] IM_SIGN = {{(SUM_W - 1) {1'b0}}, B_IM[BW-1]};
  localparam [SUM_W-1:0] CONST_RE = ROUND + 2 + RE_SIGN - IM_SIGN;
  localparam [SUM_W-1:0] CONST_IM = ROUND + RE_SIGN + IM_SIGN;

  `include "tg_csa.vh"

  // product by the factor as two rows {carry, sum}, short of the sign bit's one
  function [2*SUM_W-1:0] rows;
    input [AW-1:0] value;
    input [BW-1:0] factor;
    integer k;
    reg [SUM_W-1:0] wide;
    reg [SUM_W-1:0] term;
    reg [SUM_W-1:0] sum;
    reg [SUM_W-1:0] carry;
    reg [SUM_W-1:0] sum_next;
    begin
      wide  = {{(SUM_W - AW) {value[AW-1]}}, value};
      sum   = {SUM_W{1'b0}};
      carry = {SUM_W{1'b0}};
      for (k = 0; k < BW; k = k + 1) begin
        if (factor[k]) begin
          term = wide << k;
          if (k == BW - 1) term = ~term;
          sum_next = csa_sum(sum, carry, term);
          carry = csa_carry(sum, carry, term);
          sum = sum_next;
        end
      end
      rows = {carry, sum};
    end
  endfunction

  // rows of the four real products
  reg [2*SUM_W-1:0] rr_reg;
  reg [2*SUM_W-1:0] ii_reg;
  reg [2*SUM_W-1:0] ri_reg;
  reg [2*SUM_W-1:0] ir_reg;

  always @(posedge clk) begin
    rr_reg <= rows(a[AW-1:0], B_RE);
    ii_reg <= rows(a[2*AW-1:AW], B_IM);
    ri_reg <= rows(a[AW-1:0], B_IM);
    ir_reg <= rows(a[2*AW-1:AW], B_RE);
  end

  // combine and round
  wire [SUM_W-1:0] re_s0 = csa_sum(rr_reg[0+:SUM_W], rr_reg[SUM_W+:SUM_W], ~ii_reg[0+:SUM_W]);
  wire [SUM_W-1:0] re_c0 = csa_carry(rr_reg[0+:SUM_W], rr_reg[SUM_W+:SUM_W], ~ii_reg[0+:SUM_W]);
  wire [SUM_W-1:0] re_s1 = csa_sum(re_s0, re_c0, ~ii_reg[SUM_W+:SUM_W]);
  wire [SUM_W-1:0] re_c1 = csa_carry(re_s0, re_c0, ~ii_reg[SUM_W+:SUM_W]);
  wire [SUM_W-1:0] re_s2 = csa_sum(re_s1, re_c1, CONST_RE);
  wire [SUM_W-1:0] re_c2 = csa_carry(re_s1, re_c1, CONST_RE);
  wire [SUM_W-1:0] im_s0 = csa_sum(ri_reg[0+:SUM_W], ri_reg[SUM_W+:SUM_W], ir_reg[0+:SUM_W]);
  wire [SUM_W-1:0] im_c0 = csa_carry(ri_reg[0+:SUM_W], ri_reg[SUM_W+:SUM_W], ir_reg[0+:SUM_W]);
  wire [SUM_W-1:0] im_s1 = csa_sum(im_s0, im_c0, ir_reg[SUM_W+:SUM_W]);
  wire [SUM_W-1:0] im_c1 = csa_carry(im_s0, im_c0, ir_reg[SUM_W+:SUM_W]);
  wire [SUM_W-1:0] im_s2 = csa_sum(im_s1, im_c1, CONST_IM);
  wire [SUM_W-1:0] im_c2 = csa_carry(im_s1, im_c1, CONST_IM);

  // Only OW bits above SHIFT are kept; the callers size OW so the dropped high bits are sign
  // copies.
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

  always @(posedge clk) begin
    p <= {im_total[SHIFT+:OW], re_total[SHIFT+:OW]};
  end

endmodule
