`include "tg_defs.vh"

// Quadrant correction on aligned blocks. Each block is held for four steps, so the known lane-0
// symbols of the block before it, its own and the four after it are all at hand. A data block
// leaves rotated by its own offset and is clean only when the offsets from the block before it
// to the third one after it agree. The pairs of
// neighboring offsets over the last eight blocks show whether the frame is still aligned, and
// most of them differing in both polarizations drops the lock, as do pilots found one lane off.
module tg_frm_pilot #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           step,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] al_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] al_y_data,
    input  wire                           al_suspect,
    input  wire                           al_locked,
    input  wire [                    5:0] al_index,
    output wire                           out_valid,
    output wire                           out_suspect,
    output wire                           out_header,
    output wire                           out_last,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire [     `TG_NSYM(NS)*2-1:0] out_x_ref,
    output wire [     `TG_NSYM(NS)*2-1:0] out_y_ref,
    output wire                           slip,
    output wire                           misaligned
);

  localparam NSYM = `TG_NSYM(NS);
  localparam DATA_W = NSYM * `TG_CW;
  localparam HALF_W = `TG_CW / 2;

  wire [NSYM*2-1:0] header_x;
  wire [NSYM*2-1:0] header_y;
  wire [`TG_BLOCKS*2-3:0] pilots_x;
  wire [`TG_BLOCKS*2-3:0] pilots_y;

  tg_frm_lfsr #(
      .NS  (NS),
      .SEED(`TG_LFSR_SEED_X)
  ) u_lfsr_x (
      .header_bits(header_x),
      .pilot_bits (pilots_x)
  );

  tg_frm_lfsr #(
      .NS  (NS),
      .SEED(`TG_LFSR_SEED_Y)
  ) u_lfsr_y (
      .header_bits(header_y),
      .pilot_bits (pilots_y)
  );

  // The quadrant needs the two sign bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function [1:0] quadrant;
    input [`TG_CW-1:0] symbol;
    begin
      quadrant = {symbol[`TG_CW-1], symbol[`TG_CW-1] ^ symbol[`TG_DW-1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [1:0] known_quadrant;
    input [1:0] bits;
    begin
      known_quadrant = {bits[1], bits[1] ^ bits[0]};
    end
  endfunction

  function [HALF_W-1:0] negate;
    input [HALF_W-1:0] value;
    begin
      if (value == {1'b1, {(HALF_W - 1) {1'b0}}}) begin
        negate = {1'b0, {(HALF_W - 1) {1'b1}}};
      end else begin
        negate = -value;
      end
    end
  endfunction

  // r * j^(-turns)
  function [`TG_CW-1:0] rotate;
    input [`TG_CW-1:0] symbol;
    input [1:0] turns;
    reg [HALF_W-1:0] re;
    reg [HALF_W-1:0] im;
    begin
      re = symbol[HALF_W-1:0];
      im = symbol[`TG_CW-1:HALF_W];
      case (turns)
        2'd0: rotate = {im, re};
        2'd1: rotate = {negate(re), im};
        2'd2: rotate = {negate(im), negate(re)};
        default: rotate = {re, negate(im)};
      endcase
    end
  endfunction

  // Known lane-0 symbol and quadrant offset of the arriving block. The table holds all 64
  // blocks, the header first, so that every 6-bit index is in range.
  wire [`TG_BLOCKS*2-1:0] lane0_x = {pilots_x, header_x[1:0]};
  wire [`TG_BLOCKS*2-1:0] lane0_y = {pilots_y, header_y[1:0]};
  wire [1:0] al_ref_x = lane0_x[{al_index, 1'b0}+:2];
  wire [1:0] al_ref_y = lane0_y[{al_index, 1'b0}+:2];
  wire [1:0] al_turns_x = quadrant(al_x_data[`TG_CW-1:0]) - known_quadrant(al_ref_x);
  wire [1:0] al_turns_y = quadrant(al_y_data[`TG_CW-1:0]) - known_quadrant(al_ref_y);

  // Held blocks. Stage 0 is the block aligned one step before the arriving one and stage
  // HOLD-1 the one that leaves, so the offsets of the four blocks after it are at hand.
  localparam HOLD = 4;
  localparam WINDOW = 8;

  reg [DATA_W-1:0] stage_x_reg[0:HOLD-1];
  reg [DATA_W-1:0] stage_y_reg[0:HOLD-1];
  reg [1:0] stage_turns_x_reg[0:HOLD-1];
  reg [1:0] stage_turns_y_reg[0:HOLD-1];
  reg [1:0] stage_ref_x_reg[0:HOLD-1];
  reg [1:0] stage_ref_y_reg[0:HOLD-1];
  reg [HOLD-1:0] stage_suspect_reg;
  reg [HOLD-1:0] stage_locked_reg;
  reg [5:0] stage_index_reg[0:HOLD-1];

  reg [1:0] last_turns_x_reg;
  reg [1:0] last_turns_y_reg;
  reg [1:0] late_x_reg;
  reg [1:0] late_y_reg;
  reg [1:0] early_x_reg;
  reg [1:0] early_y_reg;
  reg started_reg;
  integer stage;

  // Offsets of the known symbol taken one symbol late (lane 1) and one symbol early (the last
  // lane of the block before). Under an alignment one symbol off, one of these holds the pilots.
  localparam LAST_LANE = (NSYM - 1) * `TG_CW;
  wire [1:0] al_late_x = quadrant(al_x_data[`TG_CW+:`TG_CW]) - known_quadrant(al_ref_x);
  wire [1:0] al_late_y = quadrant(al_y_data[`TG_CW+:`TG_CW]) - known_quadrant(al_ref_y);
  wire [1:0] al_early_x = quadrant(stage_x_reg[0][LAST_LANE+:`TG_CW]) - known_quadrant(al_ref_x);
  wire [1:0] al_early_y = quadrant(stage_y_reg[0][LAST_LANE+:`TG_CW]) - known_quadrant(al_ref_y);

  // Offsets around the leaving block b: a before it, c to f after it
  wire [1:0] a_x = last_turns_x_reg;
  wire [1:0] b_x = stage_turns_x_reg[3];
  wire [1:0] c_x = stage_turns_x_reg[2];
  wire [1:0] d_x = stage_turns_x_reg[1];
  wire [1:0] e_x = stage_turns_x_reg[0];
  wire [1:0] f_x = al_turns_x;
  wire [1:0] a_y = last_turns_y_reg;
  wire [1:0] b_y = stage_turns_y_reg[3];
  wire [1:0] c_y = stage_turns_y_reg[2];
  wire [1:0] d_y = stage_turns_y_reg[1];
  wire [1:0] e_y = stage_turns_y_reg[0];
  wire [1:0] f_y = al_turns_y;

  // changes among the four offsets after the block
  wire moved_x = (c_x != d_x) || (d_x != e_x) || (e_x != f_x);
  wire moved_y = (c_y != d_y) || (d_y != e_y) || (e_y != f_y);

  // Quadrant evidence of the leaving block, per polarization. The phase estimator can spread a
  // slip over its whole window, and at small NS the data can turn two blocks ahead of the first
  // pilot that shows it, so a block is trusted only with no change up to the third pilot after it.
  wire clean_x = (a_x == b_x) && (b_x == c_x) && (c_x == d_x) && (d_x == e_x);
  wire clean_y = (a_y == b_y) && (b_y == c_y) && (c_y == d_y) && (d_y == e_y);
  wire change_x = (a_x == b_x) && (b_x != c_x) && (c_x == d_x);
  wire change_y = (a_y == b_y) && (b_y != c_y) && (c_y == d_y);

  // Alignment check on the last WINDOW pairs of neighboring offsets, the newest pair (e, f).
  // A pair counts only when both blocks were aligned under the present lock, so a new lock
  // starts with no agreement.
  wire pair_valid = al_locked && stage_locked_reg[0];
  reg [WINDOW-2:0] agree_x_reg;
  reg [WINDOW-2:0] agree_y_reg;
  reg [WINDOW-2:0] differ_x_reg;
  reg [WINDOW-2:0] differ_y_reg;
  wire [WINDOW-1:0] agree_x = {agree_x_reg, pair_valid && (e_x == f_x)};
  wire [WINDOW-1:0] agree_y = {agree_y_reg, pair_valid && (e_y == f_y)};
  wire [WINDOW-1:0] differ_x = {differ_x_reg, pair_valid && (e_x != f_x)};
  wire [WINDOW-1:0] differ_y = {differ_y_reg, pair_valid && (e_y != f_y)};

  function [3:0] ones;
    input [WINDOW-1:0] bits;
    integer i;
    begin
      ones = 4'd0;
      for (i = 0; i < WINDOW; i = i + 1) begin
        ones = ones + {3'd0, bits[i]};
      end
    end
  endfunction

  // The same agreement one symbol late and one symbol early
  reg [WINDOW-2:0] agree_late_x_reg;
  reg [WINDOW-2:0] agree_late_y_reg;
  reg [WINDOW-2:0] agree_early_x_reg;
  reg [WINDOW-2:0] agree_early_y_reg;
  wire [WINDOW-1:0] agree_late_x = {agree_late_x_reg, pair_valid && (late_x_reg == al_late_x)};
  wire [WINDOW-1:0] agree_late_y = {agree_late_y_reg, pair_valid && (late_y_reg == al_late_y)};
  wire [WINDOW-1:0] agree_early_x = {agree_early_x_reg, pair_valid && (early_x_reg == al_early_x)};
  wire [WINDOW-1:0] agree_early_y = {agree_early_y_reg, pair_valid && (early_y_reg == al_early_y)};

  wire [3:0] agree_count_x = ones(agree_x);
  wire [3:0] agree_count_y = ones(agree_y);
  wire [3:0] late_count_x = ones(agree_late_x);
  wire [3:0] late_count_y = ones(agree_late_y);
  wire [3:0] early_count_x = ones(agree_early_x);
  wire [3:0] early_count_y = ones(agree_early_y);

  // Short of full agreement, lane 0 is not trusted while a neighbor agrees in full, because it
  // may then hold data that happen to repeat while the pilots sit next to it
  wire neighbor_full_x = (late_count_x == 4'd8) || (early_count_x == 4'd8);
  wire neighbor_full_y = (late_count_y == 4'd8) || (early_count_y == 4'd8);
  wire trusted_x = (agree_count_x == 4'd8) || ((agree_count_x >= 4'd6) && !neighbor_full_x);
  wire trusted_y = (agree_count_y == 4'd8) || ((agree_count_y >= 4'd6) && !neighbor_full_y);
  wire trusted = trusted_x && trusted_y;

  // Pilots found whole one symbol off while lane 0 mostly differs show a lock one symbol off
  wire shifted_x = (ones(differ_x) >= 4'd6) && neighbor_full_x;
  wire shifted_y = (ones(differ_y) >= 4'd6) && neighbor_full_y;

  // A source loss moves one polarization alone and is tg_srcmon's to handle
  assign misaligned = al_locked && (((ones(differ_x) >= 4'd6) && (ones(differ_y) >= 4'd6)) || shifted_x || shifted_y);

  always @(posedge clk) begin
    if (!rst_n || !al_locked) begin
      agree_x_reg       <= {(WINDOW - 1) {1'b0}};
      agree_y_reg       <= {(WINDOW - 1) {1'b0}};
      differ_x_reg      <= {(WINDOW - 1) {1'b0}};
      differ_y_reg      <= {(WINDOW - 1) {1'b0}};
      agree_late_x_reg  <= {(WINDOW - 1) {1'b0}};
      agree_late_y_reg  <= {(WINDOW - 1) {1'b0}};
      agree_early_x_reg <= {(WINDOW - 1) {1'b0}};
      agree_early_y_reg <= {(WINDOW - 1) {1'b0}};
    end else if (step) begin
      agree_x_reg       <= agree_x[WINDOW-2:0];
      agree_y_reg       <= agree_y[WINDOW-2:0];
      differ_x_reg      <= differ_x[WINDOW-2:0];
      differ_y_reg      <= differ_y[WINDOW-2:0];
      agree_late_x_reg  <= agree_late_x[WINDOW-2:0];
      agree_late_y_reg  <= agree_late_y[WINDOW-2:0];
      agree_early_x_reg <= agree_early_x[WINDOW-2:0];
      agree_early_y_reg <= agree_early_y[WINDOW-2:0];
    end
  end

  wire hold_header = (stage_index_reg[3] == 6'd0);
  wire flag_now = !hold_header && !(clean_x && clean_y && !(moved_x && moved_y) && trusted);
  wire slip_now = !hold_header && (change_x || change_y);
  wire send = (&stage_locked_reg) && al_locked && (started_reg || hold_header);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_locked_reg <= {HOLD{1'b0}};
      started_reg      <= 1'b0;
    end else if (step) begin
      stage_locked_reg <= {stage_locked_reg[HOLD-2:0], al_locked};
      started_reg      <= send;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      stage_x_reg[0]       <= al_x_data;
      stage_y_reg[0]       <= al_y_data;
      stage_turns_x_reg[0] <= al_turns_x;
      stage_turns_y_reg[0] <= al_turns_y;
      stage_ref_x_reg[0]   <= al_ref_x;
      stage_ref_y_reg[0]   <= al_ref_y;
      stage_index_reg[0]   <= al_index;
      for (stage = 1; stage < HOLD; stage = stage + 1) begin
        stage_x_reg[stage]       <= stage_x_reg[stage-1];
        stage_y_reg[stage]       <= stage_y_reg[stage-1];
        stage_turns_x_reg[stage] <= stage_turns_x_reg[stage-1];
        stage_turns_y_reg[stage] <= stage_turns_y_reg[stage-1];
        stage_ref_x_reg[stage]   <= stage_ref_x_reg[stage-1];
        stage_ref_y_reg[stage]   <= stage_ref_y_reg[stage-1];
        stage_index_reg[stage]   <= stage_index_reg[stage-1];
      end
      stage_suspect_reg <= {stage_suspect_reg[HOLD-2:0], al_suspect};
      last_turns_x_reg  <= b_x;
      last_turns_y_reg  <= b_y;
      late_x_reg        <= al_late_x;
      late_y_reg        <= al_late_y;
      early_x_reg       <= al_early_x;
      early_y_reg       <= al_early_y;
    end
  end

  // Pilot reference for the error count. Where the neighbors a and c agree, the pilot is
  // expected a - b quarter turns from its known symbol after the block's rotation by b.
  wire [1:0] expect_turns_x = (a_x == c_x) ? a_x - b_x : 2'd0;
  wire [1:0] expect_turns_y = (a_y == c_y) ? a_y - b_y : 2'd0;
  wire [1:0] pilot_quadrant_x = known_quadrant(stage_ref_x_reg[3]) + expect_turns_x;
  wire [1:0] pilot_quadrant_y = known_quadrant(stage_ref_y_reg[3]) + expect_turns_y;
  wire [1:0] pilot_bits_x = {pilot_quadrant_x[1], pilot_quadrant_x[1] ^ pilot_quadrant_x[0]};
  wire [1:0] pilot_bits_y = {pilot_quadrant_y[1], pilot_quadrant_y[1] ^ pilot_quadrant_y[0]};

  // Rotation and output
  reg [DATA_W-1:0] rotated_x;
  reg [DATA_W-1:0] rotated_y;
  integer lane;

  always @* begin
    for (lane = 0; lane < NSYM; lane = lane + 1) begin
      rotated_x[lane*`TG_CW+:`TG_CW] = rotate(stage_x_reg[3][lane*`TG_CW+:`TG_CW], b_x);
      rotated_y[lane*`TG_CW+:`TG_CW] = rotate(stage_y_reg[3][lane*`TG_CW+:`TG_CW], b_y);
    end
  end

  wire [NSYM*2-1:0] ref_x = hold_header ? header_x : {{(NSYM * 2 - 2) {1'b0}}, pilot_bits_x};
  wire [NSYM*2-1:0] ref_y = hold_header ? header_y : {{(NSYM * 2 - 2) {1'b0}}, pilot_bits_y};

  reg out_valid_reg;
  reg slip_reg;
  reg out_suspect_reg;
  reg out_header_reg;
  reg out_last_reg;
  reg [DATA_W-1:0] out_x_reg;
  reg [DATA_W-1:0] out_y_reg;
  reg [NSYM*2-1:0] out_x_ref_reg;
  reg [NSYM*2-1:0] out_y_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      slip_reg      <= 1'b0;
    end else begin
      out_valid_reg <= step && send;
      slip_reg      <= step && send && slip_now;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      out_suspect_reg <= stage_suspect_reg[3] || flag_now;
      out_header_reg  <= hold_header;
      out_last_reg    <= (stage_index_reg[3] == 6'd63);
      out_x_reg       <= rotated_x;
      out_y_reg       <= rotated_y;
      out_x_ref_reg   <= ref_x;
      out_y_ref_reg   <= ref_y;
    end
  end

  assign out_valid   = out_valid_reg;
  assign out_suspect = out_suspect_reg;
  assign out_header  = out_header_reg;
  assign out_last    = out_last_reg;
  assign out_x_data  = out_x_reg;
  assign out_y_data  = out_y_reg;
  assign out_x_ref   = out_x_ref_reg;
  assign out_y_ref   = out_y_ref_reg;
  assign slip        = slip_reg;

endmodule
