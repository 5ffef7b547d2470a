`include "tg_defs.vh"

// Cubic Lagrange interpolator for one symbol slot in Farrow form. The four taps are polynomials in
// mu with fixed coefficients (the Lagrange matrix times 6), evaluated once and shared by the
// symbol and the midpoint of both polarizations. Every register advances with the gated clock, so
// the eight stages from the tap registers to the outputs are eight vectors.
module tg_tr_farrow (
    input  wire                gclk,
    input  wire [         9:0] mu,
    input  wire [5*`TG_CW-1:0] taps_x,
    input  wire [5*`TG_CW-1:0] taps_y,
    output wire [  `TG_CW-1:0] sym_x,
    output wire [  `TG_CW-1:0] mid_x,
    output wire [  `TG_CW-1:0] sym_y,
    output wire [  `TG_CW-1:0] mid_y
);

  localparam DW = `TG_DW;
  localparam MU_W = 10;
  localparam POLY_W = 21;
  localparam N_W = 24;
  localparam signed [17:0] K_SIXTH = 18'sd43691;
  localparam NPROD_W = N_W + 17;
  localparam H_W = 16;
  localparam XH_W = DW + H_W;
  localparam ACC_W = XH_W + 2;
  localparam ONE = 1 << 20;

  // Real components in order: x sym/mid taps share five samples, so keep 5 complex per pol
  localparam REALS = 20;

  genvar k;
  genvar r;

  // Stage 4: taps, mu and mu^2
  reg  [    MU_W-1:0] mu4_reg;
  reg  [  2*MU_W-1:0] mu_sq4_reg;
  reg  [REALS*DW-1:0] taps4_reg;

  wire [REALS*DW-1:0] taps_in;
  generate
    for (k = 0; k < 5; k = k + 1) begin : g_split
      assign taps_in[(4*k+0)*DW+:DW] = taps_x[k*`TG_CW+:DW];
      assign taps_in[(4*k+1)*DW+:DW] = taps_x[k*`TG_CW+DW+:DW];
      assign taps_in[(4*k+2)*DW+:DW] = taps_y[k*`TG_CW+:DW];
      assign taps_in[(4*k+3)*DW+:DW] = taps_y[k*`TG_CW+DW+:DW];
    end
  endgenerate

  always @(posedge gclk) begin
    mu4_reg <= mu;
    mu_sq4_reg <= mu * mu;
    taps4_reg <= taps_in;
  end

  // Stage 5: mu^3
  reg  [  POLY_W-1:0] a5_reg;
  reg  [  POLY_W-1:0] b5_reg;
  reg  [  POLY_W-1:0] c5_reg;
  reg  [REALS*DW-1:0] taps5_reg;

  wire [  2*MU_W-1:0] mu_cube = mu_sq4_reg[2*MU_W-1:MU_W] * mu4_reg;

  always @(posedge gclk) begin
    a5_reg <= {1'b0, mu4_reg, 10'd0};
    b5_reg <= {1'b0, mu_sq4_reg};
    c5_reg <= {1'b0, mu_cube};
    taps5_reg <= taps4_reg;
  end

  // Stage 6: six times the Lagrange taps
  wire signed [N_W-1:0] a6 = {{(N_W - POLY_W) {1'b0}}, a5_reg};
  wire signed [N_W-1:0] b6 = {{(N_W - POLY_W) {1'b0}}, b5_reg};
  wire signed [N_W-1:0] c6 = {{(N_W - POLY_W) {1'b0}}, c5_reg};

  reg signed [N_W-1:0] n6_reg[0:3];
  reg [REALS*DW-1:0] taps6_reg;

  always @(posedge gclk) begin
    n6_reg[0] <= -c6 + 3 * b6 - 2 * a6;
    n6_reg[1] <= 3 * c6 - 6 * b6 - 3 * a6 + 6 * ONE;
    n6_reg[2] <= -3 * c6 + 3 * b6 + 6 * a6;
    n6_reg[3] <= c6 - a6;
    taps6_reg <= taps5_reg;
  end

  // Stages 7 and 8: division by 6 as a constant product, then rounding to Q1.14
  reg signed [ NPROD_W-1:0] np7_reg   [0:3];
  reg signed [     H_W-1:0] h8_reg    [0:3];
  reg        [REALS*DW-1:0] taps7_reg;
  reg        [REALS*DW-1:0] taps8_reg;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_taps
      // The rounding drops the low 24 bits, and a tap never exceeds 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NPROD_W-1:0] rounded = np7_reg[k] + (41'sd1 <<< 23);
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge gclk) begin
        np7_reg[k] <= n6_reg[k] * K_SIXTH;
        h8_reg[k]  <= rounded[24+H_W-1:24];
      end
    end
  endgenerate

  always @(posedge gclk) begin
    taps7_reg <= taps6_reg;
    taps8_reg <= taps7_reg;
  end

  // Stages 9 to 11: tap products in two stages, then the sums

  generate
    for (r = 0; r < 4; r = r + 1) begin : g_real
      for (k = 0; k < 2; k = k + 1) begin : g_point
        reg [DW-1:0] y11_reg;
        reg signed [XH_W-1:0] p9_reg[0:3];
        reg signed [XH_W-1:0] p10_reg[0:3];
        wire signed [ACC_W-1:0] total = {{2{p10_reg[0][XH_W-1]}}, p10_reg[0]} + {{2{p10_reg[1][XH_W-1]}}, p10_reg[1]} +
            {{2{p10_reg[2][XH_W-1]}}, p10_reg[2]} + {{2{p10_reg[3][XH_W-1]}}, p10_reg[3]} + (30'sd1 <<< 13);
        wire signed [ACC_W-1:0] scaled = total >>> 14;
        integer t;
        always @(posedge gclk) begin
          for (t = 0; t < 4; t = t + 1) begin
            p9_reg[t]  <= $signed(taps8_reg[(4*(t+k)+r)*DW+:DW]) * h8_reg[t];
            p10_reg[t] <= p9_reg[t];
          end
          y11_reg <= (scaled > 30'sd2047) ? 12'sd2047 : (scaled < -30'sd2048) ? -12'sd2048 : scaled[DW-1:0];
        end
      end
    end
  endgenerate

  assign sym_x = {g_real[1].g_point[0].y11_reg, g_real[0].g_point[0].y11_reg};
  assign sym_y = {g_real[3].g_point[0].y11_reg, g_real[2].g_point[0].y11_reg};
  assign mid_x = {g_real[1].g_point[1].y11_reg, g_real[0].g_point[1].y11_reg};
  assign mid_y = {g_real[3].g_point[1].y11_reg, g_real[2].g_point[1].y11_reg};

endmodule
