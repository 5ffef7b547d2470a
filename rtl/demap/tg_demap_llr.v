`include "tg_defs.vh"

// Max-log LLRs of one symbol in the piecewise-linear form, scaled by the programmable gain,
// rounded at 12 fractional bits and saturated to +-7. Three register stages: metrics, products,
// rounded LLRs. The result is packed as {b3, b2, b1, b0}, four bits each.
module tg_demap_llr (
    input  wire              clk,
    input  wire              mode,
    input  wire [       7:0] scale,
    input  wire [`TG_CW-1:0] symbol,
    output wire [      15:0] llr
);

  localparam HALF_W = `TG_CW / 2;
  localparam METRIC_W = 13;
  localparam PRODUCT_W = 22;
  localparam TWO_A = 458;
  localparam A = 229;

  wire signed [HALF_W-1:0] re = symbol[HALF_W-1:0];
  wire signed [HALF_W-1:0] im = symbol[`TG_CW-1:HALF_W];

  function signed [METRIC_W-1:0] sign_metric;
    input signed [HALF_W-1:0] value;
    reg signed [METRIC_W-1:0] wide;
    begin
      wide = {value[HALF_W-1], value};
      if (wide > TWO_A) begin
        sign_metric = (wide - A) <<< 1;
      end else if (wide < -TWO_A) begin
        sign_metric = (wide + A) <<< 1;
      end else begin
        sign_metric = wide;
      end
    end
  endfunction

  function signed [METRIC_W-1:0] ring_metric;
    input signed [HALF_W-1:0] value;
    reg signed [METRIC_W-1:0] wide;
    begin
      wide = {value[HALF_W-1], value};
      if (wide < 0) begin
        ring_metric = -wide - TWO_A;
      end else begin
        ring_metric = wide - TWO_A;
      end
    end
  endfunction

  // Metrics
  reg signed [METRIC_W-1:0] metric_reg[0:3];
  reg [7:0] scale_reg;

  always @(posedge clk) begin
    scale_reg <= scale;
    if (mode == `TG_MODE_16QAM) begin
      metric_reg[0] <= sign_metric(re);
      metric_reg[1] <= ring_metric(re);
      metric_reg[2] <= sign_metric(im);
      metric_reg[3] <= ring_metric(im);
    end else begin
      metric_reg[0] <= {re[HALF_W-1], re};
      metric_reg[1] <= {im[HALF_W-1], im};
      metric_reg[2] <= {METRIC_W{1'b0}};
      metric_reg[3] <= {METRIC_W{1'b0}};
    end
  end

  // Products
  reg signed [PRODUCT_W-1:0] product_reg[0:3];
  wire signed [8:0] gain = {1'b0, scale_reg};
  integer product_index;
  integer round_index;

  always @(posedge clk) begin
    for (product_index = 0; product_index < 4; product_index = product_index + 1) begin
      product_reg[product_index] <= metric_reg[product_index] * gain;
    end
  end

  // Rounding and saturation
  reg signed [PRODUCT_W-1:0] rounded;
  reg [15:0] llr_next;
  reg [15:0] llr_reg;

  always @* begin
    for (round_index = 0; round_index < 4; round_index = round_index + 1) begin
      rounded = (product_reg[round_index] + 22'sd2048) >>> 12;
      if (rounded > 7) begin
        llr_next[round_index*4+:4] = 4'd7;
      end else if (rounded < -7) begin
        llr_next[round_index*4+:4] = 4'b1001;
      end else begin
        llr_next[round_index*4+:4] = rounded[3:0];
      end
    end
  end

  always @(posedge clk) begin
    llr_reg <= llr_next;
  end

  assign llr = llr_reg;

endmodule
