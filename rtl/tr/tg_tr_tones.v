`include "tg_defs.vh"

// Clock tones of the 2x2 polarization matrix, summed over the symbol slots of a vector. Each tone
// has the symbol-minus-midpoint power as its in-phase part and the Gardner term as its quadrature
// part, for the sum of X and Y, their difference, and the real and imaginary cross terms, which
// are the tones of the diagonal and circular projections. The first slot pairs with the last
// symbol of the previous vector. Seven gated stages, so the sums of a vector leave seven vectors
// after its samples arrive.
module tg_tr_tones #(
    parameter NS = 128
) (
    input  wire                                gclk,
    input  wire                                clear,
    input  wire                                in_live,
    input  wire        [   $clog2(NS/2+2)-1:0] count,
    input  wire        [(NS/2+1)*4*`TG_CW-1:0] pairs,
    output wire                                out_live,
    output wire        [                287:0] tone_sums,
    output wire        [                 22:0] power_sum,
    output wire signed [                 22:0] contrast_sum
);

  localparam NSYM = NS / 2;
  localparam SLOTS = NSYM + 1;
  localparam CNT_W = $clog2(NSYM + 2);
  localparam [CNT_W-1:0] COUNT_LONG = NSYM[CNT_W-1:0] + 1'b1;
  localparam [CNT_W-1:0] COUNT_NOMINAL = NSYM[CNT_W-1:0];
  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam PAIR_W = 4 * CW;
  localparam DIFF_W = DW + 1;
  localparam PROD_W = 2 * DW + 1;
  localparam PART_W = PROD_W + 1;
  localparam TONE_W = PROD_W + 3;
  localparam L1_W = DW + 2;
  localparam GROUPS = (SLOTS + 7) / 8;
  localparam SUM_W = 36;
  localparam signed [SUM_W-1:0] NONE = 0;
  localparam P_W = 23;

  // Tone order in the sums
  localparam SUM_P = 0;
  localparam DIFF_P = 1;
  localparam CROSS_P = 2;
  localparam ROT_P = 3;
  localparam SUM_G = 4;
  localparam DIFF_G = 5;
  localparam CROSS_G = 6;
  localparam ROT_G = 7;

  // Components of a pair: XI, XQ of the symbol, XI, XQ of the midpoint, then Y
  function signed [DW-1:0] part;
    input [PAIR_W-1:0] pair;
    input integer point;
    input integer quadrature;
    begin
      part = pair[point*CW+quadrature*DW+:DW];
    end
  endfunction

  function [L1_W-1:0] magnitude;
    input signed [DW-1:0] value;
    begin
      magnitude = value[DW-1] ? -{{(L1_W - DW) {value[DW-1]}}, value} : {{(L1_W - DW) {1'b0}}, value};
    end
  endfunction

  function signed [SUM_W-1:0] slot;
    input signed [TONE_W-1:0] value;
    begin
      slot = {{(SUM_W - TONE_W) {value[TONE_W-1]}}, value};
    end
  endfunction

  localparam SX = 0;
  localparam MX = 1;
  localparam SY = 2;
  localparam MY = 3;

  // Last pair of the previous vector
  reg [PAIR_W-1:0] last_pair_reg;
  reg last_valid_reg;

  // The count is one of NSYM - 1, NSYM and NSYM + 1, so the last slot is one of three
  wire [PAIR_W-1:0] last_pair = (count == COUNT_LONG) ? pairs[NSYM*PAIR_W+:PAIR_W] :
      (count == COUNT_NOMINAL) ? pairs[(NSYM-1)*PAIR_W+:PAIR_W] : pairs[(NSYM-2)*PAIR_W+:PAIR_W];

  always @(posedge gclk) begin
    if (clear) begin
      last_valid_reg <= 1'b0;
    end else if (in_live) begin
      last_pair_reg  <= last_pair;
      last_valid_reg <= 1'b1;
    end
  end

  // Stage 12: symbol differences, the previous midpoint, this slot's samples and L1 amplitudes
  reg signed [ DW-1:0] now12_reg  [0:SLOTS-1][0:7];
  reg signed [ DW-1:0] before12_reg[0:SLOTS-1][0:3];
  reg signed [DIFF_W-1:0] diff12_reg[0:SLOTS-1][0:3];
  reg mask12_reg[0:SLOTS-1];
  reg used12_reg[0:SLOTS-1];
  reg [L1_W+1:0] level12_reg[0:SLOTS-1];
  reg signed [L1_W+1:0] contrast12_reg[0:SLOTS-1];

  genvar i;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_stage12
      wire [PAIR_W-1:0] pair = pairs[i*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] previous = (i == 0) ? last_pair_reg : pairs[((i==0)?0 : i-1)*PAIR_W+:PAIR_W];
      integer c;

      always @(posedge gclk) begin
        for (c = 0; c < 2; c = c + 1) begin
          now12_reg[i][c] <= part(pair, SX, c);
          now12_reg[i][2+c] <= part(pair, MX, c);
          now12_reg[i][4+c] <= part(pair, SY, c);
          now12_reg[i][6+c] <= part(pair, MY, c);
          before12_reg[i][c] <= part(previous, MX, c);
          before12_reg[i][2+c] <= part(previous, MY, c);
          diff12_reg[i][c] <= part(pair, SX, c) - part(previous, SX, c);
          diff12_reg[i][2+c] <= part(pair, SY, c) - part(previous, SY, c);
        end
        mask12_reg[i] <= (i < count) && ((i != 0) || last_valid_reg);
        used12_reg[i] <= (i < count);
        level12_reg[i] <= {2'b00, magnitude(part(pair, SX, 0))} + {2'b00, magnitude(part(pair, SX, 1))} +
            {2'b00, magnitude(part(pair, SY, 0))} + {2'b00, magnitude(part(pair, SY, 1))} +
            {2'b00, magnitude(part(pair, MX, 0))} + {2'b00, magnitude(part(pair, MX, 1))} +
            {2'b00, magnitude(part(pair, MY, 0))} + {2'b00, magnitude(part(pair, MY, 1))};
        contrast12_reg[i] <= $signed({2'b00, magnitude(part(pair, SX, 0))} + {2'b00, magnitude(part(pair, SX, 1))} +
            {2'b00, magnitude(part(pair, SY, 0))} + {2'b00, magnitude(part(pair, SY, 1))}) -
            $signed({2'b00, magnitude(part(pair, MX, 0))} + {2'b00, magnitude(part(pair, MX, 1))} +
            {2'b00, magnitude(part(pair, MY, 0))} + {2'b00, magnitude(part(pair, MY, 1))});
      end
    end
  endgenerate

  // Stages 13 to 16: products in two stages, pair sums, then the slot tones
  reg signed [SUM_W-1:0] tone16_reg[0:SLOTS-1][0:7];
  reg [L1_W+1:0] level16_reg[0:SLOTS-1];
  reg signed [L1_W+1:0] contrast16_reg[0:SLOTS-1];

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_products
      // Indices into now12_reg
      localparam XI = 0;
      localparam XQ = 1;
      localparam MXI = 2;
      localparam MXQ = 3;
      localparam YI = 4;
      localparam YQ = 5;
      localparam MYI = 6;
      localparam MYQ = 7;

      reg signed [PROD_W-1:0] power13_reg[0:15];
      reg signed [PROD_W-1:0] power14_reg[0:15];
      reg signed [PROD_W-1:0] gardner13_reg[0:11];
      reg signed [PROD_W-1:0] gardner14_reg[0:11];
      reg signed [PART_W-1:0] pair15_reg[0:11];
      reg [2:0] mask_reg;
      reg [2:0] used_reg;
      reg [L1_W+1:0] level_reg[13:15];
      reg signed [L1_W+1:0] contrast_reg[13:15];
      integer k;

      wire signed [DW-1:0] x_i = now12_reg[i][XI];
      wire signed [DW-1:0] x_q = now12_reg[i][XQ];
      wire signed [DW-1:0] y_i = now12_reg[i][YI];
      wire signed [DW-1:0] y_q = now12_reg[i][YQ];
      wire signed [DW-1:0] mx_i = now12_reg[i][MXI];
      wire signed [DW-1:0] mx_q = now12_reg[i][MXQ];
      wire signed [DW-1:0] my_i = now12_reg[i][MYI];
      wire signed [DW-1:0] my_q = now12_reg[i][MYQ];
      wire signed [DW-1:0] px_i = before12_reg[i][0];
      wire signed [DW-1:0] px_q = before12_reg[i][1];
      wire signed [DW-1:0] py_i = before12_reg[i][2];
      wire signed [DW-1:0] py_q = before12_reg[i][3];
      wire signed [DIFF_W-1:0] dx_i = diff12_reg[i][0];
      wire signed [DIFF_W-1:0] dx_q = diff12_reg[i][1];
      wire signed [DIFF_W-1:0] dy_i = diff12_reg[i][2];
      wire signed [DIFF_W-1:0] dy_q = diff12_reg[i][3];

      // Each product takes two stages, the second register being there for retiming
      always @(posedge gclk) begin
        power13_reg[0] <= x_i * x_i;
        power13_reg[1] <= x_q * x_q;
        power13_reg[2] <= mx_i * mx_i;
        power13_reg[3] <= mx_q * mx_q;
        power13_reg[4] <= y_i * y_i;
        power13_reg[5] <= y_q * y_q;
        power13_reg[6] <= my_i * my_i;
        power13_reg[7] <= my_q * my_q;
        power13_reg[8] <= x_i * y_i;
        power13_reg[9] <= x_q * y_q;
        power13_reg[10] <= mx_i * my_i;
        power13_reg[11] <= mx_q * my_q;
        power13_reg[12] <= x_q * y_i;
        power13_reg[13] <= x_i * y_q;
        power13_reg[14] <= mx_q * my_i;
        power13_reg[15] <= mx_i * my_q;

        gardner13_reg[0] <= px_i * dx_i;
        gardner13_reg[1] <= px_q * dx_q;
        gardner13_reg[2] <= py_i * dy_i;
        gardner13_reg[3] <= py_q * dy_q;
        gardner13_reg[4] <= px_i * dy_i;
        gardner13_reg[5] <= px_q * dy_q;
        gardner13_reg[6] <= py_i * dx_i;
        gardner13_reg[7] <= py_q * dx_q;
        gardner13_reg[8] <= px_q * dy_i;
        gardner13_reg[9] <= px_i * dy_q;
        gardner13_reg[10] <= py_i * dx_q;
        gardner13_reg[11] <= py_q * dx_i;

        for (k = 0; k < 16; k = k + 1) begin
          power14_reg[k] <= power13_reg[k];
        end
        for (k = 0; k < 12; k = k + 1) begin
          gardner14_reg[k] <= gardner13_reg[k];
        end
        mask_reg <= {mask_reg[1:0], mask12_reg[i]};
        used_reg <= {used_reg[1:0], used12_reg[i]};
        level_reg[13] <= level12_reg[i];
        level_reg[14] <= level_reg[13];
        level_reg[15] <= level_reg[14];
        contrast_reg[13] <= contrast12_reg[i];
        contrast_reg[14] <= contrast_reg[13];
        contrast_reg[15] <= contrast_reg[14];
      end

      // Stage 15: sums of pairs of products
      always @(posedge gclk) begin
        pair15_reg[0] <= power14_reg[0] + power14_reg[1] - power14_reg[2] - power14_reg[3];
        pair15_reg[1] <= power14_reg[4] + power14_reg[5] - power14_reg[6] - power14_reg[7];
        pair15_reg[2] <= power14_reg[8] + power14_reg[9] - power14_reg[10] - power14_reg[11];
        pair15_reg[3] <= power14_reg[12] - power14_reg[13] - power14_reg[14] + power14_reg[15];
        pair15_reg[4] <= gardner14_reg[0] + gardner14_reg[1];
        pair15_reg[5] <= gardner14_reg[2] + gardner14_reg[3];
        pair15_reg[6] <= gardner14_reg[4] + gardner14_reg[5];
        pair15_reg[7] <= gardner14_reg[6] + gardner14_reg[7];
        pair15_reg[8] <= gardner14_reg[8] - gardner14_reg[9];
        pair15_reg[9] <= gardner14_reg[10] - gardner14_reg[11];
      end

      // Stage 16: the eight tones of the slot
      wire signed [TONE_W-1:0] power_x = {{(TONE_W - PART_W) {pair15_reg[0][PART_W-1]}}, pair15_reg[0]};
      wire signed [TONE_W-1:0] power_y = {{(TONE_W - PART_W) {pair15_reg[1][PART_W-1]}}, pair15_reg[1]};
      wire signed [TONE_W-1:0] cross_re = {{(TONE_W - PART_W) {pair15_reg[2][PART_W-1]}}, pair15_reg[2]};
      wire signed [TONE_W-1:0] cross_im = {{(TONE_W - PART_W) {pair15_reg[3][PART_W-1]}}, pair15_reg[3]};
      wire signed [TONE_W-1:0] gardner_x = {{(TONE_W - PART_W) {pair15_reg[4][PART_W-1]}}, pair15_reg[4]};
      wire signed [TONE_W-1:0] gardner_y = {{(TONE_W - PART_W) {pair15_reg[5][PART_W-1]}}, pair15_reg[5]};
      wire signed [TONE_W-1:0] diag_a = {{(TONE_W - PART_W) {pair15_reg[6][PART_W-1]}}, pair15_reg[6]};
      wire signed [TONE_W-1:0] diag_b = {{(TONE_W - PART_W) {pair15_reg[7][PART_W-1]}}, pair15_reg[7]};
      wire signed [TONE_W-1:0] circ_a = {{(TONE_W - PART_W) {pair15_reg[8][PART_W-1]}}, pair15_reg[8]};
      wire signed [TONE_W-1:0] circ_b = {{(TONE_W - PART_W) {pair15_reg[9][PART_W-1]}}, pair15_reg[9]};

      always @(posedge gclk) begin
        tone16_reg[i][SUM_P] <= used_reg[2] ? slot(power_x + power_y) : NONE;
        tone16_reg[i][DIFF_P] <= used_reg[2] ? slot(power_x - power_y) : NONE;
        tone16_reg[i][CROSS_P] <= used_reg[2] ? slot(cross_re <<< 1) : NONE;
        tone16_reg[i][ROT_P] <= used_reg[2] ? slot(cross_im <<< 1) : NONE;
        tone16_reg[i][SUM_G] <= mask_reg[2] ? slot(gardner_x + gardner_y) : NONE;
        tone16_reg[i][DIFF_G] <= mask_reg[2] ? slot(gardner_x - gardner_y) : NONE;
        tone16_reg[i][CROSS_G] <= mask_reg[2] ? slot(diag_a + diag_b) : NONE;
        tone16_reg[i][ROT_G] <= mask_reg[2] ? slot(circ_a + circ_b) : NONE;
        level16_reg[i] <= used_reg[2] ? level_reg[15] : {(L1_W + 2) {1'b0}};
        contrast16_reg[i] <= used_reg[2] ? contrast_reg[15] : {(L1_W + 2) {1'b0}};
      end
    end
  endgenerate

  // Stages 17 and 18: sums over the slots
  reg signed [SUM_W-1:0] group17_reg[0:GROUPS-1][0:7];
  reg [P_W-1:0] power17_reg[0:GROUPS-1];
  reg signed [P_W-1:0] contrast17_reg[0:GROUPS-1];

  generate
    for (i = 0; i < GROUPS; i = i + 1) begin : g_groups
      integer s;
      integer t;
      reg signed [SUM_W-1:0] total[0:7];
      reg [P_W-1:0] power_total;
      reg signed [P_W-1:0] contrast_total;
      always @(*) begin
        for (t = 0; t < 8; t = t + 1) begin
          total[t] = {SUM_W{1'b0}};
        end
        power_total = {P_W{1'b0}};
        contrast_total = {P_W{1'b0}};
        for (s = 8 * i; s < 8 * i + 8; s = s + 1) begin
          if (s < SLOTS) begin
            for (t = 0; t < 8; t = t + 1) begin
              total[t] = total[t] + tone16_reg[s][t];
            end
            power_total = power_total + {{(P_W - L1_W - 2) {1'b0}}, level16_reg[s]};
            contrast_total = contrast_total + {{(P_W - L1_W - 2) {contrast16_reg[s][L1_W+1]}}, contrast16_reg[s]};
          end
        end
      end
      always @(posedge gclk) begin
        for (t = 0; t < 8; t = t + 1) begin
          group17_reg[i][t] <= total[t];
        end
        power17_reg[i] <= power_total;
        contrast17_reg[i] <= contrast_total;
      end
    end
  endgenerate

  reg signed [SUM_W-1:0] sum18_reg[0:7];
  reg [P_W-1:0] power18_reg;
  reg signed [P_W-1:0] contrast18_reg;

  integer g;
  integer part_index;
  reg signed [SUM_W-1:0] all[0:7];
  reg [P_W-1:0] power_all;
  reg signed [P_W-1:0] contrast_all;
  always @(*) begin
    for (part_index = 0; part_index < 8; part_index = part_index + 1) begin
      all[part_index] = {SUM_W{1'b0}};
    end
    power_all = {P_W{1'b0}};
    contrast_all = {P_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (part_index = 0; part_index < 8; part_index = part_index + 1) begin
        all[part_index] = all[part_index] + group17_reg[g][part_index];
      end
      power_all = power_all + power17_reg[g];
      contrast_all = contrast_all + contrast17_reg[g];
    end
  end

  always @(posedge gclk) begin
    for (part_index = 0; part_index < 8; part_index = part_index + 1) begin
      sum18_reg[part_index] <= all[part_index];
    end
    power18_reg <= power_all;
    contrast18_reg <= contrast_all;
  end

  // Live bits of stages 12 to 18
  reg [6:0] live_reg;
  always @(posedge gclk) begin
    if (clear) begin
      live_reg <= 7'd0;
    end else begin
      live_reg <= {live_reg[5:0], in_live};
    end
  end

  genvar n;
  generate
    for (n = 0; n < 8; n = n + 1) begin : g_out
      assign tone_sums[n*SUM_W+:SUM_W] = sum18_reg[n];
    end
  endgenerate

  assign out_live  = live_reg[6];
  assign power_sum = power18_reg;
  assign contrast_sum = contrast18_reg;

endmodule
