`include "tg_defs.vh"

// Cubic Lagrange interpolator for one symbol slot in Farrow form. The slot gets a window of eight
// samples around its nominal place and picks its five taps from it by the start index, which the
// NCO bounds to 0 to 3. The four taps are polynomials in mu with fixed coefficients (the Lagrange
// matrix times 6), evaluated once and shared by the symbol and the midpoint of both polarizations.
// Every register advances with the gated clock, so the eight stages to the outputs are eight
// vectors.
module tg_tr_farrow (
    input  wire                gclk,
    input  wire [         1:0] start,
    input  wire [         9:0] mu,
    input  wire [8*`TG_CW-1:0] window_x,
    input  wire [8*`TG_CW-1:0] window_y,
    output wire [  `TG_CW-1:0] sym_x,
    output wire [  `TG_CW-1:0] mid_x,
    output wire [  `TG_CW-1:0] sym_y,
    output wire [  `TG_CW-1:0] mid_y
);

  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam TAPS = 5;
  localparam MU_W = 10;
  localparam POLY_W = 21;
  localparam N_W = 24;
  localparam NPART_W = N_W + 9;
  localparam NPROD_W = N_W + 18;
  localparam MU85_W = MU_W + 7;
  localparam POLY85_W = POLY_W + 7;
  localparam H_W = 16;
  localparam H_HALF = 8;
  localparam XH_HIGH_W = DW + H_HALF;
  localparam XH_LOW_W = DW + H_HALF + 1;
  localparam ACC_W = DW + H_W + 2;
  localparam ONE = 1 << 20;

  // Real components in order: XI, XQ, YI, YQ of each tap
  localparam REALS = 4 * TAPS;

  genvar k;
  genvar r;

  // Stage 4: tap selection, mu, 85 mu and mu^2
  reg  [    MU_W-1:0] mu4_reg;
  reg  [  MU85_W-1:0] mu85_4_reg;
  reg  [  2*MU_W-1:0] mu_sq4_reg;
  reg  [REALS*DW-1:0] taps4_reg;

  wire [REALS*DW-1:0] taps_in;
  generate
    for (k = 0; k < TAPS; k = k + 1) begin : g_select
      localparam [2:0] FIRST = k;
      wire [2:0] index = {1'b0, start} + FIRST;
      wire [CW-1:0] tap_x = window_x[index*CW+:CW];
      wire [CW-1:0] tap_y = window_y[index*CW+:CW];
      assign taps_in[(4*k+0)*DW+:DW] = tap_x[DW-1:0];
      assign taps_in[(4*k+1)*DW+:DW] = tap_x[CW-1:DW];
      assign taps_in[(4*k+2)*DW+:DW] = tap_y[DW-1:0];
      assign taps_in[(4*k+3)*DW+:DW] = tap_y[CW-1:DW];
    end
  endgenerate

  always @(posedge gclk) begin
    mu4_reg <= mu;
    mu85_4_reg <= mu * 7'd85;
    mu_sq4_reg <= mu * mu;
    taps4_reg <= taps_in;
  end

  // Stage 5: mu^3, and 85 times mu, mu^2 and mu^3 for the division by 6
  reg [POLY_W-1:0] a5_reg;
  reg [POLY_W-1:0] b5_reg;
  reg [POLY_W-1:0] c5_reg;
  reg [POLY85_W-1:0] a85_5_reg;
  reg [POLY85_W-1:0] b85_5_reg;
  reg [POLY85_W-1:0] c85_5_reg;
  reg [REALS*DW-1:0] taps5_reg;

  wire [2*MU_W-1:0] mu_cube = mu_sq4_reg[2*MU_W-1:MU_W] * mu4_reg;
  wire [MU_W+MU85_W-1:0] mu_cube85 = mu_sq4_reg[2*MU_W-1:MU_W] * mu85_4_reg;
  wire [POLY85_W-2:0] mu_sq85 = mu_sq4_reg * 7'd85;

  always @(posedge gclk) begin
    a5_reg <= {1'b0, mu4_reg, 10'd0};
    b5_reg <= {1'b0, mu_sq4_reg};
    c5_reg <= {1'b0, mu_cube};
    a85_5_reg <= {1'b0, mu85_4_reg, 10'd0};
    b85_5_reg <= {1'b0, mu_sq85};
    c85_5_reg <= {1'b0, mu_cube85};
    taps5_reg <= taps4_reg;
  end

  // Stage 6: six times the Lagrange taps
  wire signed [N_W-1:0] a6 = {{(N_W - POLY_W) {1'b0}}, a5_reg};
  wire signed [N_W-1:0] b6 = {{(N_W - POLY_W) {1'b0}}, b5_reg};
  wire signed [N_W-1:0] c6 = {{(N_W - POLY_W) {1'b0}}, c5_reg};

  wire signed [NPART_W-1:0] a85 = {{(NPART_W - POLY85_W) {1'b0}}, a85_5_reg};
  wire signed [NPART_W-1:0] b85 = {{(NPART_W - POLY85_W) {1'b0}}, b85_5_reg};
  wire signed [NPART_W-1:0] c85 = {{(NPART_W - POLY85_W) {1'b0}}, c85_5_reg};

  reg signed [N_W-1:0] n6_reg[0:3];
  reg signed [NPART_W-1:0] n85_6_reg[0:3];
  reg [REALS*DW-1:0] taps6_reg;

  always @(posedge gclk) begin
    n6_reg[0] <= -c6 + 3 * b6 - 2 * a6;
    n6_reg[1] <= 3 * c6 - 6 * b6 - 3 * a6 + 6 * ONE;
    n6_reg[2] <= -3 * c6 + 3 * b6 + 6 * a6;
    n6_reg[3] <= c6 - a6;
    n85_6_reg[0] <= -c85 + 3 * b85 - 2 * a85;
    n85_6_reg[1] <= 3 * c85 - 6 * b85 - 3 * a85 + 6 * 85 * ONE;
    n85_6_reg[2] <= -3 * c85 + 3 * b85 + 6 * a85;
    n85_6_reg[3] <= c85 - a85;
    taps6_reg <= taps5_reg;
  end

  // Stages 7 and 8: division by 6 as the constant product 43691 = 257 * 170 + 1 with
  // 170 = 2 * 85. The taps times 85 come from 85 mu, 85 mu^2 and 85 mu^3 of stage 5, stage 7
  // multiplies them by 514, and stage 8 adds the taps and the rounding to Q1.14. The product by
  // 85 in stage 7 missed the clock at NS = 128.
  reg signed [ NPROD_W-1:0] np514_7_reg[0:3];
  reg signed [     N_W-1:0] n7_reg     [0:3];
  reg signed [     H_W-1:0] h8_reg     [0:3];
  reg        [REALS*DW-1:0] taps7_reg;
  reg        [REALS*DW-1:0] taps8_reg;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_taps
      // The rounding drops the low 24 bits, and a tap never exceeds 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NPROD_W-1:0] np85 = {
        {(NPROD_W - NPART_W) {n85_6_reg[k][NPART_W-1]}}, n85_6_reg[k]
      };
      wire signed [NPROD_W-1:0] rounded = np514_7_reg[k] +
          {{(NPROD_W - N_W) {n7_reg[k][N_W-1]}}, n7_reg[k]} + (42'sd1 <<< 23);
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge gclk) begin
        np514_7_reg[k] <= (np85 <<< 9) + (np85 <<< 1);
        n7_reg[k]      <= n6_reg[k];
        h8_reg[k]      <= rounded[24+H_W-1:24];
      end
    end
  endgenerate

  always @(posedge gclk) begin
    taps7_reg <= taps6_reg;
    taps8_reg <= taps7_reg;
  end

  // Stages 9 to 11: each tap product as two 12x8 halves, the sum of the eight halves with the
  // rounding constant, then saturation
  reg signed [H_HALF-1:0] h_high[0:3];
  reg signed [H_HALF:0] h_low[0:3];
  integer t;
  always @(*) begin
    for (t = 0; t < 4; t = t + 1) begin
      h_high[t] = h8_reg[t][H_W-1:H_HALF];
      h_low[t]  = {1'b0, h8_reg[t][H_HALF-1:0]};
    end
  end

  generate
    for (r = 0; r < 4; r = r + 1) begin : g_real
      for (k = 0; k < 2; k = k + 1) begin : g_point
        reg signed [XH_HIGH_W-1:0] high9_reg[0:3];
        reg signed [XH_LOW_W-1:0] low9_reg[0:3];
        reg signed [ACC_W-1:0] sum10_reg;
        reg [DW-1:0] y11_reg;

        wire signed [ACC_W-1:0] total = ($signed(
            {{(ACC_W - XH_HIGH_W) {high9_reg[0][XH_HIGH_W-1]}}, high9_reg[0]}
        ) <<< H_HALF) + ($signed(
            {{(ACC_W - XH_HIGH_W) {high9_reg[1][XH_HIGH_W-1]}}, high9_reg[1]}
        ) <<< H_HALF) + ($signed(
            {{(ACC_W - XH_HIGH_W) {high9_reg[2][XH_HIGH_W-1]}}, high9_reg[2]}
        ) <<< H_HALF) + ($signed(
            {{(ACC_W - XH_HIGH_W) {high9_reg[3][XH_HIGH_W-1]}}, high9_reg[3]}
        ) <<< H_HALF) + {{(ACC_W - XH_LOW_W) {low9_reg[0][XH_LOW_W-1]}}, low9_reg[0]} +
            {{(ACC_W - XH_LOW_W) {low9_reg[1][XH_LOW_W-1]}}, low9_reg[1]} +
            {{(ACC_W - XH_LOW_W) {low9_reg[2][XH_LOW_W-1]}}, low9_reg[2]} +
            {{(ACC_W - XH_LOW_W) {low9_reg[3][XH_LOW_W-1]}}, low9_reg[3]} + (30'sd1 <<< 13);
        wire signed [ACC_W-1:0] scaled = sum10_reg >>> 14;
        integer j;

        always @(posedge gclk) begin
          for (j = 0; j < 4; j = j + 1) begin
            high9_reg[j] <= $signed(taps8_reg[(4*(j+k)+r)*DW+:DW]) * h_high[j];
            low9_reg[j]  <= $signed(taps8_reg[(4*(j+k)+r)*DW+:DW]) * h_low[j];
          end
          sum10_reg <= total;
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
