`include "tg_defs.vh"

// One lane of either rotator: an X and a Y sample turned back by the same rounded table index.
// The two polarizations share one sine table, and the products and rounding are the same
// as in tg_cpr_derotate.
module tg_foe_rotator_lane (
    input  wire              clk,
    input  wire [      11:0] index,
    input  wire [`TG_CW-1:0] in_x_data,
    input  wire [`TG_CW-1:0] in_y_data,
    output wire [`TG_CW-1:0] out_x_data,
    output wire [`TG_CW-1:0] out_y_data
);

  localparam DW = `TG_DW;
  localparam AMP_W = `TG_TW;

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

  tg_rotate_round u_rotate_x (
      .clk      (clk),
      .in_re    (x_re_reg),
      .in_im    (x_im_reg),
      .cos_value(cos_reg),
      .sin_value(sin_reg),
      .out_data (out_x_data)
  );

  tg_rotate_round u_rotate_y (
      .clk      (clk),
      .in_re    (y_re_reg),
      .in_im    (y_im_reg),
      .cos_value(cos_reg),
      .sin_value(sin_reg),
      .out_data (out_y_data)
  );

endmodule
