`include "tg_defs.vh"

// Coefficient product of one bin in four register stages: the rounded forward bin with its
// coefficient, the partial products of the complex multiply, their sum, and the saturation back
// to the bin width. The first stage is here so that the multipliers start at registers of this
// slice, which is built apart at full size.
module tg_cdc_scale #(
    parameter WF = 19,
    parameter SB = 1
) (
    input  wire                 clk,
    input  wire [     2*WF-1:0] bin_full,
    input  wire [ 2*`TG_TW-1:0] coef_next,
    output wire [2*(WF-SB)-1:0] scaled
);

  localparam TW = `TG_TW;
  localparam WB = WF - SB;
  localparam PROD_W = WB + 3;
  localparam signed [PROD_W-1:0] PROD_MAX = (1 <<< (WB - 1)) - 1;
  localparam signed [PROD_W-1:0] PROD_MIN = -(1 <<< (WB - 1));
  localparam signed [WF-1:0] BIN_ROUND = 1 <<< (SB - 1);

  // rounded bin and coefficient
  reg [2*WB-1:0] bin_reg;
  reg [2*TW-1:0] coef_reg;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_bin
      wire signed [WF-1:0] full = $signed(bin_full[part*WF+:WF]);
      // The rounded bin is SB bits narrower, so its top bits are sign copies.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [WF-1:0] rounded = (full + BIN_ROUND) >>> SB;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) bin_reg[part*WB+:WB] <= rounded[WB-1:0];
    end
  endgenerate

  always @(posedge clk) coef_reg <= coef_next;

  wire [2*PROD_W-1:0] product;
  reg  [    2*WB-1:0] scaled_reg;

  tg_cdc_cmul #(
      .AW   (WB),
      .BW   (TW),
      .SHIFT(12),
      .OW   (PROD_W)
  ) u_mul (
      .clk(clk),
      .a  (bin_reg),
      .b  (coef_reg),
      .p  (product)
  );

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
