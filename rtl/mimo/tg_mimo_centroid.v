`include "tg_defs.vh"

// Energy centroid of the equalizer taps, recomputed every 16 vectors. A snapshot of the squared
// taps is summed per tap position over three vectors, and the centroid offset from tap 7 comes
// from a seven-step restoring division, one quotient bit per vector. During acquisition it also
// asks for the one-symbol tap shift when the centroid is past the threshold.
module tg_mimo_centroid (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  restart,
    input  wire                                  valid,
    input  wire                                  center_en,
    input  wire        [                    7:0] cfg_center_thresh,
    input  wire        [4*`TG_NTAP*2*`TG_TW-1:0] taps,
    output wire signed [                    7:0] centroid_next,
    output wire                                  shift_late,
    output wire                                  shift_early
);

  localparam NTAP = `TG_NTAP;
  localparam TW = `TG_TW;
  localparam SW = 12;
  localparam QW = 24;
  localparam EW = 27;
  localparam NW = 34;
  localparam RW = 40;
  localparam NCOEF = 4 * NTAP * 2;
  localparam NGROUP = 4;
  localparam [4:0] CENTER = `TG_CENTER_TAP;

  // Schedule within the 16-vector cycle
  localparam [3:0] STEP_SQUARE = 4'd0;
  localparam [3:0] STEP_HALF = 4'd1;
  localparam [3:0] STEP_ENERGY = 4'd2;
  localparam [3:0] STEP_GROUP = 4'd3;
  localparam [3:0] STEP_TOTAL = 4'd4;
  localparam [3:0] STEP_DIV_FIRST = 4'd5;
  localparam [3:0] STEP_DIV_LAST = 4'd11;
  localparam [3:0] STEP_RESULT = 4'd12;
  localparam [3:0] STEP_DECIDE = 4'd13;

  reg        [   3:0] step_reg;
  reg        [QW-1:0] square_reg                                   [ 0:NCOEF-1];
  reg        [QW-1:0] square_next                                  [ 0:NCOEF-1];
  reg        [EW-1:0] half_reg                                     [0:2*NTAP-1];
  reg        [EW-1:0] half_next                                    [0:2*NTAP-1];
  reg        [EW-1:0] energy_reg                                   [  0:NTAP-1];
  reg        [NW-1:0] moment_group_reg                             [0:NGROUP-1];
  reg        [NW-1:0] moment_group_next                            [0:NGROUP-1];
  reg        [NW-1:0] energy_group_reg                             [0:NGROUP-1];
  reg        [NW-1:0] energy_group_next                            [0:NGROUP-1];
  reg        [RW-1:0] remainder_reg;
  reg        [RW-1:0] remainder_start;
  reg        [RW-1:0] shifted_reg;
  wire       [RW-1:0] difference;
  reg        [NW-1:0] divisor_reg;
  wire       [NW-1:0] divisor_next;
  localparam [NW-1:0] NEGATE_CARRY = 4;
  localparam [RW:0] ONE_WIDE = 1;
  reg                 negative_reg;
  reg                 negative_next;
  reg        [   6:0] quotient_reg;
  reg        [   6:0] quotient_bit;
  reg signed [   7:0] centroid_reg;

  integer             i;
  integer             k;
  integer             g;
  reg signed [SW-1:0] scaled;
  reg signed [NW-1:0] moment;
  reg signed [   4:0] weight;
  reg signed [NW-1:0] moment_sum;
  reg        [NW-1:0] energy_sum;
  wire       [NW-1:0] moment_total;
  wire       [NW-1:0] moment_negated;
  wire       [   2:0] div_bit = STEP_DIV_LAST[2:0] - step_reg[2:0];
  wire       [   2:0] div_bit_after = STEP_DIV_LAST[2:0] - step_reg[2:0] - 3'd1;

  always @* begin
    for (i = 0; i < NCOEF; i = i + 1) begin
      scaled = taps[i*TW+2+:SW];
      square_next[i] = scaled * scaled;
    end

    for (k = 0; k < NTAP; k = k + 1) begin
      half_next[2*k] = {3'd0, square_reg[(0*NTAP+k)*2]} + {3'd0, square_reg[(0*NTAP+k)*2+1]}
          + {3'd0, square_reg[(1*NTAP+k)*2]} + {3'd0, square_reg[(1*NTAP+k)*2+1]};
      half_next[2*k+1] = {3'd0, square_reg[(2*NTAP+k)*2]} + {3'd0, square_reg[(2*NTAP+k)*2+1]}
          + {3'd0, square_reg[(3*NTAP+k)*2]} + {3'd0, square_reg[(3*NTAP+k)*2+1]};
    end

    weight = 5'sd0;
    moment = {NW{1'b0}};
    for (g = 0; g < NGROUP; g = g + 1) begin
      moment_sum = {NW{1'b0}};
      energy_sum = {NW{1'b0}};
      for (k = 4 * g; k < 4 * g + 4; k = k + 1) begin
        if (k < NTAP) begin
          weight = $signed(k[4:0] - CENTER);
          moment = $signed({{(NW - EW) {1'b0}}, energy_reg[k]}) * weight;
          moment_sum = moment_sum + moment;
          energy_sum = energy_sum + {{(NW - EW) {1'b0}}, energy_reg[k]};
        end
      end
      moment_group_next[g] = moment_sum;
      energy_group_next[g] = energy_sum;
    end

    negative_next = moment_total[NW-1];
    remainder_start = {{(RW - NW - 4) {1'b0}}, negative_next ? moment_negated : moment_total,
                       4'd0};
    quotient_bit = 7'd1 << div_bit;
  end

  // The total moment and its negation are summed side by side, the negation as the sum of the
  // inverted groups plus four, so the magnitude needs no second carry chain
  tg_mimo_add #(
      .NIN   (4),
      .W     (NW),
      .SELECT(NW / 2)
  ) u_moment (
      .in_terms({
        moment_group_reg[3], moment_group_reg[2], moment_group_reg[1], moment_group_reg[0]
      }),
      .out_sum (moment_total)
  );

  tg_mimo_add #(
      .NIN   (8),
      .W     (NW),
      .SELECT(NW / 2)
  ) u_moment_negated (
      .in_terms({
        {(3 * NW) {1'b0}},
        NEGATE_CARRY,
        ~moment_group_reg[3],
        ~moment_group_reg[2],
        ~moment_group_reg[1],
        ~moment_group_reg[0]
      }),
      .out_sum(moment_negated)
  );

  tg_mimo_add #(
      .NIN   (4),
      .W     (NW),
      .SELECT(NW / 2)
  ) u_divisor (
      .in_terms({
        energy_group_reg[3], energy_group_reg[2], energy_group_reg[1], energy_group_reg[0]
      }),
      .out_sum (divisor_next)
  );

  // Division step: the borrow of remainder - shifted divisor is the compare
  wire [RW:0] difference_wide;

  tg_mimo_add #(
      .NIN        (4),
      .W          (RW + 1),
      .SELECT     (14),
      .SELECT_HIGH(28)
  ) u_difference (
      .in_terms({{(RW + 1) {1'b0}}, ONE_WIDE, {1'b1, ~shifted_reg}, {1'b0, remainder_reg}}),
      .out_sum (difference_wide)
  );

  assign difference = difference_wide[RW-1:0];
  wire remainder_fits = !difference_wide[RW];

  // The value of the centroid after this edge, also for the unit's copy on the free-running clock
  wire signed [7:0] quotient_signed = {1'b0, quotient_reg};
  wire signed [7:0] centroid_new = negative_reg ? -quotient_signed : quotient_signed;
  wire result = rst_n && !restart && valid && step_reg == STEP_RESULT;

  assign centroid_next = !rst_n ? 8'sd0 : result ? centroid_new : centroid_reg;

  always @(posedge clk) begin
    centroid_reg <= centroid_next;
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      step_reg <= 4'd0;
    end else if (valid) begin
      step_reg <= step_reg + 4'd1;

      // Snapshot of the squared taps, 12 bits each
      if (step_reg == STEP_SQUARE) begin
        for (i = 0; i < NCOEF; i = i + 1) begin
          square_reg[i] <= square_next[i];
        end
      end

      // Energy per tap position
      if (step_reg == STEP_HALF) begin
        for (k = 0; k < 2 * NTAP; k = k + 1) begin
          half_reg[k] <= half_next[k];
        end
      end
      if (step_reg == STEP_ENERGY) begin
        for (k = 0; k < NTAP; k = k + 1) begin
          energy_reg[k] <= half_reg[2*k] + half_reg[2*k+1];
        end
      end

      // First moment and total in two adder stages
      if (step_reg == STEP_GROUP) begin
        for (g = 0; g < NGROUP; g = g + 1) begin
          moment_group_reg[g] <= moment_group_next[g];
          energy_group_reg[g] <= energy_group_next[g];
        end
      end
      if (step_reg == STEP_TOTAL) begin
        negative_reg  <= negative_next;
        remainder_reg <= remainder_start;
        divisor_reg   <= divisor_next;
        quotient_reg  <= 7'd0;
      end

      // The divisor at the weight of the next step's quotient bit, so no shifter sits between
      // the step counter and the division. It is read in the division steps only.
      if (step_reg == STEP_TOTAL) begin
        shifted_reg <= {{(RW - NW) {1'b0}}, divisor_next} << 6;
      end else begin
        shifted_reg <= {{(RW - NW) {1'b0}}, divisor_reg} << div_bit_after;
      end

      // Restoring division, quotient bit 6 first
      if (step_reg >= STEP_DIV_FIRST && step_reg <= STEP_DIV_LAST) begin
        if (divisor_reg != {NW{1'b0}} && remainder_fits) begin
          remainder_reg <= difference;
          quotient_reg  <= quotient_reg | quotient_bit;
        end
      end
    end
  end

  // Centering request
  wire [7:0] magnitude = centroid_reg[7] ? -centroid_reg : centroid_reg;
  wire decide = valid && center_en && step_reg == STEP_DECIDE && magnitude > cfg_center_thresh;

  assign shift_late  = decide && !centroid_reg[7];
  assign shift_early = decide && centroid_reg[7];

endmodule
