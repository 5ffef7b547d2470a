`include "tg_defs.vh"

// Twiddle multiply of one P-lane vector in three register stages: the input,
// the partial products, and their sum. The input register is the second level
// of the butterfly in front, so that every multiplier starts at a register of
// the stage, which is built apart at full size. In an in-cycle stage lane
// g*L + i + u*(L/R) is multiplied by W_L^(i*u); in the cross stage (CROSS = 1)
// lane m is multiplied by W_L^(m*c) with c the block cycle of the word, given
// with the word at the input. INV conjugates the twiddle for the inverse.
module tg_cdc_twiddle #(
    parameter P     = 16,
    parameter L     = 16,
    parameter R     = 4,
    parameter W     = 16,
    parameter CROSS = 0,
    parameter INV   = 0
) (
    input  wire             clk,
    // Only the cross stage selects its twiddle by block cycle.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      1:0] cyc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [P*2*W-1:0] in_data,
    output wire [P*2*W-1:0] out_data
);
  localparam TW_W = 16;
  localparam real TW_ONE = 16384.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam SPACING = L / R;

  function integer twiddle_re;
    input integer exponent;
    input integer length;
    real angle;
    begin
      angle = TWO_PI * $itor(exponent) / $itor(length);
      twiddle_re = $rtoi($floor(TW_ONE * $cos(angle) + 0.5));
    end
  endfunction

  function integer twiddle_im;
    input integer exponent;
    input integer length;
    input integer conjugate;
    real angle;
    begin
      angle = TWO_PI * $itor(exponent) / $itor(length);
      if (conjugate != 0) twiddle_im = $rtoi($floor(TW_ONE * $sin(angle) + 0.5));
      else twiddle_im = $rtoi($floor(-TW_ONE * $sin(angle) + 0.5));
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      localparam OFFSET = lane % L;
      localparam EXPONENT = (OFFSET % SPACING) * (OFFSET / SPACING);
      wire [2*W-1:0] lane_in = in_data[lane*2*W+:2*W];
      wire [2*W-1:0] lane_out;

      if (CROSS != 0) begin : g_cross
        localparam integer RE0_VALUE = twiddle_re(0, L);
        localparam [TW_W-1:0] RE0 = RE0_VALUE[TW_W-1:0];
        localparam integer IM0_VALUE = twiddle_im(0, L, INV);
        localparam [TW_W-1:0] IM0 = IM0_VALUE[TW_W-1:0];
        localparam integer RE1_VALUE = twiddle_re(lane, L);
        localparam [TW_W-1:0] RE1 = RE1_VALUE[TW_W-1:0];
        localparam integer IM1_VALUE = twiddle_im(lane, L, INV);
        localparam [TW_W-1:0] IM1 = IM1_VALUE[TW_W-1:0];
        localparam integer RE2_VALUE = twiddle_re(2 * lane, L);
        localparam [TW_W-1:0] RE2 = RE2_VALUE[TW_W-1:0];
        localparam integer IM2_VALUE = twiddle_im(2 * lane, L, INV);
        localparam [TW_W-1:0] IM2 = IM2_VALUE[TW_W-1:0];
        localparam integer RE3_VALUE = twiddle_re(3 * lane, L);
        localparam [TW_W-1:0] RE3 = RE3_VALUE[TW_W-1:0];
        localparam integer IM3_VALUE = twiddle_im(3 * lane, L, INV);
        localparam [TW_W-1:0] IM3 = IM3_VALUE[TW_W-1:0];
        tg_cdc_cross_lane #(
            .W(W)
        ) u_lane (
            .clk     (clk),
            .cyc     (cyc),
            .factors ({IM3, RE3, IM2, RE2, IM1, RE1, IM0, RE0}),
            .in_data (lane_in),
            .out_data(lane_out)
        );
      end else if (EXPONENT == 0) begin : g_unit
        reg [2*W-1:0] delay_reg[0:2];
        always @(posedge clk) begin
          delay_reg[0] <= lane_in;
          delay_reg[1] <= delay_reg[0];
          delay_reg[2] <= delay_reg[1];
        end
        assign lane_out = delay_reg[2];
      end else begin : g_const
        localparam integer RE_VALUE = twiddle_re(EXPONENT, L);
        localparam [TW_W-1:0] RE = RE_VALUE[TW_W-1:0];
        localparam integer IM_VALUE = twiddle_im(EXPONENT, L, INV);
        localparam [TW_W-1:0] IM = IM_VALUE[TW_W-1:0];
        reg [2*W-1:0] in_reg;
        always @(posedge clk) in_reg <= lane_in;
        tg_cdc_cmul_const #(
            .AW   (W),
            .BW   (TW_W),
            .B_RE (RE),
            .B_IM (IM),
            .SHIFT(14),
            .OW   (W)
        ) u_mul (
            .clk(clk),
            .a  (in_reg),
            .p  (lane_out)
        );
      end

      assign out_data[lane*2*W+:2*W] = lane_out;
    end
  endgenerate

endmodule
