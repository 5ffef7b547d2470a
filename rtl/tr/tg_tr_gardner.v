`include "tg_defs.vh"

// Gardner detector and clock-tone sums over all symbol slots of a vector. The detector input is one
// or two channels picked by the sequencer's selection (X and Y, X alone, or a projection), and the
// first slot pairs with the last symbol of the previous vector. Beside it we sum two clock-tone
// contrasts between symbol instants and midpoints, one on the L1 amplitude and one on the energy
// of (X, Y), and the L1 amplitude itself. Six gated stages, so the sums of a vector leave six
// vectors after its samples arrive.
module tg_tr_gardner #(
    parameter NS = 128
) (
    input  wire                                gclk,
    input  wire                                clear,
    input  wire                                in_live,
    input  wire        [                  1:0] ted_select,
    input  wire        [   $clog2(NS/2+2)-1:0] count,
    input  wire        [(NS/2+1)*4*`TG_CW-1:0] pairs,
    output wire                                out_live,
    output wire signed [                 35:0] ted_sum,
    output wire signed [                 22:0] quality_sum,
    output wire        [                 22:0] power_sum,
    output wire signed [                 22:0] energy_sum
);

  localparam NSYM = NS / 2;
  localparam SLOTS = NSYM + 1;
  localparam CNT_W = $clog2(NSYM + 2);
  localparam [CNT_W-1:0] COUNT_LONG = NSYM[CNT_W-1:0] + 1'b1;
  localparam [CNT_W-1:0] COUNT_NOMINAL = NSYM[CNT_W-1:0];
  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam PAIR_W = 4 * CW;
  localparam CH_W = DW + 1;
  localparam DIFF_W = DW + 2;
  localparam PROD_W = CH_W + DIFF_W;
  localparam TERM_W = PROD_W + 2;
  localparam L1_W = DW + 3;
  localparam GROUPS = (SLOTS + 7) / 8;
  localparam SUM_W = 36;
  localparam QP_W = 23;
  localparam SQ_W = 2 * DW - 1;
  localparam ENERGY_W = SQ_W + 2;
  localparam ENERGY_DROP = 10;
  localparam SCALED_W = ENERGY_W - ENERGY_DROP;
  localparam CONTRAST_W = SCALED_W + 1;

  localparam SEL_XY = 2'd0;
  localparam SEL_X = 2'd1;
  localparam SEL_SUM = 2'd2;
  localparam SEL_ROT = 2'd3;

  genvar i;

  // Channel formation for one complex symbol or midpoint pair
  function [4*CH_W-1:0] channels;
    input [1:0] select;
    input [CW-1:0] x_value;
    input [CW-1:0] y_value;
    reg signed [CH_W-1:0] xi, xq, yi, yq;
    reg signed [CH_W-1:0] ai, aq, bi, bq;
    begin
      xi = {x_value[DW-1], x_value[DW-1:0]};
      xq = {x_value[CW-1], x_value[CW-1:DW]};
      yi = {y_value[DW-1], y_value[DW-1:0]};
      yq = {y_value[CW-1], y_value[CW-1:DW]};
      case (select)
        SEL_XY: begin
          ai = xi;
          aq = xq;
          bi = yi;
          bq = yq;
        end
        SEL_X: begin
          ai = xi;
          aq = xq;
          bi = 0;
          bq = 0;
        end
        SEL_SUM: begin
          ai = xi + yi;
          aq = xq + yq;
          bi = 0;
          bq = 0;
        end
        SEL_ROT: begin
          ai = xi - yq;
          aq = xq + yi;
          bi = 0;
          bq = 0;
        end
      endcase
      channels = {bq, bi, aq, ai};
    end
  endfunction

  function [L1_W-1:0] magnitude;
    input [CH_W-1:0] value;
    begin
      magnitude = value[CH_W-1] ? {{(L1_W - CH_W) {1'b0}}, -value} : {{(L1_W - CH_W) {1'b0}}, value};
    end
  endfunction

  function [SQ_W-1:0] square;
    input [DW-1:0] value;
    reg signed [SQ_W-1:0] product;
    begin
      // Taken modulo 2^SQ_W, which holds every square of a DW-bit value
      product = $signed(value) * $signed(value);
      square  = product;
    end
  endfunction

  // Symbol and midpoint channels of every slot
  wire [4*CH_W-1:0] sym_ch[0:SLOTS-1];
  wire [4*CH_W-1:0] mid_ch[0:SLOTS-1];

  // The lock metric always looks at X and Y themselves. A projection of two independent
  // polarizations is not constant-modulus at the symbol instants, so its L1 contrast vanishes.
  wire [4*CH_W-1:0] level_sym[0:SLOTS-1];
  wire [4*CH_W-1:0] level_mid[0:SLOTS-1];

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_channels
      wire [PAIR_W-1:0] pair = pairs[i*PAIR_W+:PAIR_W];
      assign sym_ch[i] = channels(ted_select, pair[0*CW+:CW], pair[2*CW+:CW]);
      assign mid_ch[i] = channels(ted_select, pair[1*CW+:CW], pair[3*CW+:CW]);
      assign level_sym[i] = channels(SEL_XY, pair[0*CW+:CW], pair[2*CW+:CW]);
      assign level_mid[i] = channels(SEL_XY, pair[1*CW+:CW], pair[3*CW+:CW]);
    end
  endgenerate

  // Last pair of the previous vector. It is kept as samples and projected with the select of
  // the vector that uses it, so that slot 0 sees the same channels as the other slots.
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

  wire [4*CH_W-1:0] last_sym = channels(
      ted_select, last_pair_reg[0*CW+:CW], last_pair_reg[2*CW+:CW]
  );
  wire [4*CH_W-1:0] last_mid = channels(
      ted_select, last_pair_reg[1*CW+:CW], last_pair_reg[3*CW+:CW]
  );

  // Stage 12: differences, midpoints and L1 amplitudes
  reg [4*DIFF_W-1:0] diff12_reg[0:SLOTS-1];
  reg [4*CH_W-1:0] mid12_reg[0:SLOTS-1];
  reg mask12_reg[0:SLOTS-1];
  reg used12_reg[0:SLOTS-1];
  reg [L1_W-1:0] sym_l1_12_reg[0:SLOTS-1];
  reg [L1_W-1:0] mid_l1_12_reg[0:SLOTS-1];
  reg [4*SQ_W-1:0] sym_square12_reg[0:SLOTS-1];
  reg [4*SQ_W-1:0] mid_square12_reg[0:SLOTS-1];

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_stage12
      wire [4*CH_W-1:0] before_sym = (i == 0) ? last_sym : sym_ch[(i==0)?0 : i-1];
      wire [4*CH_W-1:0] before_mid = (i == 0) ? last_mid : mid_ch[(i==0)?0 : i-1];
      genvar c;
      for (c = 0; c < 4; c = c + 1) begin : g_component
        wire signed [DIFF_W-1:0] now_value = {
          {(DIFF_W - CH_W) {sym_ch[i][c*CH_W+CH_W-1]}}, sym_ch[i][c*CH_W+:CH_W]
        };
        wire signed [DIFF_W-1:0] old_value = {
          {(DIFF_W - CH_W) {before_sym[c*CH_W+CH_W-1]}}, before_sym[c*CH_W+:CH_W]
        };
        always @(posedge gclk) begin
          diff12_reg[i][c*DIFF_W+:DIFF_W] <= now_value - old_value;
        end
      end

      wire [PAIR_W-1:0] pair = pairs[i*PAIR_W+:PAIR_W];
      for (c = 0; c < 4; c = c + 1) begin : g_square
        // Components in pair order: XI, XQ of the symbol, XI, XQ of the midpoint, then Y
        localparam POINT = (c < 2) ? 0 : 2;
        localparam PART = c % 2;
        always @(posedge gclk) begin
          sym_square12_reg[i][c*SQ_W+:SQ_W] <= square(pair[POINT*CW+PART*DW+:DW]);
          mid_square12_reg[i][c*SQ_W+:SQ_W] <= square(pair[(POINT+1)*CW+PART*DW+:DW]);
        end
      end

      always @(posedge gclk) begin
        mid12_reg[i] <= before_mid;
        mask12_reg[i] <= (i < count) && ((i != 0) || last_valid_reg);
        used12_reg[i] <= (i < count);
        sym_l1_12_reg[i] <= magnitude(
            level_sym[i][0*CH_W+:CH_W]
        ) + magnitude(
            level_sym[i][1*CH_W+:CH_W]
        ) + magnitude(
            level_sym[i][2*CH_W+:CH_W]
        ) + magnitude(
            level_sym[i][3*CH_W+:CH_W]
        );
        mid_l1_12_reg[i] <= magnitude(
            level_mid[i][0*CH_W+:CH_W]
        ) + magnitude(
            level_mid[i][1*CH_W+:CH_W]
        ) + magnitude(
            level_mid[i][2*CH_W+:CH_W]
        ) + magnitude(
            level_mid[i][3*CH_W+:CH_W]
        );
      end
    end
  endgenerate

  // Stages 13 to 15: detector products in two stages, then the slot terms. The energy contrast
  // takes the energies in stage 13 and their difference in stage 14.
  reg signed [    TERM_W-1:0] term15_reg   [0:SLOTS-1];
  reg signed [        L1_W:0] quality15_reg[0:SLOTS-1];
  reg        [        L1_W:0] power15_reg  [0:SLOTS-1];
  reg signed [CONTRAST_W-1:0] energy15_reg [0:SLOTS-1];

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_products
      reg signed [    PROD_W-1:0] p13_reg          [0:3];
      reg signed [    PROD_W-1:0] p14_reg          [0:3];
      reg                         mask13_reg;
      reg                         mask14_reg;
      reg                         used13_reg;
      reg                         used14_reg;
      reg        [      L1_W-1:0] sym_l1_13_reg;
      reg        [      L1_W-1:0] sym_l1_14_reg;
      reg        [      L1_W-1:0] mid_l1_13_reg;
      reg        [      L1_W-1:0] mid_l1_14_reg;
      // Energy bits below the contrast's scale only serve the carry
      /* verilator lint_off UNUSEDSIGNAL */
      reg        [  ENERGY_W-1:0] sym_energy13_reg;
      reg        [  ENERGY_W-1:0] mid_energy13_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [CONTRAST_W-1:0] energy14_reg;
      integer                     c;

      // Energy of the symbol and of the midpoint
      always @(posedge gclk) begin
        sym_energy13_reg <= {2'b00, sym_square12_reg[i][0*SQ_W+:SQ_W]} +
            {2'b00, sym_square12_reg[i][1*SQ_W+:SQ_W]} + {2'b00, sym_square12_reg[i][2*SQ_W+:SQ_W]} +
            {2'b00, sym_square12_reg[i][3*SQ_W+:SQ_W]};
        mid_energy13_reg <= {2'b00, mid_square12_reg[i][0*SQ_W+:SQ_W]} +
            {2'b00, mid_square12_reg[i][1*SQ_W+:SQ_W]} + {2'b00, mid_square12_reg[i][2*SQ_W+:SQ_W]} +
            {2'b00, mid_square12_reg[i][3*SQ_W+:SQ_W]};
      end

      // Energy contrast of the slot, at 2^-10 of the energy
      wire [SCALED_W-1:0] sym_scaled = sym_energy13_reg[ENERGY_W-1:ENERGY_DROP];
      wire [SCALED_W-1:0] mid_scaled = mid_energy13_reg[ENERGY_W-1:ENERGY_DROP];

      always @(posedge gclk) begin
        energy14_reg <= used13_reg ? $signed(
            {1'b0, sym_scaled}
        ) - $signed(
            {1'b0, mid_scaled}
        ) : {CONTRAST_W{1'b0}};
        energy15_reg[i] <= energy14_reg;
      end

      always @(posedge gclk) begin
        for (c = 0; c < 4; c = c + 1) begin
          p13_reg[c] <= $signed(
              mid12_reg[i][c*CH_W+:CH_W]
          ) * $signed(
              diff12_reg[i][c*DIFF_W+:DIFF_W]
          );
          p14_reg[c] <= p13_reg[c];
        end
        mask13_reg <= mask12_reg[i];
        mask14_reg <= mask13_reg;
        used13_reg <= used12_reg[i];
        used14_reg <= used13_reg;
        sym_l1_13_reg <= sym_l1_12_reg[i];
        sym_l1_14_reg <= sym_l1_13_reg;
        mid_l1_13_reg <= mid_l1_12_reg[i];
        mid_l1_14_reg <= mid_l1_13_reg;

        term15_reg[i] <= mask14_reg ? ({{2{p14_reg[0][PROD_W-1]}}, p14_reg[0]} + {{2{p14_reg[1][PROD_W-1]}}, p14_reg[1]} +
            {{2{p14_reg[2][PROD_W-1]}}, p14_reg[2]} + {{2{p14_reg[3][PROD_W-1]}}, p14_reg[3]}) : {TERM_W{1'b0}};
        quality15_reg[i] <= used14_reg ? ($signed(
            {1'b0, sym_l1_14_reg}
        ) - $signed(
            {1'b0, mid_l1_14_reg}
        )) : {(L1_W + 1) {1'b0}};
        power15_reg[i] <= used14_reg ? ({1'b0, sym_l1_14_reg} + {1'b0, mid_l1_14_reg}) : {(L1_W + 1) {1'b0}};
      end
    end
  endgenerate

  // Stages 16 and 17: sums over the slots
  reg signed [SUM_W-1:0] group16_ted_reg    [0:GROUPS-1];
  reg signed [ QP_W-1:0] group16_quality_reg[0:GROUPS-1];
  reg        [ QP_W-1:0] group16_power_reg  [0:GROUPS-1];
  reg signed [ QP_W-1:0] group16_energy_reg [0:GROUPS-1];

  generate
    for (i = 0; i < GROUPS; i = i + 1) begin : g_groups
      integer s;
      reg signed [SUM_W-1:0] ted_total;
      reg signed [QP_W-1:0] quality_total;
      reg [QP_W-1:0] power_total;
      reg signed [QP_W-1:0] energy_total;
      always @(*) begin
        ted_total = {SUM_W{1'b0}};
        quality_total = {QP_W{1'b0}};
        power_total = {QP_W{1'b0}};
        energy_total = {QP_W{1'b0}};
        for (s = 8 * i; s < 8 * i + 8; s = s + 1) begin
          if (s < SLOTS) begin
            ted_total = ted_total + {{(SUM_W - TERM_W) {term15_reg[s][TERM_W-1]}}, term15_reg[s]};
            quality_total = quality_total + {{(QP_W - L1_W - 1) {quality15_reg[s][L1_W]}}, quality15_reg[s]};
            power_total = power_total + {{(QP_W - L1_W - 1) {1'b0}}, power15_reg[s]};
            energy_total = energy_total + {{(QP_W - CONTRAST_W) {energy15_reg[s][CONTRAST_W-1]}}, energy15_reg[s]};
          end
        end
      end
      always @(posedge gclk) begin
        group16_ted_reg[i] <= ted_total;
        group16_quality_reg[i] <= quality_total;
        group16_power_reg[i] <= power_total;
        group16_energy_reg[i] <= energy_total;
      end
    end
  endgenerate

  reg signed [SUM_W-1:0] ted17_reg;
  reg signed [ QP_W-1:0] quality17_reg;
  reg        [ QP_W-1:0] power17_reg;
  reg signed [ QP_W-1:0] energy17_reg;

  integer                g;
  reg signed [SUM_W-1:0] ted_all;
  reg signed [ QP_W-1:0] quality_all;
  reg        [ QP_W-1:0] power_all;
  reg signed [ QP_W-1:0] energy_all;
  always @(*) begin
    ted_all = {SUM_W{1'b0}};
    quality_all = {QP_W{1'b0}};
    power_all = {QP_W{1'b0}};
    energy_all = {QP_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      ted_all = ted_all + group16_ted_reg[g];
      quality_all = quality_all + group16_quality_reg[g];
      power_all = power_all + group16_power_reg[g];
      energy_all = energy_all + group16_energy_reg[g];
    end
  end

  always @(posedge gclk) begin
    ted17_reg <= ted_all;
    quality17_reg <= quality_all;
    power17_reg <= power_all;
    energy17_reg <= energy_all;
  end

  // Live bits of stages 12 to 17
  reg [5:0] live_reg;
  always @(posedge gclk) begin
    if (clear) begin
      live_reg <= 6'd0;
    end else begin
      live_reg <= {live_reg[4:0], in_live};
    end
  end

  assign out_live = live_reg[5];
  assign ted_sum = ted17_reg;
  assign quality_sum = quality17_reg;
  assign power_sum = power17_reg;
  assign energy_sum = energy17_reg;

endmodule
