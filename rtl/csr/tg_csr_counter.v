`include "tg_defs.vh"

// Saturating 32-bit event counter with a clear that keeps the same-cycle increment
module tg_csr_counter #(
    parameter INC_W = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  clear,
    input  wire [     INC_W-1:0] increment,
    output wire [`TG_STAT_W-1:0] count,
    output wire                  saturated
);

  localparam COUNT_W = `TG_STAT_W;

  reg  [COUNT_W-1:0] count_reg;
  wire [  COUNT_W:0] base = clear ? {(COUNT_W + 1) {1'b0}} : {1'b0, count_reg};
  wire [  COUNT_W:0] sum = base + {{(COUNT_W + 1 - INC_W) {1'b0}}, increment};
  wire               overflow = sum[COUNT_W] || (&sum[COUNT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (overflow) begin
      count_reg <= {COUNT_W{1'b1}};
    end else begin
      count_reg <= sum[COUNT_W-1:0];
    end
  end

  assign count     = count_reg;
  assign saturated = overflow && (|increment);

endmodule
