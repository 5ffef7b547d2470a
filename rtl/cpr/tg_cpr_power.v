`include "tg_defs.vh"

// Fourth power of one symbol by two complex squarings, each rounded and saturated, with its
// magnitude for the incoherent sum. An input register and four register stages.
module tg_cpr_power (
    input  wire              clk,
    input  wire [`TG_CW-1:0] in_data,
    output wire [      15:0] power_re,
    output wire [      15:0] power_im,
    output wire [      15:0] power_mag
);

  localparam DW = `TG_DW;
  localparam PROD_W = 2 * DW;
  localparam EXT_W = PROD_W + 2;
  localparam V_W = 16;

  reg signed [DW-1:0] re_reg;
  reg signed [DW-1:0] im_reg;
  reg signed [PROD_W-1:0] aa_reg;
  reg signed [PROD_W-1:0] bb_reg;
  reg signed [PROD_W-1:0] ab_reg;
  wire signed [DW-1:0] u_re;
  wire signed [DW-1:0] u_im;
  reg signed [DW-1:0] u_re_reg;
  reg signed [DW-1:0] u_im_reg;
  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  wire signed [V_W-1:0] v_re;
  wire signed [V_W-1:0] v_im;
  // The magnitude is never negative, so its sign bit drops out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [V_W:0] v_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [V_W-1:0] v_re_reg;
  reg signed [V_W-1:0] v_im_reg;
  reg [V_W-1:0] v_mag_reg;

  // The symbol is registered here, beside the multipliers, because a register shared with the
  // delay line and the search lost the first product's time to buffering across module borders.
  always @(posedge clk) begin
    re_reg <= in_data[0+:DW];
    im_reg <= in_data[DW+:DW];
  end

  // first squaring
  always @(posedge clk) begin
    aa_reg <= re_reg * re_reg;
    bb_reg <= im_reg * im_reg;
    ab_reg <= re_reg * im_reg;
  end

  tg_round_sat #(
      .IN_W (EXT_W),
      .SHIFT(11),
      .OUT_W(DW)
  ) u_square_re (
      .in_value ({{2{aa_reg[PROD_W-1]}}, aa_reg} - {{2{bb_reg[PROD_W-1]}}, bb_reg}),
      .out_value(u_re)
  );

  tg_round_sat #(
      .IN_W (EXT_W),
      .SHIFT(10),
      .OUT_W(DW)
  ) u_square_im (
      .in_value ({{2{ab_reg[PROD_W-1]}}, ab_reg}),
      .out_value(u_im)
  );

  always @(posedge clk) begin
    u_re_reg <= u_re;
    u_im_reg <= u_im;
  end

  // second squaring
  always @(posedge clk) begin
    rr_reg <= u_re_reg * u_re_reg;
    ii_reg <= u_im_reg * u_im_reg;
    ri_reg <= u_re_reg * u_im_reg;
  end

  tg_round_sat #(
      .IN_W (EXT_W),
      .SHIFT(7),
      .OUT_W(V_W)
  ) u_fourth_re (
      .in_value ({{2{rr_reg[PROD_W-1]}}, rr_reg} - {{2{ii_reg[PROD_W-1]}}, ii_reg}),
      .out_value(v_re)
  );

  tg_round_sat #(
      .IN_W (EXT_W),
      .SHIFT(6),
      .OUT_W(V_W)
  ) u_fourth_im (
      .in_value ({{2{ri_reg[PROD_W-1]}}, ri_reg}),
      .out_value(v_im)
  );

  tg_round_sat #(
      .IN_W (EXT_W),
      .SHIFT(7),
      .OUT_W(V_W + 1)
  ) u_fourth_mag (
      .in_value ({{2{rr_reg[PROD_W-1]}}, rr_reg} + {{2{ii_reg[PROD_W-1]}}, ii_reg}),
      .out_value(v_mag)
  );

  always @(posedge clk) begin
    v_re_reg  <= v_re;
    v_im_reg  <= v_im;
    v_mag_reg <= v_mag[V_W-1:0];
  end

  assign power_re  = v_re_reg;
  assign power_im  = v_im_reg;
  assign power_mag = v_mag_reg;

endmodule
