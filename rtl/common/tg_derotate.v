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

  tg_rotate_round u_rotate (
      .clk      (clk),
      .in_re    (re_reg),
      .in_im    (im_reg),
      .cos_value(cos_reg),
      .sin_value(sin_reg),
      .out_data (out_data)
  );

endmodule
