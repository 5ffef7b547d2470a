// Round half up by 2^SHIFT, then saturate to a signed OUT_W-bit result
module tg_round_sat #(
    parameter IN_W  = 26,
    parameter SHIFT = 8,
    parameter OUT_W = 12
) (
    input  wire signed [ IN_W-1:0] in_value,
    output reg signed  [OUT_W-1:0] out_value
);

  localparam signed [IN_W:0] HALF = (SHIFT > 0) ? (1 <<< (SHIFT - 1)) : 0;
  localparam signed [IN_W:0] MAX_OUT = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [IN_W:0] MIN_OUT = -(1 <<< (OUT_W - 1));

  // one guard bit so that the rounding add never wraps
  wire signed [IN_W:0] widened = {in_value[IN_W-1], in_value};
  wire signed [IN_W:0] rounded = (widened + HALF) >>> SHIFT;

  always @(*) begin
    if (rounded > MAX_OUT) begin
      out_value = MAX_OUT[OUT_W-1:0];
    end else if (rounded < MIN_OUT) begin
      out_value = MIN_OUT[OUT_W-1:0];
    end else begin
      out_value = rounded[OUT_W-1:0];
    end
  end

endmodule
