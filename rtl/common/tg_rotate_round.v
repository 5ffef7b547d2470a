`include "tg_defs.vh"

// Products of one complex sample with a table cosine and sine, then round and saturate to 12 bits
module tg_rotate_round (
    input  wire                     clk,
    input  wire signed [`TG_DW-1:0] in_re,
    input  wire signed [`TG_DW-1:0] in_im,
    input  wire signed [`TG_TW-1:0] cos_value,
    input  wire signed [`TG_TW-1:0] sin_value,
    output wire        [`TG_CW-1:0] out_data
);

  localparam DW = `TG_DW;
  localparam PROD_W = DW + `TG_TW;
  localparam SUM_W = PROD_W + 1;
  localparam SHIFT = 13;

  // product stage
  reg signed [PROD_W-1:0] re_cos_reg;
  reg signed [PROD_W-1:0] im_sin_reg;
  reg signed [PROD_W-1:0] im_cos_reg;
  reg signed [PROD_W-1:0] re_sin_reg;

  always @(posedge clk) begin
    re_cos_reg <= in_re * cos_value;
    im_sin_reg <= in_im * sin_value;
    im_cos_reg <= in_im * cos_value;
    re_sin_reg <= in_re * sin_value;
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
    out_re_reg <= re_round;
    out_im_reg <= im_round;
  end

  assign out_data = {out_im_reg, out_re_reg};

endmodule
