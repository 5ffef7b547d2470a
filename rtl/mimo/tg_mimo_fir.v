`include "tg_defs.vh"

// Butterfly of four 15-tap complex FIRs over a T/2 input window. Each output symbol is the
// exact sum of 30 complex products, rounded to 12 bits and clipped to +-2047, five clocks after
// the window and taps it was computed from. The slices take the next values of the window and
// tap registers and keep their own copies.
module tg_mimo_fir #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           win_clk,
    input  wire                           tap_clk,
    input  wire [     (NS+13)*`TG_CW-1:0] win_x_next,
    input  wire [     (NS+13)*`TG_CW-1:0] win_y_next,
    input  wire [4*`TG_NTAP*2*`TG_TW-1:0] taps_next,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] grad_x,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] grad_y
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam SYMBOLS = 4;
  localparam GROUPS = NSYM / SYMBOLS;
  localparam GROUP_WIN = 2 * SYMBOLS + `TG_NTAP - 2;

  wire [NSYM*CW-1:0] result_x;
  wire [NSYM*CW-1:0] result_y;

  // One slice per four output symbols, each over its own 21 window samples
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      tg_mimo_fir_group u_group (
          .clk       (clk),
          .win_clk   (win_clk),
          .tap_clk   (tap_clk),
          .win_x_next(win_x_next[2*SYMBOLS*g*CW+:GROUP_WIN*CW]),
          .win_y_next(win_y_next[2*SYMBOLS*g*CW+:GROUP_WIN*CW]),
          .taps_next (taps_next),
          .out_x     (out_x[SYMBOLS*g*CW+:SYMBOLS*CW]),
          .out_y     (out_y[SYMBOLS*g*CW+:SYMBOLS*CW]),
          .result_x  (result_x[SYMBOLS*g*CW+:SYMBOLS*CW]),
          .result_y  (result_y[SYMBOLS*g*CW+:SYMBOLS*CW])
      );
    end
  endgenerate

  // The gradient path gets copies of the outputs of its own, outside the slices. One register
  // driving both the unit output and the MUCMA products, or a copy inside a slice, is late at
  // full size.
  reg [NSYM*CW-1:0] grad_x_reg;
  reg [NSYM*CW-1:0] grad_y_reg;

  always @(posedge clk) begin
    grad_x_reg <= result_x;
    grad_y_reg <= result_y;
  end

  assign grad_x = grad_x_reg;
  assign grad_y = grad_y_reg;

endmodule
