`include "tg_defs.vh"

// Acquisition and recovery sequencer.
// A cold start resets every adaptive state and then acquires the stages in chain order, each on
// its own lock signal and under its own timeout. Once a lock is lost, we fall back only as far as
// the stage that owns it, and per-row counters of consecutive fallbacks escalate to a cold start
// so that no fallback can repeat forever. Every non-tracking state leaves within its timeout.
module tg_seq (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         cfg_enable,
    input  wire [`TG_SEQ_STATES*16-1:0] cfg_timeouts,
    input  wire [                  3:0] cfg_fallback_limit,
    input  wire                         los,
    input  wire                         gsop_settled,
    input  wire                         tr_lock,
    input  wire                         mimo_lock,
    input  wire                         src_ok,
    input  wire                         coarse_done,
    input  wire                         fine_lock,
    input  wire                         disagree,
    input  wire                         cpr_lock,
    input  wire                         frm_lock,
    input  wire                         frm_conj,
    output wire                         seq_conj,
    output wire                         seq_swap,
    output wire                         tr_restart,
    output wire                         tr_freewheel,
    output wire                         mimo_taps_reset,
    output wire                         mimo_hold,
    output wire                         mimo_center_en,
    output wire                         mimo_y_restart,
    output wire                         mimo_mucma_en,
    output wire                         src_restart,
    output wire                         foe_coarse_run,
    output wire                         foe_fine_en,
    output wire                         foe_freq_hold,
    output wire                         cpr_restart,
    output wire                         frm_hunt_en,
    output wire                         out_enable,
    output wire                         lock_down,
    output wire [        `TG_SEQ_W-1:0] state,
    output wire                         state_change,
    output wire                         timeout
);

  localparam STATE_W = `TG_SEQ_W;
  localparam TIMEOUT_W = 16;
  localparam PRESCALE_W = 6;
  localparam COUNT_W = 5;

  localparam [STATE_W-1:0] IDLE = `TG_SEQ_IDLE;
  localparam [STATE_W-1:0] COLD = `TG_SEQ_COLD;
  localparam [STATE_W-1:0] SETTLE = `TG_SEQ_SETTLE;
  localparam [STATE_W-1:0] TIMING = `TG_SEQ_TIMING;
  localparam [STATE_W-1:0] EQUALIZE = `TG_SEQ_EQUALIZE;
  localparam [STATE_W-1:0] SOURCE = `TG_SEQ_SOURCE;
  localparam [STATE_W-1:0] COARSE = `TG_SEQ_COARSE;
  localparam [STATE_W-1:0] FINE = `TG_SEQ_FINE;
  localparam [STATE_W-1:0] PHASE = `TG_SEQ_PHASE;
  localparam [STATE_W-1:0] HUNT = `TG_SEQ_HUNT;
  localparam [STATE_W-1:0] TRACK = `TG_SEQ_TRACK;
  localparam [STATE_W-1:0] HOLDOVER = `TG_SEQ_HOLDOVER;
  localparam [STATE_W-1:0] LOS_HOLD = `TG_SEQ_LOS_HOLD;
  localparam [STATE_W-1:0] Y_RESTART = `TG_SEQ_Y_RESTART;
  localparam [STATE_W-1:0] REHUNT = `TG_SEQ_REHUNT;

  // Fallback rows
  localparam ROW_LOS = 0;
  localparam ROW_TIMING = 1;
  localparam ROW_SOURCE = 2;
  localparam ROW_CARRIER = 3;
  localparam ROW_FRAME = 4;
  localparam ROWS = 5;
  localparam DWELL_W = 8;
  localparam [DWELL_W:0] DWELL = 192;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [PRESCALE_W-1:0] prescale_reg;
  reg [TIMEOUT_W-1:0] units_reg;
  reg [TIMEOUT_W-1:0] limit_reg;
  reg conj_reg;
  reg conj_moved_reg;
  reg conj_move;
  reg equalized_reg;
  reg converged_reg;
  reg fine_on_reg;
  reg coarse_retry_reg;
  reg coarse_retry_next;
  reg mucma_retry_reg;
  reg mucma_retry_next;
  reg [COUNT_W*ROWS-1:0] count_reg;
  reg [COUNT_W*ROWS-1:0] count_next;
  reg state_change_reg;
  reg timeout_reg;
  reg timeout_next;
  reg clear_counts;
  reg [DWELL_W:0] dwell_reg;

  // Timeout of the current state. The table has an entry for every state code, and the unused
  // code reads 0, so no code selects past the end of the configuration.
  wire [TIMEOUT_W-1:0] state_timeout[0:(1<<STATE_W)-1];

  genvar code;
  generate
    for (code = 0; code < (1 << STATE_W); code = code + 1) begin : g_timeout
      if (code < `TG_SEQ_STATES) begin : g_state
        assign state_timeout[code] = cfg_timeouts[code*TIMEOUT_W+:TIMEOUT_W];
      end else begin : g_unused
        assign state_timeout[code] = {TIMEOUT_W{1'b0}};
      end
    end
  endgenerate

  wire [TIMEOUT_W-1:0] field = state_timeout[state_reg];
  wire [TIMEOUT_W-1:0] field_limit = (field == 0) ? {TIMEOUT_W{1'b0}} : field - 1'b1;
  wire time_up = (&prescale_reg) && (units_reg >= limit_reg);
  wire first_unit = (units_reg == 0);
  wire entering = (state_next != state_reg);

  // The limit register lags the state by one cycle. That is harmless because the prescaler is
  // 0 in the first cycle of every state, so time_up cannot fire before the limit has caught up.
  always @(posedge clk) begin
    if (!rst_n) begin
      limit_reg <= {TIMEOUT_W{1'b0}};
    end else begin
      limit_reg <= field_limit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || entering) begin
      prescale_reg <= {PRESCALE_W{1'b0}};
      units_reg    <= {TIMEOUT_W{1'b0}};
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if ((&prescale_reg) && !(&units_reg)) begin
        units_reg <= units_reg + 1'b1;
      end
    end
  end

  // Which locks each state watches
  wire watch_los = (state_reg == TIMING) || (state_reg == EQUALIZE) || (state_reg == SOURCE) ||
      (state_reg == COARSE) || (state_reg == FINE) || (state_reg == PHASE) ||
      (state_reg == HUNT) || (state_reg == TRACK) || (state_reg == REHUNT) ||
      (state_reg == Y_RESTART) || (state_reg == HOLDOVER);
  wire watch_timing = watch_los && (state_reg != TIMING) && (state_reg != HOLDOVER);
  wire watch_mimo = (state_reg == SOURCE) || (state_reg == COARSE) || (state_reg == FINE) ||
      (state_reg == PHASE) || (state_reg == HUNT) || (state_reg == TRACK) ||
      (state_reg == REHUNT);
  wire watch_source = watch_mimo && (state_reg != SOURCE);
  wire watch_disagree = watch_source && (state_reg != COARSE);
  wire watch_fine = watch_disagree && (state_reg != FINE);
  wire watch_phase = watch_fine && (state_reg != PHASE);
  wire watch_frame = (state_reg == TRACK);

  wire [COUNT_W-1:0] row_limit = {1'b0, cfg_fallback_limit};

  wire [COUNT_W-1:0] count_los = count_reg[ROW_LOS*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] count_timing = count_reg[ROW_TIMING*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] count_source = count_reg[ROW_SOURCE*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] count_carrier = count_reg[ROW_CARRIER*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] count_frame = count_reg[ROW_FRAME*COUNT_W+:COUNT_W];

  // Next state
  always @(*) begin
    state_next        = state_reg;
    count_next        = count_reg;
    timeout_next      = 1'b0;
    clear_counts      = 1'b0;
    coarse_retry_next = coarse_retry_reg;
    mucma_retry_next  = mucma_retry_reg;
    conj_move         = 1'b0;

    if (!cfg_enable) begin
      state_next = IDLE;
    end else if (state_reg == IDLE) begin
      state_next = COLD;
    end else if (watch_los && los) begin
      if (count_los >= row_limit) begin
        state_next = COLD;
      end else begin
        state_next = LOS_HOLD;
        count_next[ROW_LOS*COUNT_W+:COUNT_W] = count_los + 1'b1;
      end
    end else if (watch_timing && !tr_lock) begin
      if (count_timing >= row_limit) begin
        state_next = COLD;
      end else begin
        state_next = HOLDOVER;
        count_next[ROW_TIMING*COUNT_W+:COUNT_W] = count_timing + 1'b1;
      end
    end else if (watch_mimo && !mimo_lock) begin
      state_next = COLD;
    end else if (watch_source && !src_ok) begin
      // The use after the last plain one runs again with MUCMA, and the next goes cold
      if (count_source > row_limit) begin
        state_next = COLD;
      end else begin
        state_next = Y_RESTART;
        mucma_retry_next = (count_source == row_limit);
        count_next[ROW_SOURCE*COUNT_W+:COUNT_W] = count_source + 1'b1;
      end
    end else if ((watch_disagree && disagree) || (watch_fine && !fine_lock) ||
                 (watch_phase && !cpr_lock)) begin
      if (count_carrier >= row_limit) begin
        state_next = COLD;
      end else begin
        state_next = (watch_disagree && disagree) || (watch_fine && !fine_lock) ? COARSE : PHASE;
        coarse_retry_next = 1'b1;
        count_next[ROW_CARRIER*COUNT_W+:COUNT_W] = count_carrier + 1'b1;
      end
    end else if (watch_frame && !frm_lock) begin
      if (count_frame >= row_limit) begin
        state_next = COLD;
      end else begin
        state_next = REHUNT;
        count_next[ROW_FRAME*COUNT_W+:COUNT_W] = count_frame + 1'b1;
      end
    end else begin
      case (state_reg)
        COLD: begin
          if (time_up) begin
            state_next = SETTLE;
          end
        end
        SETTLE: begin
          if (gsop_settled && !los) begin
            state_next = TIMING;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        TIMING: begin
          if (tr_lock && dwell_reg == DWELL) begin
            state_next = EQUALIZE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        EQUALIZE: begin
          if (mimo_lock) begin
            state_next = SOURCE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        SOURCE: begin
          // The source monitor needs whole windows to see a loss, so the check passes once
          // the state's time has run out with src_ok still high.
          if (time_up) begin
            state_next = converged_reg ? FINE : COARSE;
          end
        end
        COARSE: begin
          if (coarse_done && foe_coarse_run) begin
            state_next = FINE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        FINE: begin
          if (fine_lock) begin
            state_next = PHASE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        PHASE: begin
          if (cpr_lock) begin
            state_next = HUNT;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        HUNT, REHUNT: begin
          // A frame found conjugated means tg_cdc ran on the wrong sign of the CD. We move the
          // conjugation to tg_ingress and start cold, once until a lock confirms it.
          if (frm_lock && frm_conj && !conj_moved_reg) begin
            state_next = COLD;
            conj_move  = 1'b1;
          end else if (frm_lock) begin
            state_next = TRACK;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        TRACK: begin
          clear_counts = time_up;
        end
        HOLDOVER: begin
          if (tr_lock) begin
            state_next = EQUALIZE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        LOS_HOLD: begin
          if (!los) begin
            state_next = TIMING;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        Y_RESTART: begin
          if (!first_unit && mimo_lock) begin
            state_next = SOURCE;
          end else if (time_up) begin
            state_next   = COLD;
            timeout_next = 1'b1;
          end
        end
        default: begin
          state_next = COLD;
        end
      endcase
    end

    if (state_next == COLD || state_next == IDLE || clear_counts) begin
      count_next = {(COUNT_W * ROWS) {1'b0}};
    end
    if (state_next != COARSE) begin
      coarse_retry_next = 1'b0;
    end
    if (state_next != Y_RESTART) begin
      mucma_retry_next = 1'b0;
    end
  end

  // Timing dwell
  // TIMING passes only after tr_lock has stood for DWELL cycles. tg_tr declares its lock
  // while its frequency still pulls in after a coarse word load, and an equalizer that adapts
  // across that pull-in locks on a drifting sampling phase and loses the lock in SOURCE.
  always @(posedge clk) begin
    if (!rst_n || state_reg != TIMING || !tr_lock) begin
      dwell_reg <= {(DWELL_W + 1) {1'b0}};
    end else if (dwell_reg != DWELL) begin
      dwell_reg <= dwell_reg + 1'b1;
    end
  end

  // State and hypotheses
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= IDLE;
      conj_reg         <= 1'b0;
      conj_moved_reg   <= 1'b0;
      equalized_reg    <= 1'b0;
      converged_reg    <= 1'b0;
      fine_on_reg      <= 1'b0;
      coarse_retry_reg <= 1'b0;
      mucma_retry_reg  <= 1'b0;
      count_reg        <= {(COUNT_W * ROWS) {1'b0}};
      state_change_reg <= 1'b0;
      timeout_reg      <= 1'b0;
    end else begin
      state_reg        <= state_next;
      coarse_retry_reg <= coarse_retry_next;
      mucma_retry_reg  <= mucma_retry_next;
      count_reg        <= count_next;
      state_change_reg <= entering;
      timeout_reg      <= timeout_next;

      // Conjugation hypothesis
      // A cold start keeps the conjugation once the equalizer has held its lock through SOURCE,
      // because with the other sign tg_cdc would leave twice the CD in the signal.
      if (state_next == IDLE) begin
        conj_reg <= 1'b0;
      end else if (state_next == COLD && state_reg != COLD && state_reg != IDLE &&
                   (conj_move || !equalized_reg)) begin
        conj_reg <= ~conj_reg;
      end

      if (state_next == IDLE) begin
        conj_moved_reg <= 1'b0;
      end else if (conj_move) begin
        conj_moved_reg <= 1'b1;
      end else if (entering && state_next == TRACK && !frm_conj) begin
        conj_moved_reg <= 1'b0;
      end

      if (state_next == IDLE || state_next == COLD) begin
        equalized_reg <= 1'b0;
      end else if (state_next == COARSE || state_next == FINE) begin
        equalized_reg <= 1'b1;
      end

      if (state_next == IDLE || state_next == COLD) begin
        converged_reg <= 1'b0;
      end else if (state_next == TRACK) begin
        converged_reg <= 1'b1;
      end

      if (state_next == IDLE || state_next == COLD || state_next == COARSE) begin
        fine_on_reg <= 1'b0;
      end else if (state_next == FINE) begin
        fine_on_reg <= 1'b1;
      end
    end
  end

  // Commands
  wire in_reset = (state_reg == IDLE) || (state_reg == COLD) || (state_reg == SETTLE);
  wire in_hold = (state_reg == HOLDOVER) || (state_reg == LOS_HOLD);
  wire warm_front = converged_reg &&
      ((state_reg == TIMING) || (state_reg == EQUALIZE) || (state_reg == SOURCE));
  wire first_acquire = (state_reg == EQUALIZE) && !converged_reg;
  wire y_reload = (state_reg == Y_RESTART) && first_unit;

  assign seq_conj = conj_reg;
  assign seq_swap = 1'b0;
  assign tr_restart = in_reset;
  // HOLDOVER leaves tg_tr's lock metric running, because tg_tr holds it under freewheel and the
  // lock could then never return there. tg_tr freezes its own integrator after a timing loss.
  assign tr_freewheel = (state_reg == LOS_HOLD);
  assign mimo_taps_reset = in_reset;
  assign mimo_hold = (state_reg == TIMING) || (state_reg == REHUNT) || in_hold;
  assign mimo_center_en = first_acquire;
  assign mimo_y_restart = y_reload;
  assign mimo_mucma_en = first_acquire || ((state_reg == Y_RESTART) && mucma_retry_reg);
  assign src_restart = in_reset || y_reload;
  assign foe_coarse_run = !in_reset && !((state_reg == COARSE) && coarse_retry_reg && first_unit);
  assign foe_fine_en = fine_on_reg;
  assign foe_freq_hold = in_hold || warm_front;
  assign cpr_restart = in_reset;
  assign frm_hunt_en     = (state_reg == HUNT) || (state_reg == TRACK) || (state_reg == REHUNT) ||
      (converged_reg && !in_reset);

  // Output gating follows the lock inputs in the same cycle, so a lock that drops in TRACK
  // closes the output one cycle before the state moves. tg_foe's lock comes from its register
  // ungated, and fine_on_reg, which drives foe_fine_en, gates it here, so the gate's path starts
  // at a register in either unit. The states that watch fine_lock all have fine_on_reg set.
  wire fine_locked = fine_lock && fine_on_reg;
  wire all_locked = !los && tr_lock && mimo_lock && src_ok && fine_locked && cpr_lock && frm_lock;

  assign out_enable   = (state_reg == TRACK) && all_locked;
  assign lock_down    = !out_enable;

  assign state        = state_reg;
  assign state_change = state_change_reg;
  assign timeout      = timeout_reg;

endmodule
