// Progress and conjugation properties of tg_seq for the formal run, bound into the sequencer
`include "tg_defs.vh"

module tg_seq_props (
    input wire                         clk,
    input wire                         rst_n,
    input wire [`TG_SEQ_STATES*16-1:0] cfg_timeouts,
    input wire [                  3:0] cfg_fallback_limit,
    input wire [        `TG_SEQ_W-1:0] state_reg,
    input wire [                  5:0] prescale_reg,
    input wire [                 15:0] units_reg,
    input wire [                 15:0] limit_reg,
    input wire                         state_change_reg,
    input wire [                 24:0] count_reg,
    input wire [        `TG_SEQ_W-1:0] state_next,
    input wire                         frm_conj,
    input wire                         conj_moved_reg
);

  localparam COUNT_W = 5;
  localparam HOP_W = 12;
  localparam RANKS = 9;

  wire [16*16-1:0] timeouts_padded = {16'd0, cfg_timeouts};
  wire [15:0] field = timeouts_padded[state_reg*16+:16];
  wire [15:0] field_eff = (field == 16'd0) ? 16'd1 : field;
  wire [COUNT_W-1:0] limit = {1'b0, cfg_fallback_limit};
  wire [15:0] field_limit = field_eff - 1'b1;
  wire timed = (state_reg != `TG_SEQ_IDLE) && (state_reg != `TG_SEQ_TRACK);

  // Progress measure
  // Every move that is not a fallback raises the rank, and every fallback spends one use of
  // its row, worth more than the whole rank range. So potential plus hops never grows.
  wire [3:0] rank =
      (state_reg == `TG_SEQ_SETTLE || state_reg == `TG_SEQ_LOS_HOLD) ? 4'd1 :
      (state_reg == `TG_SEQ_TIMING || state_reg == `TG_SEQ_HOLDOVER) ? 4'd2 :
      (state_reg == `TG_SEQ_EQUALIZE || state_reg == `TG_SEQ_Y_RESTART) ? 4'd3 :
      (state_reg == `TG_SEQ_SOURCE) ? 4'd4 :
      (state_reg == `TG_SEQ_COARSE) ? 4'd5 :
      (state_reg == `TG_SEQ_FINE) ? 4'd6 :
      (state_reg == `TG_SEQ_PHASE) ? 4'd7 : 4'd8;

  wire [HOP_W-1:0] uses_left = HOP_W'(limit - count_reg[0+:COUNT_W]) +
      HOP_W'(limit - count_reg[5+:COUNT_W]) + HOP_W'(limit + 1'b1 - count_reg[10+:COUNT_W]) +
      HOP_W'(limit - count_reg[15+:COUNT_W]) + HOP_W'(limit - count_reg[20+:COUNT_W]);
  wire [HOP_W-1:0] potential = HOP_W'(RANKS) * uses_left + HOP_W'(RANKS - rank);
  wire [HOP_W-1:0] potential_max = HOP_W'(RANKS) * (HOP_W'(5) * HOP_W'(limit) + 1'b1) +
      HOP_W'(RANKS);
  wire [HOP_W-1:0] hop_bound = HOP_W'(45) * HOP_W'(limit) + HOP_W'(17);

  // States entered since TRACK, COLD or IDLE, counted as the bound checker does
  wire anchor = (state_reg == `TG_SEQ_TRACK) || (state_reg == `TG_SEQ_COLD) ||
      (state_reg == `TG_SEQ_IDLE);
  reg [HOP_W-1:0] hops_reg = {HOP_W{1'b0}};
  wire [HOP_W-1:0] measure = hops_reg + HOP_W'(state_change_reg) + potential;

  always @(posedge clk) begin
    if (!rst_n || anchor) begin
      hops_reg <= {HOP_W{1'b0}};
    end else if (state_change_reg && hops_reg != {HOP_W{1'b1}}) begin
      hops_reg <= hops_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_state_legal : assert (state_reg < `TG_SEQ_STATES);
      a_state_time : assert (!timed || units_reg < field_eff);
      a_limit_tracks :
      assert (state_reg == `TG_SEQ_IDLE || state_change_reg || limit_reg == field_limit);
      a_timer_starts : assert (!state_change_reg || (prescale_reg == 0 && units_reg == 0));
      a_count_los : assert (count_reg[0+:COUNT_W] <= limit);
      a_count_timing : assert (count_reg[5+:COUNT_W] <= limit);
      a_count_source : assert (count_reg[10+:COUNT_W] <= limit + 1'b1);
      a_count_carrier : assert (count_reg[15+:COUNT_W] <= limit);
      a_count_frame : assert (count_reg[20+:COUNT_W] <= limit);
      a_progress_measure :
      assert (anchor || measure <= potential_max);
      a_progress_hops : assert (hops_reg <= hop_bound);
      a_conj_track :
      assert (state_next != `TG_SEQ_TRACK || state_reg == `TG_SEQ_TRACK || !frm_conj ||
              conj_moved_reg);
    end
  end

endmodule

bind tg_seq tg_seq_props u_tg_seq_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timeouts      (cfg_timeouts),
    .cfg_fallback_limit(cfg_fallback_limit),
    .state_reg         (state_reg),
    .prescale_reg      (prescale_reg),
    .units_reg         (units_reg),
    .limit_reg         (limit_reg),
    .state_change_reg  (state_change_reg),
    .count_reg         (count_reg),
    .state_next        (state_next),
    .frm_conj          (frm_conj),
    .conj_moved_reg    (conj_moved_reg)
);
