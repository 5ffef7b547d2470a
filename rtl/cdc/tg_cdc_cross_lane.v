`include "tg_defs.vh"

// Cross-stage twiddle of one lane: the factor of the block cycle is picked from the four
// that the caller supplies, and the lane is multiplied by it in two register stages.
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

  wire [2*TW_W-1:0] factor = factors[cyc*2*TW_W+:2*TW_W];

  tg_cdc_cmul #(
      .AW   (W),
      .BW   (TW_W),
      .SHIFT(14),
      .OW   (W)
  ) u_mul (
      .clk(clk),
      .a  (in_data),
      .b  (factor),
      .p  (out_data)
  );

endmodule
