`include "tg_defs.vh"

// Power of one bin in two stages, with the masks of the positive and negative ranges. The
// bin's natural index comes from the caller, so every lane has the same logic.
module tg_cdc_spec_term #(
    parameter BIN_W = 18,
    parameter IDX_W = 10,
    parameter PS    = 2
) (
    input  wire                  clk,
    input  wire [     IDX_W-1:0] positive,
    input  wire [     IDX_W-1:0] cfg_spec_lo,
    input  wire [     IDX_W-1:0] cfg_spec_hi,
    input  wire [   2*BIN_W-1:0] bin,
    output wire [2*BIN_W-PS-1:0] pos_term,
    output wire [2*BIN_W-PS-1:0] neg_term
);

  localparam LOW_W = BIN_W / 2;
  localparam HIGH_W = BIN_W - LOW_W;
  localparam SQ_W = 2 * BIN_W;
  localparam POWER_W = SQ_W - PS;

  wire [IDX_W-1:0] negative = -positive;
  reg pos_mask_reg;
  reg neg_mask_reg;
  reg pos_take_reg;
  reg neg_take_reg;
  reg [POWER_W-1:0] power_reg;
  reg signed [2*HIGH_W-1:0] high_reg[0:1];
  reg signed [HIGH_W+LOW_W:0] cross_reg[0:1];
  reg [2*LOW_W-1:0] low_reg[0:1];

  always @(posedge clk) begin
    pos_mask_reg <= positive >= cfg_spec_lo && positive <= cfg_spec_hi;
    neg_mask_reg <= negative >= cfg_spec_lo && negative <= cfg_spec_hi;
  end

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [BIN_W-1:0] value = bin[part*BIN_W+:BIN_W];
      wire signed [2*HIGH_W-1:0] high = $signed({{HIGH_W{value[BIN_W-1]}}, value[BIN_W-1:LOW_W]});
      wire signed [HIGH_W+LOW_W:0] high_wide = $signed(
          {{(LOW_W + 1) {value[BIN_W-1]}}, value[BIN_W-1:LOW_W]}
      );
      wire signed [HIGH_W+LOW_W:0] low_wide = $signed({{(HIGH_W + 1) {1'b0}}, value[LOW_W-1:0]});
      wire [2*LOW_W-1:0] low = {{LOW_W{1'b0}}, value[LOW_W-1:0]};
      always @(posedge clk) begin
        high_reg[part]  <= high * high;
        cross_reg[part] <= high_wide * low_wide;
        low_reg[part]   <= low * low;
      end
    end
  endgenerate

  // v^2 = h^2 2^(2L) + 2 h l 2^L + l^2. The sum is never negative, and its low PS bits are
  // dropped by the definition of the bin power. The six rows are reduced by carry-save adds and
  // finished by one carry-select add.
  localparam SUM_W = SQ_W + 1;

  `include "tg_csa.vh"

  wire [SUM_W-1:0] high_0 = {{(SUM_W - 2 * HIGH_W) {high_reg[0][2*HIGH_W-1]}}, high_reg[0]} <<
      (2 * LOW_W);
  wire [SUM_W-1:0] high_1 = {{(SUM_W - 2 * HIGH_W) {high_reg[1][2*HIGH_W-1]}}, high_reg[1]} <<
      (2 * LOW_W);
  wire [SUM_W-1:0] cross_0 = {
    {(SQ_W - HIGH_W - LOW_W) {cross_reg[0][HIGH_W+LOW_W]}}, cross_reg[0]
  } << (LOW_W + 1);
  wire [SUM_W-1:0] cross_1 = {
    {(SQ_W - HIGH_W - LOW_W) {cross_reg[1][HIGH_W+LOW_W]}}, cross_reg[1]
  } << (LOW_W + 1);
  wire [SUM_W-1:0] low_0 = {{(SUM_W - 2 * LOW_W) {1'b0}}, low_reg[0]};
  wire [SUM_W-1:0] low_1 = {{(SUM_W - 2 * LOW_W) {1'b0}}, low_reg[1]};
  wire [SUM_W-1:0] row_s0 = csa_sum(high_0, high_1, cross_0);
  wire [SUM_W-1:0] row_c0 = csa_carry(high_0, high_1, cross_0);
  wire [SUM_W-1:0] row_s1 = csa_sum(cross_1, low_0, low_1);
  wire [SUM_W-1:0] row_c1 = csa_carry(cross_1, low_0, low_1);
  wire [SUM_W-1:0] row_s2 = csa_sum(row_s0, row_c0, row_s1);
  wire [SUM_W-1:0] row_c2 = csa_carry(row_s0, row_c0, row_s1);
  wire [SUM_W-1:0] row_s3 = csa_sum(row_s2, row_c2, row_c1);
  wire [SUM_W-1:0] row_c3 = csa_carry(row_s2, row_c2, row_c1);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_cdc_add #(
      .W(SUM_W)
  ) u_add (
      .a  (row_s3),
      .b  (row_c3),
      .sum(square_sum)
  );

  always @(posedge clk) begin
    pos_take_reg <= pos_mask_reg;
    neg_take_reg <= neg_mask_reg;
    power_reg    <= $unsigned(square_sum[SQ_W-1:PS]);
  end

  assign pos_term = pos_take_reg ? power_reg : {POWER_W{1'b0}};
  assign neg_term = neg_take_reg ? power_reg : {POWER_W{1'b0}};

endmodule
