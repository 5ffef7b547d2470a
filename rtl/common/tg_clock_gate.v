// Integrated clock gate wrapper. Synthesis maps this module to the library's gating cell.
module tg_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg en_latch;

  // Transparent while the clock is low so the enable cannot glitch the gated clock
  /* verilator lint_off LATCH */
  always @(clk or en or test_en) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;

endmodule
