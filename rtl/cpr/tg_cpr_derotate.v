`include "tg_defs.vh"

// Multiplies one complex symbol by exp(-j phase) through the sine table in three register
// stages: table, products, then round and saturate to 12 bits. The first two stages sit behind
// the unit's clock gate. The output register sits on the free-running clock and loads on a valid
// vector, because behind the gate its clock tree alone would use up the output budget.
module tg_cpr_derotate (
    input  wire              clk,
    input  wire              data_clk,
    input  wire              in_valid,
    input  wire [`TG_CW-1:0] in_data,
    input  wire [      15:0] phase,
    output wire [`TG_CW-1:0] out_data
);

  localparam DW = `TG_DW;
  localparam TW = `TG_TW;
  localparam PROD_W = DW + TW;
  localparam SUM_W = PROD_W + 1;
  localparam SHIFT = 13;

  wire [TW-1:0] cos_value;
  wire [TW-1:0] sin_value;

  tg_sincos u_sincos (
      .phase  (phase),
      .cos_out(cos_value),
      .sin_out(sin_value)
  );

  // table stage
  reg signed [TW-1:0] cos_reg;
  reg signed [TW-1:0] sin_reg;
  reg signed [DW-1:0] re_reg;
  reg signed [DW-1:0] im_reg;

  always @(posedge data_clk) begin
    cos_reg <= cos_value;
    sin_reg <= sin_value;
    re_reg  <= in_data[DW-1:0];
    im_reg  <= in_data[2*DW-1:DW];
  end

  // product stage
  reg signed [PROD_W-1:0] re_cos_reg;
  reg signed [PROD_W-1:0] im_sin_reg;
  reg signed [PROD_W-1:0] im_cos_reg;
  reg signed [PROD_W-1:0] re_sin_reg;

  always @(posedge data_clk) begin
    re_cos_reg <= re_reg * cos_reg;
    im_sin_reg <= im_reg * sin_reg;
    im_cos_reg <= im_reg * cos_reg;
    re_sin_reg <= re_reg * sin_reg;
  end

  // round and saturate
  wire signed [SUM_W-1:0] re_sum = re_cos_reg + im_sin_reg;
  wire signed [SUM_W-1:0] im_sum = im_cos_reg - re_sin_reg;
  wire signed [   DW-1:0] re_round;
  wire signed [   DW-1:0] im_round;

  tg_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(DW)
  ) u_round_re (
      .in_value (re_sum),
      .out_value(re_round)
  );

  tg_round_sat #(
      .IN_W (SUM_W),
      .SHIFT(SHIFT),
      .OUT_W(DW)
  ) u_round_im (
      .in_value (im_sum),
      .out_value(im_round)
  );

  reg [DW-1:0] out_re_reg;
  reg [DW-1:0] out_im_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      out_re_reg <= re_round;
      out_im_reg <= im_round;
    end
  end

  assign out_data = {out_im_reg, out_re_reg};

endmodule
