`include "tg_defs.vh"

// Per-tap step adaptation after Almeida's rule. Every accumulator component keeps a step level in
// eighths of an octave and a smoothed gradient. When the new block gradient agrees in sign with
// the smoothed one the step grows by 2^(1/8), otherwise it shrinks by 2^(-1/4), so no update
// factor comes near the clamp at 1/2. Until the gear has fallen to 0 after the first lock every
// component takes the geared fixed step instead and the levels wait. The scaled update leaves
// three vectors after the gradient.
module tg_mimo_step #(
    parameter NS = 128
) (
    input  wire                                 ctrl_clk,
    input  wire                                 data_clk,
    input  wire                                 rst_n,
    input  wire                                 restart,
    input  wire                                 update,
    input  wire                                 acquire_restart,
    input  wire                                 acquire_done,
    input  wire [                          4:0] acquire_shift,
    input  wire [                          4:0] cfg_step_min,
    input  wire [                          4:0] cfg_step_max,
    input  wire [          4*`TG_NTAP*2*32-1:0] block_sum,
    output wire [4*`TG_NTAP*2*`TG_UPDATE_W-1:0] delta
);

  localparam NCOEF = 4 * `TG_NTAP * 2;
  localparam AW = 32;
  localparam UW = `TG_UPDATE_W;
  localparam LW = 8;
  localparam MW = 9;
  localparam PW = AW + MW;
  localparam signed [PW-1:0] UPDATE_MAX = 1 <<< (UW - 2);
  localparam [LW-1:0] STEP_UP = 8'd1;
  localparam [LW-1:0] STEP_DOWN = 8'd2;

  // From four blocks per update on, the loop delay spans about five updates. The sign test then
  // misses the loop's own oscillation, so the levels stop at a floor that keeps it damped.
  localparam NSYM = `TG_NSYM(NS);
  localparam integer LEVEL_FLOOR_I = (NSYM >= 16) ? 8 * (4 + $clog2(NSYM / 4)) : 0;
  localparam [LW-1:0] LEVEL_FLOOR = LEVEL_FLOOR_I[LW-1:0];

  // Mantissas round(256 * 2^(-f/8))
  function [MW-1:0] mantissa;
    input [2:0] fraction;
    begin
      case (fraction)
        3'd0: mantissa = 9'd256;
        3'd1: mantissa = 9'd235;
        3'd2: mantissa = 9'd215;
        3'd3: mantissa = 9'd197;
        3'd4: mantissa = 9'd181;
        3'd5: mantissa = 9'd166;
        3'd6: mantissa = 9'd152;
        default: mantissa = 9'd140;
      endcase
    end
  endfunction

  // Level bounds. The levels start from the geared exponent, so a fresh start while the gear is up
  // does not begin at the slowest step.
  wire [LW-1:0] level_set_min = {cfg_step_min, 3'd0};
  wire [LW-1:0] level_set_max = {cfg_step_max, 3'd0};
  wire [LW-1:0] level_min = (level_set_min > LEVEL_FLOOR) ? level_set_min : LEVEL_FLOOR;
  wire [LW-1:0] level_max = (level_set_max < level_min) ? level_min : level_set_max;
  wire [LW-1:0] level_start = ({acquire_shift, 3'd0} < level_min) ? level_min :
      ({acquire_shift, 3'd0} > level_max) ? level_max : {acquire_shift, 3'd0};

  reg [LW-1:0] level_reg[0:NCOEF-1];

  // One copy of the fresh flag per component, kept apart, because a single flag that selects
  // every level ahead of the step products is late at full size
  (* keep *) reg [NCOEF-1:0] fresh_reg;

  // The levels start at the first update after a restart, with that vector's settings, so a
  // reset that clears the registered settings cannot leave them at zero
  wire [LW-1:0] level_now[0:NCOEF-1];

  // While acquiring, the levels stay unset and every component takes the geared fixed step. The
  // acquiring flag clears when tg_mimo sees the lock with the gear at 0, and it is copied per
  // component like the fresh flag, for the same reason.
  (* keep *) reg [NCOEF-1:0] acquiring_reg;
  wire [LW-1:0] level_acquire = {acquire_shift, 3'd0};
  wire level_update = update && !acquiring_reg[0];

  always @(posedge ctrl_clk) begin
    if (!rst_n || acquire_restart) begin
      acquiring_reg <= {NCOEF{1'b1}};
    end else if (acquire_done) begin
      acquiring_reg <= {NCOEF{1'b0}};
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCOEF; g = g + 1) begin : g_level
      assign level_now[g] = acquiring_reg[g] ? level_acquire :
          fresh_reg[g] ? level_start : level_reg[g];
    end
  endgenerate

  reg [LW-1:0] level_next [0:NCOEF-1];
  reg [AW-1:0] smooth_reg [0:NCOEF-1];
  reg [AW-1:0] smooth_next[0:NCOEF-1];

  localparam SHW = 6;

  // The smoothed gradient is summed over two edges, the low slice with its carry at the level
  // update and the rest at the next control clock, because one 34-bit three-term carry chain is
  // late. The next reader is the level update one period later. The low slice and the block sum
  // of the update still stand in their registers at the second edge, because no valid vector can
  // come between the two.
  localparam SPLIT = 16;
  localparam HIGH_W = AW + 2 - SPLIT;
  reg [NCOEF*AW-1:0] sum_q;
  reg [SPLIT+1:0] low_sum_reg[0:NCOEF-1];
  reg [SPLIT+1:0] low_sum_next[0:NCOEF-1];
  (* keep *) reg [NCOEF-1:0] smooth_pending_reg;

  integer i;
  reg signed [AW-1:0] grad;
  reg signed [AW-1:0] smooth;
  reg signed [AW-1:0] grad_held;
  reg [AW+1:0] term_single;
  reg [AW+1:0] term_double;
  reg [AW+1:0] term_grad;
  reg [HIGH_W-1:0] high_sum;
  // The two low bits of the blend fall below the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AW+1:0] blend;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step level and smoothed gradient
  always @* begin
    for (i = 0; i < NCOEF; i = i + 1) begin
      grad = block_sum[i*AW+:AW];
      smooth = smooth_reg[i];
      level_next[i] = level_now[i];
      if (smooth != {AW{1'b0}}) begin
        if (grad[AW-1] == smooth[AW-1]) begin
          level_next[i] = (level_now[i] < level_min + STEP_UP) ? level_min : level_now[i] - STEP_UP;
        end else begin
          level_next[i] = (level_now[i] + STEP_DOWN > level_max) ? level_max :
              level_now[i] + STEP_DOWN;
        end
      end
      // smooth + ((grad - smooth) >>> 2) as one three-term sum, (3 smooth + grad) >>> 2, which is
      // the same value without two carry chains in a row
      term_single = {{2{smooth[AW-1]}}, smooth};
      term_double = {smooth[AW-1], smooth, 1'b0};
      term_grad = {{2{grad[AW-1]}}, grad};
      low_sum_next[i] = {2'b00, term_single[SPLIT-1:0]} + {2'b00, term_double[SPLIT-1:0]} +
          {2'b00, term_grad[SPLIT-1:0]};

      // Second edge, with the held block sum
      grad_held = sum_q[i*AW+:AW];
      term_grad = {{2{grad_held[AW-1]}}, grad_held};
      high_sum = term_single[AW+1:SPLIT] + term_double[AW+1:SPLIT] + term_grad[AW+1:SPLIT] +
          {{(HIGH_W - 2) {1'b0}}, low_sum_reg[i][SPLIT+1:SPLIT]};
      blend = {high_sum, low_sum_reg[i][SPLIT-1:0]};
      smooth_next[i] = blend[AW+1:2];
    end
  end

  always @(posedge ctrl_clk) begin
    if (!rst_n || restart) begin
      fresh_reg <= {NCOEF{1'b1}};
    end else if (level_update) begin
      fresh_reg <= {NCOEF{1'b0}};
    end
    if (!rst_n || restart) begin
      smooth_pending_reg <= {NCOEF{1'b0}};
    end else begin
      smooth_pending_reg <= {NCOEF{level_update}};
    end
    for (i = 0; i < NCOEF; i = i + 1) begin
      if (!rst_n || restart) begin
        level_reg[i]  <= {LW{1'b0}};
        smooth_reg[i] <= {AW{1'b0}};
      end else begin
        if (level_update) begin
          level_reg[i] <= level_next[i];
        end
        if (smooth_pending_reg[i]) begin
          smooth_reg[i] <= smooth_next[i];
        end
      end
    end
  end

  // Mantissa of each component's level, registered beside the level from the values that the
  // flags and the level take at the same edge. The acquisition and start levels are whole octaves,
  // because every bound is a multiple of eight, so an acquiring or fresh component takes 256.
  localparam [MW-1:0] MANT_ONE = 9'd256;
  reg [MW-1:0] mant_reg[0:NCOEF-1];

  always @(posedge ctrl_clk) begin
    for (i = 0; i < NCOEF; i = i + 1) begin
      if (!rst_n || restart || acquire_restart) begin
        mant_reg[i] <= MANT_ONE;
      end else if ((acquiring_reg[i] && !acquire_done) || (fresh_reg[i] && !level_update)) begin
        mant_reg[i] <= MANT_ONE;
      end else if (level_update) begin
        mant_reg[i] <= mantissa(level_next[i][2:0]);
      end else begin
        mant_reg[i] <= mantissa(level_reg[i][2:0]);
      end
    end
  end

  // Scaled update in three stages. The first forms the products of the mantissa with the four
  // bytes of S, and packs them into two rows that do not overlap within themselves. The second adds
  // both rows and the rounding constant 2^(s-1), and the third is a bare shift and clamp. The
  // position s - 1 of the rounding constant is registered as two one-hot parts, its eighth and its
  // bit within the eighth, so the constant is one AND per bit at the second stage.
  localparam SLICE_W = 16;
  localparam ROW_A_W = 2 * SLICE_W;
  localparam ROW_B_W = 2 * SLICE_W + 1;
  localparam PART_W = ROW_A_W + ROW_B_W;
  reg [NCOEF*PART_W-1:0] part_reg;
  reg [NCOEF*PART_W-1:0] part_next;
  reg [NCOEF*SHW-1:0] shift_a_reg;
  reg [NCOEF*SHW-1:0] shift_a_next;
  reg [NCOEF*SHW-1:0] shift_b_reg;
  localparam ROUND_W = 6 + 8;
  reg [NCOEF*ROUND_W-1:0] round_reg;
  reg [NCOEF*ROUND_W-1:0] round_next;
  reg [SHW-1:0] round_pos;
  integer b;
  reg [NCOEF*PW-1:0] product_reg;
  wire [NCOEF*PW-1:0] product_next;
  reg [NCOEF*4*PW-1:0] product_rows;
  reg [NCOEF*UW-1:0] delta_reg;
  reg [NCOEF*UW-1:0] delta_next;
  reg [MW-1:0] mant;
  reg signed [SLICE_W:0] slice_top;
  reg [SLICE_W-1:0] slice_2;
  reg [SLICE_W-1:0] slice_1;
  reg [SLICE_W-1:0] slice_0;
  reg [ROW_B_W-1:0] row_b;
  reg signed [PW-1:0] shifted;

  always @* begin
    for (i = 0; i < NCOEF; i = i + 1) begin
      mant = mant_reg[i];
      slice_top = $signed(block_sum[i*AW+24+:8]) * $signed({1'b0, mant});
      slice_2 = block_sum[i*AW+16+:8] * mant;
      slice_1 = block_sum[i*AW+8+:8] * mant;
      slice_0 = block_sum[i*AW+:8] * mant;
      part_next[i*PART_W+:PART_W] = {slice_top, slice_1, slice_2, slice_0};
      shift_a_next[i*SHW+:SHW] = {1'b0, level_now[i][LW-1:3]} + 6'd8;
      round_pos = {1'b0, level_now[i][LW-1:3]} + 6'd7;
      round_next[i*ROUND_W+:ROUND_W] = {6'd1 << round_pos[5:3], 8'd1 << round_pos[2:0]};

      row_b = part_reg[i*PART_W+ROW_A_W+:ROW_B_W];
      product_rows[(4*i)*PW+:PW] = {{(PW - ROW_A_W) {1'b0}}, part_reg[i*PART_W+:ROW_A_W]};
      product_rows[(4*i+1)*PW+:PW] = {row_b, 8'd0};
      for (b = 0; b < PW; b = b + 1) begin
        product_rows[(4*i+2)*PW+b] = round_reg[i*ROUND_W+8+b/8] & round_reg[i*ROUND_W+b%8];
      end
      product_rows[(4*i+3)*PW+:PW] = {PW{1'b0}};

      shifted = $signed(product_reg[i*PW+:PW]) >>> shift_b_reg[i*SHW+:SHW];
      // The accumulators hold 24 bits, so an update beyond +-2^24 saturates them like its clamp
      if (shifted > UPDATE_MAX) begin
        delta_next[i*UW+:UW] = UPDATE_MAX[UW-1:0];
      end else if (shifted < -UPDATE_MAX) begin
        delta_next[i*UW+:UW] = -UPDATE_MAX[UW-1:0];
      end else begin
        delta_next[i*UW+:UW] = shifted[UW-1:0];
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NCOEF; gc = gc + 1) begin : g_product
      tg_mimo_add #(
          .NIN        (4),
          .W          (PW),
          .SELECT     (14),
          .SELECT_HIGH(28)
      ) u_add (
          .in_terms(product_rows[4*gc*PW+:4*PW]),
          .out_sum (product_next[gc*PW+:PW])
      );
    end
  endgenerate

  always @(posedge data_clk) begin
    for (i = 0; i < NCOEF; i = i + 1) begin
      low_sum_reg[i] <= low_sum_next[i];
    end
    sum_q       <= block_sum;
    part_reg    <= part_next;
    shift_a_reg <= shift_a_next;
    round_reg   <= round_next;
    product_reg <= product_next;
    shift_b_reg <= shift_a_reg;
    delta_reg   <= delta_next;
  end

  assign delta = delta_reg;

endmodule
