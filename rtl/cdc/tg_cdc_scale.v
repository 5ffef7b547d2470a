`include "tg_defs.vh"

// Coefficient product of one bin: complex multiply by the coefficient, then saturation
// back to the bin width. Three register stages.
module tg_cdc_scale #(
    parameter WB = 16
) (
    input  wire                clk,
    input  wire [    2*WB-1:0] bin,
    input  wire [2*`TG_TW-1:0] coef,
    output wire [    2*WB-1:0] scaled
);

  localparam TW = `TG_TW;
  localparam PROD_W = WB + 3;
  localparam signed [PROD_W-1:0] PROD_MAX = (1 <<< (WB - 1)) - 1;
  localparam signed [PROD_W-1:0] PROD_MIN = -(1 <<< (WB - 1));

  wire [2*PROD_W-1:0] product;
  reg  [    2*WB-1:0] scaled_reg;

  tg_cdc_cmul #(
      .AW   (WB),
      .BW   (TW),
      .SHIFT(12),
      .OW   (PROD_W)
  ) u_mul (
      .clk(clk),
      .a  (bin),
      .b  (coef),
      .p  (product)
  );

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [PROD_W-1:0] value = $signed(product[part*PROD_W+:PROD_W]);
      wire high = value > PROD_MAX;
      wire low = value < PROD_MIN;
      always @(posedge clk) begin
        if (high) scaled_reg[part*WB+:WB] <= {1'b0, {(WB - 1) {1'b1}}};
        else if (low) scaled_reg[part*WB+:WB] <= {1'b1, {(WB - 1) {1'b0}}};
        else scaled_reg[part*WB+:WB] <= value[WB-1:0];
      end
    end
  endgenerate

  assign scaled = scaled_reg;

endmodule
