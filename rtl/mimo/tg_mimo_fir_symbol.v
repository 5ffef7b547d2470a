`include "tg_defs.vh"

// One output symbol of the four-filter butterfly, X and Y: 30 complex products per
// polarization over the 15 window samples of the symbol, summed, rounded to 12 bits and
// clipped to +-2047, five clocks after the window and taps. The result also leaves ahead of the
// output register, for the gradient path's own copy.
module tg_mimo_fir_symbol (
    input  wire                           clk,
    input  wire [    `TG_NTAP*`TG_CW-1:0] win_x,
    input  wire [    `TG_NTAP*`TG_CW-1:0] win_y,
    input  wire [4*`TG_NTAP*2*`TG_TW-1:0] taps,
    output wire [             `TG_CW-1:0] out_x,
    output wire [             `TG_CW-1:0] out_y,
    output wire [             `TG_CW-1:0] result_x,
    output wire [             `TG_CW-1:0] result_y
);

  localparam DW = `TG_DW;
  localparam TW = `TG_TW;
  localparam NTAP = `TG_NTAP;
  localparam PW = TW + DW;
  localparam NTERM = 2 * NTAP * 2;
  localparam AW = 32;
  localparam OUT_MAX = 2047;
  localparam [11:0] OUT_MAX_NEG = 12'h801;

  // Rounding offsets, below 2^12. Inverted products of the real sums each lack a +1.
  localparam [11:0] ROUND_RE = 2048 + 2 * NTAP;
  localparam [11:0] ROUND_IM = 2048;

  // Products, one set per polarization
  reg        [2*NTERM*PW-1:0] prod_re_reg;
  reg        [2*NTERM*PW-1:0] prod_im_reg;
  reg        [2*NTERM*PW-1:0] prod_re_next;
  reg        [2*NTERM*PW-1:0] prod_im_next;
  wire       [      2*AW-1:0] sum_re;
  wire       [      2*AW-1:0] sum_im;
  reg        [    `TG_CW-1:0] out_x_reg;
  reg        [    `TG_CW-1:0] out_y_reg;
  reg        [    `TG_CW-1:0] out_x_next;
  reg        [    `TG_CW-1:0] out_y_next;

  integer                     p;
  integer                     f;
  integer                     k;
  integer                     term;
  integer                     widx;
  integer                     tidx;
  reg signed [        TW-1:0] tap_re;
  reg signed [        TW-1:0] tap_im;
  reg signed [        DW-1:0] smp_re;
  reg signed [        DW-1:0] smp_im;
  reg signed [        PW-1:0] prod_rr;
  reg signed [        PW-1:0] prod_ii;
  reg signed [        PW-1:0] prod_ri;
  reg signed [        PW-1:0] prod_ir;

  always @* begin
    for (p = 0; p < 2; p = p + 1) begin
      for (f = 0; f < 2; f = f + 1) begin
        for (k = 0; k < NTAP; k = k + 1) begin
          tidx   = ((2 * p + f) * NTAP + k) * 2;
          tap_re = taps[tidx*TW+:TW];
          tap_im = taps[(tidx+1)*TW+:TW];
          widx   = NTAP - 1 - k;
          if (f == 0) begin
            smp_re = win_x[widx*`TG_CW+:DW];
            smp_im = win_x[widx*`TG_CW+DW+:DW];
          end else begin
            smp_re = win_y[widx*`TG_CW+:DW];
            smp_im = win_y[widx*`TG_CW+DW+:DW];
          end
          prod_rr = tap_re * smp_re;
          prod_ii = tap_im * smp_im;
          prod_ri = tap_re * smp_im;
          prod_ir = tap_im * smp_re;
          term = p * NTERM + (f * NTAP + k) * 2;
          prod_re_next[term*PW+:PW] = prod_rr;
          prod_re_next[(term+1)*PW+:PW] = ~prod_ii;
          prod_im_next[term*PW+:PW] = prod_ri;
          prod_im_next[(term+1)*PW+:PW] = prod_ir;
        end
      end
    end
  end

  always @(posedge clk) begin
    prod_re_reg <= prod_re_next;
    prod_im_reg <= prod_im_next;
  end

  // Adder trees
  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_sum
      tg_mimo_tree #(
          .N     (NTERM),
          .IW    (PW),
          .OW    (AW),
          .STAGES(3),
          .CARRY_SELECT(1)
      ) u_tree_re (
          .clk     (clk),
          .in_terms(prod_re_reg[gp*NTERM*PW+:NTERM*PW]),
          .out_sum (sum_re[gp*AW+:AW])
      );
      tg_mimo_tree #(
          .N     (NTERM),
          .IW    (PW),
          .OW    (AW),
          .STAGES(3),
          .CARRY_SELECT(1)
      ) u_tree_im (
          .clk     (clk),
          .in_terms(prod_im_reg[gp*NTERM*PW+:NTERM*PW]),
          .out_sum (sum_im[gp*AW+:AW])
      );
    end
  endgenerate

  // Round and clip. The offset only carries into bit 12, so the clip tests and the rounded
  // value are formed for both carries and picked by it, with no add across the sum.
  function [DW-1:0] round_clip;
    input [AW-1:0] sum;
    input [11:0] offset;
    reg                  carry;
    reg signed [AW-13:0] base;
    reg                  over;
    reg                  under;
    reg        [ DW-1:0] value;
    begin
      carry = {1'b0, sum[11:0]} >= 13'd4096 - {1'b0, offset};
      base  = sum[AW-1:12];
      if (carry) begin
        over  = base >= OUT_MAX;
        under = base < -OUT_MAX - 1;
        value = base[DW-1:0] + 1'b1;
      end else begin
        over  = base > OUT_MAX;
        under = base < -OUT_MAX;
        value = base[DW-1:0];
      end
      if (over) begin
        round_clip = OUT_MAX;
      end else if (under) begin
        round_clip = OUT_MAX_NEG;
      end else begin
        round_clip = value;
      end
    end
  endfunction

  always @* begin
    out_x_next[0+:DW]  = round_clip(sum_re[0+:AW], ROUND_RE);
    out_x_next[DW+:DW] = round_clip(sum_im[0+:AW], ROUND_IM);
    out_y_next[0+:DW]  = round_clip(sum_re[AW+:AW], ROUND_RE);
    out_y_next[DW+:DW] = round_clip(sum_im[AW+:AW], ROUND_IM);
  end

  always @(posedge clk) begin
    out_x_reg <= out_x_next;
    out_y_reg <= out_y_next;
  end

  assign out_x    = out_x_reg;
  assign out_y    = out_y_reg;
  assign result_x = out_x_next;
  assign result_y = out_y_next;

endmodule
