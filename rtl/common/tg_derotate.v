`include "tg_defs.vh"

// Multiplies one complex sample by exp(-j phase) through the sine table in three register
// stages: table, products, then round and saturate to 12 bits.
module tg_derotate (
    input  wire              clk,
    input  wire [`TG_CW-1:0] in_data,
    input  wire [      15:0] phase,
    output wire [`TG_CW-1:0] out_data
);

  localparam DW = `TG_DW;
  localparam AMP_W = 14;
  localparam PROD_W = DW + AMP_W;
  localparam SUM_W = PROD_W + 1;
  localparam SHIFT = 13;
  localparam signed [SUM_W-1:0] MAX_OUT = (1 <<< (DW - 1)) - 1;
  localparam signed [SUM_W-1:0] MIN_OUT = -(1 <<< (DW - 1));

  wire [AMP_W-1:0] cos_value;
  wire [AMP_W-1:0] sin_value;

  tg_sincos u_sincos (
      .phase  (phase),
      .cos_out(cos_value),
      .sin_out(sin_value)
  );

  // table stage
  reg signed [AMP_W-1:0] cos_reg;
  reg signed [AMP_W-1:0] sin_reg;
  reg signed [   DW-1:0] re_reg;
  reg signed [   DW-1:0] im_reg;

  always @(posedge clk) begin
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

  always @(posedge clk) begin
    re_cos_reg <= re_reg * cos_reg;
    im_sin_reg <= im_reg * sin_reg;
    im_cos_reg <= im_reg * cos_reg;
    re_sin_reg <= re_reg * sin_reg;
  end

  // round and saturate
  wire signed [SUM_W-1:0] re_sum = re_cos_reg + im_sin_reg + (1 <<< (SHIFT - 1));
  wire signed [SUM_W-1:0] im_sum = im_cos_reg - re_sin_reg + (1 <<< (SHIFT - 1));
  wire signed [SUM_W-1:0] re_shift = re_sum >>> SHIFT;
  wire signed [SUM_W-1:0] im_shift = im_sum >>> SHIFT;

  reg [DW-1:0] out_re_reg;
  reg [DW-1:0] out_im_reg;

  always @(posedge clk) begin
    out_re_reg <= (re_shift > MAX_OUT) ? MAX_OUT[DW-1:0] :
                  (re_shift < MIN_OUT) ? MIN_OUT[DW-1:0] : re_shift[DW-1:0];
    out_im_reg <= (im_shift > MAX_OUT) ? MAX_OUT[DW-1:0] :
                  (im_shift < MIN_OUT) ? MIN_OUT[DW-1:0] : im_shift[DW-1:0];
  end

  assign out_data = {out_im_reg, out_re_reg};

endmodule
