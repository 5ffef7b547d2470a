`include "tg_defs.vh"

// Butterfly of four 15-tap complex FIRs over a T/2 input window. Each output symbol is the
// exact sum of 30 complex products, rounded to 12 bits and clipped to +-2047, five clocks after
// the window and taps it was computed from.
module tg_mimo_fir #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire [     (NS+13)*`TG_CW-1:0] win_x,
    input  wire [     (NS+13)*`TG_CW-1:0] win_y,
    input  wire [4*`TG_NTAP*2*`TG_TW-1:0] taps,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] grad_x,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] grad_y
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam NTAP = `TG_NTAP;

  // One slice per output symbol, each over its own 15 window samples
  genvar n;
  generate
    for (n = 0; n < NSYM; n = n + 1) begin : g_symbol
      tg_mimo_fir_symbol u_symbol (
          .clk   (clk),
          .win_x (win_x[2*n*CW+:NTAP*CW]),
          .win_y (win_y[2*n*CW+:NTAP*CW]),
          .taps  (taps),
          .out_x (out_x[n*CW+:CW]),
          .out_y (out_y[n*CW+:CW]),
          .grad_x(grad_x[n*CW+:CW]),
          .grad_y(grad_y[n*CW+:CW])
      );
    end
  endgenerate

endmodule
