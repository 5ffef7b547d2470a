`include "tg_defs.vh"

// Cross-stage twiddle of one lane: the word and its block cycle are registered, the factor of
// that cycle is picked from the four that the caller supplies, and the word is multiplied by it
// in two more register stages.
module tg_cdc_cross_lane #(
    parameter W = 16
) (
    input  wire              clk,
    input  wire [       1:0] cyc,
    input  wire [4*2*16-1:0] factors,
    input  wire [   2*W-1:0] in_data,
    output wire [   2*W-1:0] out_data
);

  localparam TW_W = 16;

  reg  [   2*W-1:0] in_reg;
  reg  [       1:0] cyc_reg;
  wire [2*TW_W-1:0] factor = factors[cyc_reg*2*TW_W+:2*TW_W];

  always @(posedge clk) begin
    in_reg  <= in_data;
    cyc_reg <= cyc;
  end

  tg_cdc_cmul #(
      .AW   (W),
      .BW   (TW_W),
      .SHIFT(14),
      .OW   (W)
  ) u_mul (
      .clk(clk),
      .a  (in_reg),
      .b  (factor),
      .p  (out_data)
  );

endmodule
