`include "tg_defs.vh"

// One lane of the pre-rotator: an X and a Y sample turned back by the same phase. The two
// polarizations share one sine table, and the products and rounding are those of tg_derotate.
module tg_foe_prerotator_lane (
    input  wire              clk,
    input  wire [      11:0] index,
    input  wire [`TG_CW-1:0] in_x_data,
    input  wire [`TG_CW-1:0] in_y_data,
    output wire [`TG_CW-1:0] out_x_data,
    output wire [`TG_CW-1:0] out_y_data
);

  localparam DW = `TG_DW;
  localparam AMP_W = `TG_TW;
  localparam PROD_W = DW + AMP_W;
  localparam SUM_W = PROD_W + 1;
  localparam SHIFT = 13;
  localparam signed [SUM_W-1:0] MAX_OUT = (1 <<< (DW - 1)) - 1;
  localparam signed [SUM_W-1:0] MIN_OUT = -(1 <<< (DW - 1));
  localparam signed [SUM_W-1:0] HALF = 1 <<< (SHIFT - 1);

  wire [AMP_W-1:0] cos_value;
  wire [AMP_W-1:0] sin_value;

  // The index comes rounded, so the table's rounding bit is tied low.
  tg_sincos u_sincos (
      .phase  ({index, 4'b0000}),
      .cos_out(cos_value),
      .sin_out(sin_value)
  );

  // table stage
  reg signed [AMP_W-1:0] cos_reg;
  reg signed [AMP_W-1:0] sin_reg;
  reg signed [   DW-1:0] x_re_reg;
  reg signed [   DW-1:0] x_im_reg;
  reg signed [   DW-1:0] y_re_reg;
  reg signed [   DW-1:0] y_im_reg;

  always @(posedge clk) begin
    cos_reg  <= cos_value;
    sin_reg  <= sin_value;
    x_re_reg <= in_x_data[DW-1:0];
    x_im_reg <= in_x_data[2*DW-1:DW];
    y_re_reg <= in_y_data[DW-1:0];
    y_im_reg <= in_y_data[2*DW-1:DW];
  end

  // product stage
  reg signed [PROD_W-1:0] x_re_cos_reg;
  reg signed [PROD_W-1:0] x_im_sin_reg;
  reg signed [PROD_W-1:0] x_im_cos_reg;
  reg signed [PROD_W-1:0] x_re_sin_reg;
  reg signed [PROD_W-1:0] y_re_cos_reg;
  reg signed [PROD_W-1:0] y_im_sin_reg;
  reg signed [PROD_W-1:0] y_im_cos_reg;
  reg signed [PROD_W-1:0] y_re_sin_reg;

  always @(posedge clk) begin
    x_re_cos_reg <= x_re_reg * cos_reg;
    x_im_sin_reg <= x_im_reg * sin_reg;
    x_im_cos_reg <= x_im_reg * cos_reg;
    x_re_sin_reg <= x_re_reg * sin_reg;
    y_re_cos_reg <= y_re_reg * cos_reg;
    y_im_sin_reg <= y_im_reg * sin_reg;
    y_im_cos_reg <= y_im_reg * cos_reg;
    y_re_sin_reg <= y_re_reg * sin_reg;
  end

  // round and saturate
  function [DW-1:0] round_sat;
    input signed [SUM_W-1:0] value;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = (value + HALF) >>> SHIFT;
      if (shifted > MAX_OUT) begin
        round_sat = MAX_OUT[DW-1:0];
      end else if (shifted < MIN_OUT) begin
        round_sat = MIN_OUT[DW-1:0];
      end else begin
        round_sat = shifted[DW-1:0];
      end
    end
  endfunction

  wire signed [SUM_W-1:0] x_re_sum = x_re_cos_reg + x_im_sin_reg;
  wire signed [SUM_W-1:0] x_im_sum = x_im_cos_reg - x_re_sin_reg;
  wire signed [SUM_W-1:0] y_re_sum = y_re_cos_reg + y_im_sin_reg;
  wire signed [SUM_W-1:0] y_im_sum = y_im_cos_reg - y_re_sin_reg;

  reg [DW-1:0] x_re_out_reg;
  reg [DW-1:0] x_im_out_reg;
  reg [DW-1:0] y_re_out_reg;
  reg [DW-1:0] y_im_out_reg;

  always @(posedge clk) begin
    x_re_out_reg <= round_sat(x_re_sum);
    x_im_out_reg <= round_sat(x_im_sum);
    y_re_out_reg <= round_sat(y_re_sum);
    y_im_out_reg <= round_sat(y_im_sum);
  end

  assign out_x_data = {x_im_out_reg, x_re_out_reg};
  assign out_y_data = {y_im_out_reg, y_re_out_reg};

endmodule
