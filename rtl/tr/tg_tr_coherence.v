// Steadiness of one clock-tone contrast: its smoothed mean against the smoothed magnitude of its
// sum over blocks of about 64 slots. The ratio is compared with both lock thresholds, each product
// taking three stages (nibble products, byte sums, full sum) behind the smoothed sums.
module tg_tr_coherence #(
    parameter NS = 128
) (
    input  wire               clk,
    input  wire               clear,
    input  wire               advance,
    input  wire               live,
    input  wire signed [22:0] contrast,
    input  wire        [15:0] lock_on,
    input  wire        [15:0] lock_off,
    output wire               steady,
    output wire               unsteady
);

  localparam NSYM = NS / 2;
  localparam LOG_NSYM = $clog2(NSYM);
  localparam QS_W = 29;
  localparam BLOCK_LOG = (LOG_NSYM < 6) ? 6 - LOG_NSYM : 0;
  localparam BLOCK_W = (BLOCK_LOG > 0) ? BLOCK_LOG : 1;
  localparam COHERENCE_SHIFT = 6 - BLOCK_LOG;
  localparam BLOCK_Q_W = 24;
  localparam METRIC_SHIFT = 6;
  localparam METRIC_W = QS_W - METRIC_SHIFT;

  reg signed [QS_W-1:0] mean_reg;
  reg [QS_W-1:0] spread_reg;
  reg signed [BLOCK_Q_W-1:0] block_reg;
  reg [BLOCK_W-1:0] block_index_reg;

  // Smoothed mean and block magnitude
  wire signed [QS_W-1:0] mean_leak = mean_reg >>> 6;
  wire signed [QS_W-1:0] mean_add = {{(QS_W - 23) {contrast[22]}}, contrast};
  wire block_start = (BLOCK_LOG == 0) || (block_index_reg == {BLOCK_W{1'b0}});
  wire [BLOCK_Q_W-1:0] block_magnitude = block_reg[BLOCK_Q_W-1] ? -block_reg : block_reg;
  wire signed [BLOCK_Q_W-1:0] block_add = {{(BLOCK_Q_W - 23) {contrast[22]}}, contrast};

  always @(posedge clk) begin
    if (clear) begin
      mean_reg <= {QS_W{1'b0}};
      spread_reg <= {QS_W{1'b0}};
      block_reg <= {BLOCK_Q_W{1'b0}};
      block_index_reg <= {BLOCK_W{1'b0}};
    end else if (advance && live) begin
      mean_reg <= mean_reg - mean_leak + mean_add;
      if (BLOCK_LOG > 0) begin
        block_index_reg <= block_index_reg + 1'b1;
      end
      if (block_start) begin
        spread_reg <= spread_reg - (spread_reg >> COHERENCE_SHIFT) +
            {{(QS_W - BLOCK_Q_W) {1'b0}}, block_magnitude};
        block_reg <= block_add;
      end else begin
        block_reg <= block_reg + block_add;
      end
    end
  end

  // Threshold products
  wire signed [METRIC_W-1:0] mean_metric = mean_reg[QS_W-1:METRIC_SHIFT];
  wire [METRIC_W-1:0] spread_metric = spread_reg[QS_W-1:METRIC_SHIFT];

  reg signed [METRIC_W-1:0] mean19_reg;
  reg [METRIC_W+3:0] on_nibble19_reg[0:3];
  reg [METRIC_W+3:0] off_nibble19_reg[0:3];
  reg signed [METRIC_W+17:0] scaled20_reg;
  reg [METRIC_W+7:0] on_high20_reg;
  reg [METRIC_W+7:0] on_low20_reg;
  reg [METRIC_W+7:0] off_high20_reg;
  reg [METRIC_W+7:0] off_low20_reg;
  reg signed [METRIC_W+17:0] scaled21_reg;
  reg [METRIC_W+15:0] on21_reg;
  reg [METRIC_W+15:0] off21_reg;

  integer nibble;
  always @(posedge clk) begin
    if (advance) begin
      mean19_reg <= mean_metric;
      for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
        on_nibble19_reg[nibble]  <= spread_metric * lock_on[4*nibble+:4];
        off_nibble19_reg[nibble] <= spread_metric * lock_off[4*nibble+:4];
      end
      scaled20_reg <= {{2{mean19_reg[METRIC_W-1]}}, mean19_reg, 16'd0};
      on_high20_reg <= {on_nibble19_reg[3], 4'd0} + {4'd0, on_nibble19_reg[2]};
      on_low20_reg <= {on_nibble19_reg[1], 4'd0} + {4'd0, on_nibble19_reg[0]};
      off_high20_reg <= {off_nibble19_reg[3], 4'd0} + {4'd0, off_nibble19_reg[2]};
      off_low20_reg <= {off_nibble19_reg[1], 4'd0} + {4'd0, off_nibble19_reg[0]};
      scaled21_reg <= scaled20_reg;
      on21_reg <= {on_high20_reg, 8'd0} + {8'd0, on_low20_reg};
      off21_reg <= {off_high20_reg, 8'd0} + {8'd0, off_low20_reg};
    end
  end

  assign steady   = scaled21_reg >= $signed({2'b00, on21_reg});
  assign unsteady = scaled21_reg < $signed({2'b00, off21_reg});

endmodule
