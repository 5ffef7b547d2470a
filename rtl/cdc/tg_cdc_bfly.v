`include "tg_defs.vh"

// One radix-4 or radix-2 butterfly stage across a P-lane vector, in two
// register levels. The forward stage grows by log2(R) bits and is exact; the
// inverse stage (INV = 1) divides by R, rounding half up, and keeps its width.
// A stage that feeds a twiddle leaves its second register to the twiddle's input
// (OUT_REG = 0).
module tg_cdc_bfly #(
    parameter P       = 16,
    parameter L       = 16,
    parameter R       = 4,
    parameter W       = 16,
    parameter INV     = 0,
    parameter OUT_REG = 1,
    parameter OW      = (INV != 0) ? W : W + $clog2(R)
) (
    input  wire              clk,
    input  wire [ P*2*W-1:0] in_data,
    output wire [P*2*OW-1:0] out_data
);
  localparam SPACING = L / R;
  localparam GROUPS = P / L;
  localparam HALF_W = W + 1;
  localparam FULL_W = W + 2;
  // The inverse adds its rounding constant to the outer pairs of the first level, so the second
  // level holds one add. With the constant the radix-4 pairs need one more bit.
  localparam PAIR_W = (INV != 0 && R == 4) ? FULL_W : HALF_W;
  localparam signed [PAIR_W-1:0] HALF_LSB = (INV == 0) ? 0 : (R == 4) ? 2 : 1;

  genvar group;
  genvar index;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (index = 0; index < SPACING; index = index + 1) begin : g_point
        localparam BASE = group * L + index;

        if (R == 4) begin : g_radix4
          wire signed [W-1:0] a0_re = $signed(in_data[(BASE)*2*W+:W]);
          wire signed [W-1:0] a0_im = $signed(in_data[(BASE)*2*W+W+:W]);
          wire signed [W-1:0] a1_re = $signed(in_data[(BASE+SPACING)*2*W+:W]);
          wire signed [W-1:0] a1_im = $signed(in_data[(BASE+SPACING)*2*W+W+:W]);
          wire signed [W-1:0] a2_re = $signed(in_data[(BASE+2*SPACING)*2*W+:W]);
          wire signed [W-1:0] a2_im = $signed(in_data[(BASE+2*SPACING)*2*W+W+:W]);
          wire signed [W-1:0] a3_re = $signed(in_data[(BASE+3*SPACING)*2*W+:W]);
          wire signed [W-1:0] a3_im = $signed(in_data[(BASE+3*SPACING)*2*W+W+:W]);

          // sums and differences of the outer pairs
          reg signed [PAIR_W-1:0] s02_re_reg;
          reg signed [PAIR_W-1:0] s02_im_reg;
          reg signed [PAIR_W-1:0] d02_re_reg;
          reg signed [PAIR_W-1:0] d02_im_reg;
          reg signed [HALF_W-1:0] s13_re_reg;
          reg signed [HALF_W-1:0] s13_im_reg;
          reg signed [HALF_W-1:0] d13_re_reg;
          reg signed [HALF_W-1:0] d13_im_reg;

          wire signed [PAIR_W-1:0] x0_re = $signed({{(PAIR_W - W) {a0_re[W-1]}}, a0_re});
          wire signed [PAIR_W-1:0] x0_im = $signed({{(PAIR_W - W) {a0_im[W-1]}}, a0_im});
          wire signed [PAIR_W-1:0] x2_re = $signed({{(PAIR_W - W) {a2_re[W-1]}}, a2_re});
          wire signed [PAIR_W-1:0] x2_im = $signed({{(PAIR_W - W) {a2_im[W-1]}}, a2_im});

          always @(posedge clk) begin
            s02_re_reg <= x0_re + x2_re + HALF_LSB;
            s02_im_reg <= x0_im + x2_im + HALF_LSB;
            d02_re_reg <= x0_re - x2_re + HALF_LSB;
            d02_im_reg <= x0_im - x2_im + HALF_LSB;
            s13_re_reg <= a1_re + a3_re;
            s13_im_reg <= a1_im + a3_im;
            d13_re_reg <= a1_re - a3_re;
            d13_im_reg <= a1_im - a3_im;
          end

          // Forward b1 = d02 - j*d13 and b3 = d02 + j*d13; the inverse swaps them.
          wire signed [FULL_W-1:0] b0_re = s02_re_reg + s13_re_reg;
          wire signed [FULL_W-1:0] b0_im = s02_im_reg + s13_im_reg;
          wire signed [FULL_W-1:0] b2_re = s02_re_reg - s13_re_reg;
          wire signed [FULL_W-1:0] b2_im = s02_im_reg - s13_im_reg;
          wire signed [FULL_W-1:0] bm_re = d02_re_reg + d13_im_reg;
          wire signed [FULL_W-1:0] bm_im = d02_im_reg - d13_re_reg;
          wire signed [FULL_W-1:0] bp_re = d02_re_reg - d13_im_reg;
          wire signed [FULL_W-1:0] bp_im = d02_im_reg + d13_re_reg;
          wire signed [FULL_W-1:0] b1_re = (INV != 0) ? bp_re : bm_re;
          wire signed [FULL_W-1:0] b1_im = (INV != 0) ? bp_im : bm_im;
          wire signed [FULL_W-1:0] b3_re = (INV != 0) ? bm_re : bp_re;
          wire signed [FULL_W-1:0] b3_im = (INV != 0) ? bm_im : bp_im;
          wire [8*FULL_W-1:0] b_all = {b3_im, b3_re, b2_im, b2_re, b1_im, b1_re, b0_im, b0_re};

          genvar out_index;
          for (out_index = 0; out_index < 8; out_index = out_index + 1) begin : g_out
            localparam POS = BASE + (out_index / 2) * SPACING;
            localparam PART = out_index % 2;
            wire signed [FULL_W-1:0] value = $signed(b_all[out_index*FULL_W+:FULL_W]);
            wire [OW-1:0] result;
            if (INV != 0) begin : g_round
              // An average of R inputs fits the input width, so the top bits
              // of the rounded sum are sign copies.
              /* verilator lint_off UNUSEDSIGNAL */
              wire signed [FULL_W-1:0] rounded = value >>> 2;
              /* verilator lint_on UNUSEDSIGNAL */
              assign result = rounded[OW-1:0];
            end else begin : g_exact
              assign result = value[OW-1:0];
            end
            if (OUT_REG != 0) begin : g_reg
              reg [OW-1:0] out_reg;
              always @(posedge clk) out_reg <= result;
              assign out_data[POS*2*OW+PART*OW+:OW] = out_reg;
            end else begin : g_wire
              assign out_data[POS*2*OW+PART*OW+:OW] = result;
            end
          end
        end else begin : g_radix2
          wire signed [W-1:0] a0_re = $signed(in_data[(BASE)*2*W+:W]);
          wire signed [W-1:0] a0_im = $signed(in_data[(BASE)*2*W+W+:W]);
          wire signed [W-1:0] a1_re = $signed(in_data[(BASE+SPACING)*2*W+:W]);
          wire signed [W-1:0] a1_im = $signed(in_data[(BASE+SPACING)*2*W+W+:W]);

          reg signed [HALF_W-1:0] b0_re_reg;
          reg signed [HALF_W-1:0] b0_im_reg;
          reg signed [HALF_W-1:0] b1_re_reg;
          reg signed [HALF_W-1:0] b1_im_reg;

          always @(posedge clk) begin
            b0_re_reg <= a0_re + a1_re + HALF_LSB;
            b0_im_reg <= a0_im + a1_im + HALF_LSB;
            b1_re_reg <= a0_re - a1_re + HALF_LSB;
            b1_im_reg <= a0_im - a1_im + HALF_LSB;
          end

          wire [4*HALF_W-1:0] b_all = {b1_im_reg, b1_re_reg, b0_im_reg, b0_re_reg};

          genvar out_index;
          for (out_index = 0; out_index < 4; out_index = out_index + 1) begin : g_out
            localparam POS = BASE + (out_index / 2) * SPACING;
            localparam PART = out_index % 2;
            wire signed [HALF_W-1:0] value = $signed(b_all[out_index*HALF_W+:HALF_W]);
            wire [OW-1:0] result;
            if (INV != 0) begin : g_round
              // An average of R inputs fits the input width, so the top bits
              // of the rounded sum are sign copies.
              /* verilator lint_off UNUSEDSIGNAL */
              wire signed [HALF_W-1:0] rounded = value >>> 1;
              /* verilator lint_on UNUSEDSIGNAL */
              assign result = rounded[OW-1:0];
            end else begin : g_exact
              assign result = value[OW-1:0];
            end
            if (OUT_REG != 0) begin : g_reg
              reg [OW-1:0] out_reg;
              always @(posedge clk) out_reg <= result;
              assign out_data[POS*2*OW+PART*OW+:OW] = out_reg;
            end else begin : g_wire
              assign out_data[POS*2*OW+PART*OW+:OW] = result;
            end
          end
        end
      end
    end
  endgenerate

endmodule
