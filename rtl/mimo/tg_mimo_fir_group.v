`include "tg_defs.vh"

// Four neighbouring output symbols of the butterfly, with copies of their window samples and of
// the taps. The copies load the same next values as the unit's window and tap registers, on the
// same clocks, so they always agree with them. Every multiplier of the slice then starts at a
// register of the slice, which is built apart at full size.
module tg_mimo_fir_group #(
    parameter SYMBOLS = 4
) (
    input  wire                                     clk,
    input  wire                                     win_clk,
    input  wire                                     tap_clk,
    input  wire [(2*SYMBOLS+`TG_NTAP-2)*`TG_CW-1:0] win_x_next,
    input  wire [(2*SYMBOLS+`TG_NTAP-2)*`TG_CW-1:0] win_y_next,
    input  wire [          4*`TG_NTAP*2*`TG_TW-1:0] taps_next,
    output wire [               SYMBOLS*`TG_CW-1:0] out_x,
    output wire [               SYMBOLS*`TG_CW-1:0] out_y,
    output wire [               SYMBOLS*`TG_CW-1:0] result_x,
    output wire [               SYMBOLS*`TG_CW-1:0] result_y
);

  localparam CW = `TG_CW;
  localparam NTAP = `TG_NTAP;
  localparam TAPS_W = 4 * NTAP * 2 * `TG_TW;

  // Tap copies, one per two symbols. A tap bit drives the partial products of every symbol that
  // reads it, and a single copy for four symbols is late at full size.
  localparam PAIRS = (SYMBOLS + 1) / 2;
  (* keep *) reg [PAIRS*TAPS_W-1:0] taps_reg;

  always @(posedge tap_clk) begin
    taps_reg <= {PAIRS{taps_next}};
  end

  // Symbols, each with its own copy of its 15 window samples. Samples shared by neighbouring
  // symbols are copied rather than fanned out, because their multiplier decodes are late before
  // repair.
  genvar n;
  generate
    for (n = 0; n < SYMBOLS; n = n + 1) begin : g_symbol
      (* keep *) reg [NTAP*CW-1:0] win_x_reg;
      (* keep *) reg [NTAP*CW-1:0] win_y_reg;

      always @(posedge win_clk) begin
        win_x_reg <= win_x_next[2*n*CW+:NTAP*CW];
        win_y_reg <= win_y_next[2*n*CW+:NTAP*CW];
      end

      tg_mimo_fir_symbol u_symbol (
          .clk     (clk),
          .win_x   (win_x_reg),
          .win_y   (win_y_reg),
          .taps    (taps_reg[(n/2)*TAPS_W+:TAPS_W]),
          .out_x   (out_x[n*CW+:CW]),
          .out_y   (out_y[n*CW+:CW]),
          .result_x(result_x[n*CW+:CW]),
          .result_y(result_y[n*CW+:CW])
      );
    end
  endgenerate

endmodule
