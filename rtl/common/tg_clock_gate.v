// Integrated clock gate wrapper. Synthesis gets the library's gating cell, simulation a latch model.
module tg_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef SYNTHESIS

  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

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

`endif

endmodule
