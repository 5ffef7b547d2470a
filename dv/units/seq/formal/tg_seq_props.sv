// Bounded-progress properties of tg_seq for the formal run, bound into the sequencer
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
    input wire [                 24:0] count_reg
);

  localparam COUNT_W = 5;

  wire [16*16-1:0] timeouts_padded = {16'd0, cfg_timeouts};
  wire [15:0] field = timeouts_padded[state_reg*16+:16];
  wire [15:0] field_eff = (field == 16'd0) ? 16'd1 : field;
  wire [COUNT_W-1:0] limit = {1'b0, cfg_fallback_limit};
  wire [15:0] field_limit = field_eff - 1'b1;
  wire timed = (state_reg != `TG_SEQ_IDLE) && (state_reg != `TG_SEQ_TRACK);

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
    .count_reg         (count_reg)
);
