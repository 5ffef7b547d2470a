`include "tg_defs.vh"

// Gradient products of one lane: the 15 X and Y window samples of the lane wait in a delay
// line for their error terms, and each of the 60 complex taps gets its two real products. The
// error terms arrive as the next value of their register, which is held here once per filter.
module tg_mimo_grad_lane #(
    parameter DEPTH = 11,
    parameter PW    = 24
) (
    input  wire                         clk,
    input  wire [2*`TG_NTAP*`TG_CW-1:0] window,
    input  wire [         4*`TG_DW-1:0] z_next,
    output wire [4*`TG_NTAP*2*2*PW-1:0] products
);

  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam NTAP = `TG_NTAP;
  localparam NCOEF = 4 * NTAP * 2;
  localparam WINDOW_W = 2 * NTAP * CW;

  // window delay line
  reg [WINDOW_W-1:0] delay_reg[0:DEPTH-1];
  integer d;

  always @(posedge clk) begin
    delay_reg[0] <= window;
    for (d = 1; d < DEPTH; d = d + 1) begin
      delay_reg[d] <= delay_reg[d-1];
    end
  end

  // Error terms, two copies per filter, each for seven or eight taps. One register for all four
  // filters, and later one per filter driving 30 multipliers, made the lane's products late at
  // full size.
  localparam TAP_HALF = (NTAP + 1) / 2;
  (* keep *) reg [2*DW-1:0] z_reg[0:7];

  always @(posedge clk) begin
    for (d = 0; d < 8; d = d + 1) begin
      z_reg[d] <= z_next[(d/4)*2*DW+:2*DW];
    end
  end

  // products
  reg        [NCOEF*2*PW-1:0] products_reg;
  reg        [NCOEF*2*PW-1:0] products_next;
  integer                     f;
  integer                     k;
  integer                     q;
  integer                     tap_idx;
  reg signed [        DW-1:0] z_re;
  reg signed [        DW-1:0] z_im;
  reg signed [        DW-1:0] v_re;
  reg signed [        DW-1:0] v_im;
  reg signed [        PW-1:0] gprod_a;
  reg signed [        PW-1:0] gprod_b;
  reg signed [        PW-1:0] gprod_c;
  reg signed [        PW-1:0] gprod_d;

  always @* begin
    for (f = 0; f < 4; f = f + 1) begin
      for (k = 0; k < NTAP; k = k + 1) begin
        q = f % 2;
        z_re = z_reg[2*f+k/TAP_HALF][0+:DW];
        z_im = z_reg[2*f+k/TAP_HALF][DW+:DW];
        v_re = delay_reg[DEPTH-1][(q*NTAP+k)*CW+:DW];
        v_im = delay_reg[DEPTH-1][(q*NTAP+k)*CW+DW+:DW];
        gprod_a = z_re * v_re;
        gprod_b = z_im * v_im;
        gprod_c = z_im * v_re;
        gprod_d = z_re * v_im;
        tap_idx = (f * NTAP + k) * 2;
        products_next[(tap_idx*2)*PW+:PW] = gprod_a;
        products_next[(tap_idx*2+1)*PW+:PW] = gprod_b;
        products_next[((tap_idx+1)*2)*PW+:PW] = gprod_c;
        products_next[((tap_idx+1)*2+1)*PW+:PW] = ~gprod_d;
      end
    end
  end

  always @(posedge clk) begin
    products_reg <= products_next;
  end

  assign products = products_reg;

endmodule
