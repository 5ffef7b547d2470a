`include "tg_defs.vh"

// 2x2 adaptive equalizer with four 15-tap T/2 complex FIRs. The datapath advances one step per
// valid input vector on a gated clock, so the output sequence and the CMA/RDE update loop do not
// depend on bubbles. Gradients from every fourth symbol lane are summed over blocks of four
// vectors (sixteen at NS = 8, eight at NS = 16) and added to the taps 17 vectors after the last
// block (19 with per-tap steps). Until its first lock after a restart it adapts with CMA and the
// geared fixed step in both formats, the step in 16QAM until the gear has run down after that
// lock, and when the lock does not come within its window it restarts from the next of three
// center starts. It keeps a smoothed error power for its lock,
// the tap centroid for tg_tr, and the centering, Y restart and MUCMA controls of tg_seq.
module tg_mimo #(
    parameter NS = 128
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  in_valid,
    input  wire                                  in_suspect,
    input  wire        [          NS*`TG_CW-1:0] in_x_data,
    input  wire        [          NS*`TG_CW-1:0] in_y_data,
    input  wire                                  cfg_mode,
    input  wire        [                    4:0] cfg_mu_shift,
    input  wire        [                   15:0] cfg_cma_r2,
    input  wire        [                   47:0] cfg_rde_r2,
    input  wire        [                    4:0] cfg_step_min,
    input  wire        [                    4:0] cfg_step_max,
    input  wire        [                    7:0] cfg_center_thresh,
    input  wire        [                    7:0] cfg_mucma_gamma,
    input  wire        [                   15:0] cfg_lock_thresh,
    input  wire                                  seq_taps_reset,
    input  wire                                  seq_hold,
    input  wire                                  seq_center_en,
    input  wire                                  seq_y_restart,
    input  wire                                  seq_mucma_en,
    input  wire        [  `TG_SRC_LAGS*2*16-1:0] mucma_corr,
    output wire                                  out_valid,
    output wire                                  out_suspect,
    output wire        [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire        [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                                  mimo_lock,
    output wire signed [                    7:0] mimo_centroid,
    output wire                                  tap_saturated
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam TAIL = 7;
  localparam HEAD = 6;
  localparam WIN = NS + TAIL + HEAD;
  localparam NCOEF = 4 * `TG_NTAP * 2;
  localparam POWER_SHIFT = $clog2(NSYM / 2) + 4;
  // Blocks per update: four, or more at small NS, so that every update holds at least 16 gradient
  // symbols per polarization and the per-tap sign test sees the mean gradient above its noise
  localparam UPDATE_BLOCKS = (NSYM >= 16) ? 4 : 64 / NSYM;
  localparam UPDATE_LOG2 = $clog2(UPDATE_BLOCKS);
  localparam CW_RESTART = $clog2(3 * UPDATE_BLOCKS + 17);
  localparam integer LOCK_FIRST = 20;
  localparam integer STEP_FIRST = 2 * UPDATE_BLOCKS + 16;
  localparam integer UPDATE_FIRST = 2 * UPDATE_BLOCKS + 17;
  localparam integer UPDATE_STEP_FIRST = 2 * UPDATE_BLOCKS + 19;
  localparam integer COUNT_LAST = 3 * UPDATE_BLOCKS + 16;
  localparam integer FIXED_PHASE = 1;
  localparam integer STEP_PHASE = 3;
  localparam [CW_RESTART-1:0] COUNT_LOCK = LOCK_FIRST[CW_RESTART-1:0];
  localparam [CW_RESTART-1:0] COUNT_STEP = STEP_FIRST[CW_RESTART-1:0];
  localparam [CW_RESTART-1:0] COUNT_UPDATE = UPDATE_FIRST[CW_RESTART-1:0];
  localparam [CW_RESTART-1:0] COUNT_UPDATE_STEP = UPDATE_STEP_FIRST[CW_RESTART-1:0];
  localparam [CW_RESTART-1:0] COUNT_TOP = COUNT_LAST[CW_RESTART-1:0];
  localparam [UPDATE_LOG2-1:0] PHASE_FIXED = FIXED_PHASE[UPDATE_LOG2-1:0];
  localparam [UPDATE_LOG2-1:0] PHASE_STEP = STEP_PHASE[UPDATE_LOG2-1:0];
  localparam LOCK_AVG_SHIFT = 9 - $clog2(NSYM / 2);
  localparam MW = 16 + LOCK_AVG_SHIFT;
  localparam SAT_GROUPS = NCOEF >> 3;


  // Registered valid and commands
  reg                   valid_q;
  reg                   taps_reset_q;
  reg                   hold_q;
  reg                   center_en_q;
  reg                   y_restart_q;
  reg                   mucma_en_q;
  reg                   out_valid_reg;
  reg  [SAT_GROUPS-1:0] sat_toggle_q;
  wire [SAT_GROUPS-1:0] sat_toggle;

  // Configuration taken with the vector, like the commands
  reg                   mode_q;
  reg  [          15:0] cma_r2_q;
  reg  [          47:0] rde_r2_q;
  reg  [           4:0] step_min_q;
  reg  [           4:0] step_max_q;
  reg                   step_enable_q;
  reg  [           7:0] center_thresh_q;
  reg  [           7:0] gamma_q;
  reg  [          15:0] lock_thresh_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_q         <= 1'b0;
      taps_reset_q    <= 1'b0;
      hold_q          <= 1'b0;
      center_en_q     <= 1'b0;
      y_restart_q     <= 1'b0;
      mucma_en_q      <= 1'b0;
      out_valid_reg   <= 1'b0;
      sat_toggle_q    <= {SAT_GROUPS{1'b0}};
      mode_q          <= 1'b0;
      cma_r2_q        <= 16'd0;
      rde_r2_q        <= 48'd0;
      step_min_q      <= 5'd0;
      step_max_q      <= 5'd0;
      step_enable_q   <= 1'b0;
      center_thresh_q <= 8'd0;
      gamma_q         <= 8'd0;
      lock_thresh_q   <= 16'd0;
    end else begin
      valid_q         <= in_valid;
      taps_reset_q    <= seq_taps_reset;
      hold_q          <= seq_hold;
      center_en_q     <= seq_center_en;
      y_restart_q     <= seq_y_restart;
      mucma_en_q      <= seq_mucma_en;
      out_valid_reg   <= valid_q;
      sat_toggle_q    <= sat_toggle;
      mode_q          <= cfg_mode;
      cma_r2_q        <= cfg_cma_r2;
      rde_r2_q        <= cfg_rde_r2;
      step_min_q      <= cfg_step_min;
      step_max_q      <= cfg_step_max;
      step_enable_q   <= cfg_step_min < cfg_step_max;
      center_thresh_q <= cfg_center_thresh;
      gamma_q         <= cfg_mucma_gamma;
      lock_thresh_q   <= cfg_lock_thresh;
    end
  end

  // Clock gates
  wire in_clk;
  wire data_clk;
  wire ctrl_clk;
  wire ctrl_en = valid_q | !rst_n | taps_reset_q | hold_q | center_en_q | y_restart_q | mucma_en_q;

  tg_clock_gate u_gate_in (
      .clk    (clk),
      .en     (in_valid),
      .test_en(1'b0),
      .gclk   (in_clk)
  );

  tg_clock_gate u_gate_data (
      .clk    (clk),
      .en     (valid_q),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  tg_clock_gate u_gate_ctrl (
      .clk    (clk),
      .en     (ctrl_en),
      .test_en(1'b0),
      .gclk   (ctrl_clk)
  );

  // Input window, three vectors deep
  reg [  NS*CW-1:0] cur_x_reg;
  reg [  NS*CW-1:0] cur_y_reg;
  reg [  NS*CW-1:0] prev_x_reg;
  reg [  NS*CW-1:0] prev_y_reg;
  reg [TAIL*CW-1:0] tail_x_reg;
  reg [TAIL*CW-1:0] tail_y_reg;
  reg [        2:0] suspect_win_reg;

  always @(posedge in_clk) begin
    cur_x_reg       <= in_x_data;
    cur_y_reg       <= in_y_data;
    prev_x_reg      <= cur_x_reg;
    prev_y_reg      <= cur_y_reg;
    tail_x_reg      <= prev_x_reg[(NS-TAIL)*CW+:TAIL*CW];
    tail_y_reg      <= prev_y_reg[(NS-TAIL)*CW+:TAIL*CW];
    suspect_win_reg <= {in_suspect, suspect_win_reg[2:1]};
  end

  wire [WIN*CW-1:0] win_x = {cur_x_reg[HEAD*CW-1:0], prev_x_reg, tail_x_reg};
  wire [WIN*CW-1:0] win_y = {cur_y_reg[HEAD*CW-1:0], prev_y_reg, tail_y_reg};
  wire [WIN*CW-1:0] win_x_next = {
    in_x_data[HEAD*CW-1:0], cur_x_reg, prev_x_reg[(NS-TAIL)*CW+:TAIL*CW]
  };
  wire [WIN*CW-1:0] win_y_next = {
    in_y_data[HEAD*CW-1:0], cur_y_reg, prev_y_reg[(NS-TAIL)*CW+:TAIL*CW]
  };

  // Filters
  wire [NCOEF*`TG_TW-1:0] taps;
  wire [NCOEF*`TG_TW-1:0] taps_next;
  wire [NSYM*CW-1:0] fir_x;
  wire [NSYM*CW-1:0] fir_y;
  wire [NSYM*CW-1:0] fir_grad_x;
  wire [NSYM*CW-1:0] fir_grad_y;

  tg_mimo_fir #(
      .NS(NS)
  ) u_fir (
      .clk       (data_clk),
      .win_clk   (in_clk),
      .tap_clk   (ctrl_clk),
      .win_x_next(win_x_next),
      .win_y_next(win_y_next),
      .taps_next (taps_next),
      .out_x     (fir_x),
      .out_y     (fir_y),
      .grad_x    (fir_grad_x),
      .grad_y    (fir_grad_y)
  );

  // Suspect flag beside the filter pipeline. The output flag sits on the free-running clock and
  // loads on the valid vectors, because behind the datapath clock gate its clock tree alone would
  // use up the output budget.
  reg [3:0] suspect_pipe_reg;
  reg       out_suspect_reg;
  reg       lock_reg;

  always @(posedge data_clk) begin
    suspect_pipe_reg <= {suspect_pipe_reg[2:0], |suspect_win_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_suspect_reg <= 1'b1;
    end else if (valid_q) begin
      out_suspect_reg <= suspect_pipe_reg[3] | !lock_reg;
    end
  end

  // Restart counter. A retry restarts the taps like seq_taps_reset, from the next center start.
  reg [CW_RESTART-1:0] count_reg;
  wire shift_late;
  wire shift_early;
  wire retry;
  wire taps_restart = taps_reset_q | retry;
  wire restart = taps_restart | shift_late | shift_early;
  wire [UPDATE_LOG2-1:0] update_phase = count_reg[UPDATE_LOG2-1:0];
  wire block_first = update_phase == {UPDATE_LOG2{1'b0}};
  wire step_enable = step_enable_q;
  wire step_update = valid_q && !hold_q && count_reg >= COUNT_STEP && block_first;

  // Per-tap steps add two vectors to the update path
  wire apply_fixed = count_reg >= COUNT_UPDATE && update_phase == PHASE_FIXED;
  wire apply_step = count_reg >= COUNT_UPDATE_STEP && update_phase == PHASE_STEP;
  wire apply = valid_q && !hold_q && (step_enable ? apply_step : apply_fixed);

  // Copies of block_first for the block sums. Each follows count_reg, because the single decode of
  // count_reg ahead of every block sum is late.
  (* keep *) reg [NCOEF-1:0] block_first_q;

  always @(posedge ctrl_clk) begin
    if (!rst_n || restart) begin
      block_first_q <= {NCOEF{1'b1}};
    end else if (valid_q) begin
      block_first_q <= {NCOEF{update_phase == {UPDATE_LOG2{1'b1}}}};
    end
  end

  always @(posedge ctrl_clk) begin
    if (!rst_n || restart) begin
      count_reg <= {CW_RESTART{1'b0}};
    end else if (valid_q) begin
      count_reg <= (count_reg == COUNT_TOP) ? COUNT_UPDATE : count_reg + 1'b1;
    end
  end

  // The first lock after a restart of the taps must come within ACQUIRE_WINDOW adapting vectors.
  // An error that only crawls below the threshold later comes from a channel that the taps can
  // merely approximate, such as a wrong ingress conjugation that doubles the CD, or from a start
  // near a saddle of the CMA cost, where both sources reach each output in nearly equal parts.
  // Without that lock the taps restart from the next center start, so that for every
  // polarization state one of the three starts lies well off the saddle. Once the equalizer has
  // locked, later locks after a release are not limited, so warm restarts keep working.
  localparam ACQUIRE_LOG2 = 13;
  localparam [1:0] START_LAST = 2'd2;
  reg  [ACQUIRE_LOG2:0] acquire_count_reg;
  reg                   acquired_reg;
  reg  [           1:0] start_reg;
  wire                  acquire_late = acquire_count_reg[ACQUIRE_LOG2];
  wire                  lock_allowed = acquired_reg || !acquire_late;
  wire [           1:0] start_after = (start_reg == START_LAST) ? 2'd0 : start_reg + 2'd1;
  wire [           1:0] start_next = taps_reset_q ? 2'd0 : start_after;

  assign retry = valid_q && !hold_q && acquire_late && !acquired_reg && !lock_reg && !taps_reset_q;

  always @(posedge ctrl_clk) begin
    if (!rst_n || taps_reset_q) begin
      start_reg <= 2'd0;
    end else if (retry) begin
      start_reg <= start_after;
    end
  end

  // Fixed step: while the equalizer is not locked the exponent is ACQUIRE_GEAR smaller, but not
  // below GEAR_FLOOR unless cfg_mu_shift itself is. The gear spans the log2(NSYM/4) octaves by
  // which the register defaults scale the exponent with NS, so the acquisition step per symbol is
  // 2^-8 at every NS. After mimo_lock rises the gear falls by one every 2^GEAR_FALL_LOG2 valid
  // vectors. Per-tap steps take the geared exponent until the gear first reaches 0 after the lock
  // and their own levels after it.
  localparam integer ACQUIRE_GEAR_I = 4 + $clog2(NSYM / 4);
  localparam [3:0] ACQUIRE_GEAR = ACQUIRE_GEAR_I[3:0];
  localparam GEAR_FALL_LOG2 = 11;
  localparam [5:0] GEAR_FLOOR = 6'd8;
  reg [               3:0] gear_reg;
  reg [               3:0] gear_next;
  reg [GEAR_FALL_LOG2-1:0] gear_count_reg;
  reg [GEAR_FALL_LOG2-1:0] gear_count_next;
  reg [               4:0] geared_shift_q;

  function [4:0] geared;
    input [4:0] shift;
    input [3:0] gear;
    begin
      if ({1'b0, shift} >= GEAR_FLOOR + {2'd0, gear}) begin
        geared = shift - {1'd0, gear};
      end else if ({1'b0, shift} > GEAR_FLOOR) begin
        geared = GEAR_FLOOR[4:0];
      end else begin
        geared = shift;
      end
    end
  endfunction

  always @* begin
    gear_next       = gear_reg;
    gear_count_next = gear_count_reg;
    if (!rst_n || taps_restart) begin
      gear_next       = ACQUIRE_GEAR;
      gear_count_next = {GEAR_FALL_LOG2{1'b0}};
    end else if (valid_q) begin
      if (!lock_reg) begin
        gear_next       = ACQUIRE_GEAR;
        gear_count_next = {GEAR_FALL_LOG2{1'b0}};
      end else if (gear_reg != 4'd0) begin
        gear_count_next = gear_count_reg + 1'b1;
        if (&gear_count_reg) begin
          gear_next = gear_reg - 4'd1;
        end
      end
    end
  end

  always @(posedge ctrl_clk) begin
    gear_reg       <= gear_next;
    gear_count_reg <= gear_count_next;
  end

  // The geared exponent is registered beside cfg_mu_shift, from the values that cfg_mu_shift and
  // the gear take at this edge, so the shifters of the update see a register as before
  always @(posedge clk) begin
    if (!rst_n) begin
      geared_shift_q <= 5'd0;
    end else begin
      geared_shift_q <= geared(cfg_mu_shift, ctrl_en ? gear_next : gear_reg);
    end
  end

  // Settled flag: a lock at which the gear no longer changes the step, or any lock in QPSK. A lock
  // released before that sends 16QAM back to the CMA error, because RDE at the acquisition step
  // from a disturbed start pulls the gain toward the inner ring.
  reg settled_reg;
  wire geared_out = (gear_reg == 4'd0) || ({1'b0, cfg_mu_shift} <= GEAR_FLOOR) ||
      (mode_q == `TG_MODE_QPSK);
  wire acquiring = !acquired_reg || (!settled_reg && !lock_reg);

  always @(posedge ctrl_clk) begin
    if (!rst_n || taps_restart) begin
      settled_reg <= 1'b0;
    end else if (valid_q && lock_reg && geared_out) begin
      settled_reg <= 1'b1;
    end
  end

  // Gradients
  localparam UW = `TG_UPDATE_W;
  wire [NCOEF*UW-1:0] delta;
  wire [        31:0] err_power;
  wire [NCOEF*32-1:0] block_sum;

  tg_mimo_grad #(
      .NS(NS)
  ) u_grad (
      .clk            (data_clk),
      .out_x          (fir_grad_x),
      .out_y          (fir_grad_y),
      .win_x          (win_x),
      .win_y          (win_y),
      .cfg_mode       (mode_q),
      .acquire        (acquiring),
      .cfg_cma_r2     (cma_r2_q),
      .cfg_rde_r2     (rde_r2_q),
      .cfg_mucma_gamma(gamma_q),
      .cfg_mu_shift   (geared_shift_q),
      .mucma_corr     (mucma_corr),
      .mucma_en       (mucma_en_q),
      .block_first    (block_first_q),
      .vector_phase   (count_reg[1:0]),
      .delta          (delta),
      .block_sum      (block_sum),
      .err_power      (err_power)
  );

  // Per-tap steps
  // The levels wait for the end of the gear and not just for the first lock. A 16QAM lock under
  // CMA can come with M just below the threshold, and levels started then let M rise to the
  // release in SOURCE. A step that takes no gear starts the levels at the lock.
  wire [NCOEF*UW-1:0] delta_step;

  tg_mimo_step #(
      .NS(NS)
  ) u_step (
      .ctrl_clk       (ctrl_clk),
      .data_clk       (data_clk),
      .rst_n          (rst_n),
      .restart        (restart),
      .update         (step_update),
      .acquire_restart(taps_restart),
      .acquire_done   (valid_q && lock_reg && geared_out),
      .acquire_shift  (geared_shift_q),
      .cfg_step_min   (step_min_q),
      .cfg_step_max   (step_max_q),
      .block_sum      (block_sum),
      .delta          (delta_step)
  );

  // MUCMA starts from the restart rule: the first valid vector with seq_mucma_en high after a valid
  // vector with it low, or after a reset, reloads the Y filters from the X filters as
  // seq_y_restart does, so that the decorrelation term starts from the orthogonal source rather
  // than from a singular Y
  reg  mucma_last_reg;
  wire mucma_start = valid_q && mucma_en_q && !mucma_last_reg;
  wire y_reload = (y_restart_q && valid_q) || mucma_start;

  always @(posedge ctrl_clk) begin
    if (!rst_n) begin
      mucma_last_reg <= 1'b0;
    end else if (valid_q) begin
      mucma_last_reg <= mucma_en_q;
    end
  end

  // Step source select. Each group of eight components compares its own copy of the bounds,
  // loaded with the vector like step_min_q, so the select takes the same value at the same edge
  // as a registered compare would. One compare of the ports ahead of every component's register
  // is late.
  localparam SELECT_GROUP_LOG2 = 3;
  (* keep *) reg [SAT_GROUPS*5-1:0] select_min_q;
  (* keep *) reg [SAT_GROUPS*5-1:0] select_max_q;
  wire [NCOEF-1:0] step_select;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_min_q <= {(SAT_GROUPS * 5) {1'b0}};
      select_max_q <= {(SAT_GROUPS * 5) {1'b0}};
    end else begin
      select_min_q <= {SAT_GROUPS{cfg_step_min}};
      select_max_q <= {SAT_GROUPS{cfg_step_max}};
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < NCOEF; gs = gs + 1) begin : g_select
      localparam SELECT_GROUP = gs >> SELECT_GROUP_LOG2;
      assign step_select[gs] = select_min_q[SELECT_GROUP*5+:5] < select_max_q[SELECT_GROUP*5+:5];
    end
  endgenerate

  // Taps
  tg_mimo_taps #(
      .SAT_GROUPS(SAT_GROUPS)
  ) u_taps (
      .clk        (ctrl_clk),
      .rst_n      (rst_n),
      .taps_reset (taps_restart),
      .taps_start (start_next),
      .y_restart  (y_reload),
      .apply      (apply),
      .shift_late (shift_late),
      .shift_early(shift_early),
      .delta_fixed(delta),
      .delta_step (delta_step),
      .step_select(step_select),
      .taps       (taps),
      .taps_next  (taps_next),
      .sat_toggle (sat_toggle)
  );

  // Centroid and centering
  wire signed [7:0] centroid_next;

  tg_mimo_centroid u_centroid (
      .clk              (ctrl_clk),
      .rst_n            (rst_n),
      .restart          (restart),
      .valid            (valid_q),
      .center_en        (center_en_q),
      .cfg_center_thresh(center_thresh_q),
      .taps             (taps),
      .centroid_next    (centroid_next),
      .shift_late       (shift_late),
      .shift_early      (shift_early)
  );

  // Lock metric
  // Each lane phase r = u mod 4 has its own average over 128 error samples, so the four together
  // span 512 (256 symbols per polarization) at every NS. The lock watches the sum of the three
  // largest. At NS = 8 the pilots fill one lane of every block, where the ring error stays small
  // on a mixed output, and dropping the smallest phase keeps them out of the decision.
  localparam PHASE_SHIFT = LOCK_AVG_SHIFT - 2;
  localparam PW3 = MW - 2;
  localparam SW3 = 18;
  reg [PW3-1:0] phase_metric_reg[0:3];
  wire [15:0] phase_metric[0:3];
  wire [1:0] metric_phase = count_reg[1:0] + 2'd3;
  reg [SW3-1:0] metric_sum_reg;
  wire [15:0] low_a;
  wire [15:0] low_b;
  wire [15:0] phase_low;
  wire [SW3-1:0] phase_total;
  // RDE errors are weighted by four so that 16QAM at 17 dB and QPSK at 12 dB land near the same
  // level, and one threshold serves both formats.
  wire [31:0] power_scaled = mode_q ? err_power >> (POWER_SHIFT - 2) : err_power >> POWER_SHIFT;
  wire [15:0] power_block = (power_scaled > 32'd65535) ? 16'hFFFF : power_scaled[15:0];
  wire [16:0] unlock_level = {1'b0, lock_thresh_q} + {3'd0, lock_thresh_q[15:2]};
  wire [SW3-1:0] lock_level3 = {2'd0, lock_thresh_q} + {1'b0, lock_thresh_q, 1'b0};
  wire [SW3-1:0] unlock_level3 = {1'b0, unlock_level} + {unlock_level, 1'b0};

  genvar gp;
  generate
    for (gp = 0; gp < 4; gp = gp + 1) begin : g_phase
      assign phase_metric[gp] = phase_metric_reg[gp][PW3-1:PHASE_SHIFT];
    end
  endgenerate

  assign low_a = (phase_metric[0] < phase_metric[1]) ? phase_metric[0] : phase_metric[1];
  assign low_b = (phase_metric[2] < phase_metric[3]) ? phase_metric[2] : phase_metric[3];
  assign phase_low = (low_a < low_b) ? low_a : low_b;
  assign phase_total = {2'd0, phase_metric[0]} + {2'd0, phase_metric[1]} + {2'd0, phase_metric[2]} +
      {2'd0, phase_metric[3]};

  always @(posedge ctrl_clk) begin
    if (!rst_n || taps_restart) begin
      acquire_count_reg <= {(ACQUIRE_LOG2 + 1) {1'b0}};
      acquired_reg      <= 1'b0;
    end else if (valid_q) begin
      if (!hold_q && !acquire_late) begin
        acquire_count_reg <= acquire_count_reg + 1'b1;
      end
      if (lock_reg) begin
        acquired_reg <= 1'b1;
      end
    end
  end

  // The sum of the three largest phases is registered at every vector and decided on at the next
  wire lock_set = !lock_reg && metric_sum_reg < lock_level3 && lock_allowed;
  wire lock_clear = lock_reg && metric_sum_reg >= unlock_level3;
  wire lock_flip = valid_q && (lock_set || lock_clear);
  wire lock_next = rst_n && !taps_restart && (lock_reg != lock_flip);
  integer phase;

  always @(posedge ctrl_clk) begin
    if (!rst_n || taps_restart) begin
      for (phase = 0; phase < 4; phase = phase + 1) begin
        phase_metric_reg[phase] <= {PW3{1'b1}};
      end
      metric_sum_reg <= {SW3{1'b1}};
      lock_reg       <= 1'b0;
    end else if (valid_q) begin
      if (count_reg >= COUNT_LOCK) begin
        phase_metric_reg[metric_phase] <= phase_metric_reg[metric_phase] +
            {{PHASE_SHIFT{1'b0}}, power_block} - {{PHASE_SHIFT{1'b0}}, phase_metric[metric_phase]};
      end
      metric_sum_reg <= phase_total - {2'd0, phase_low};
      lock_reg       <= lock_next;
    end
  end

  // Register outputs on the free-running clock. Each copy loads the value that its register
  // behind the control clock gate takes at the same edge, so the ports do not change, and the
  // gate's clock tree stays out of the output budget.
  (* keep *) reg lock_out_reg;
  (* keep *) reg signed [7:0] centroid_out_reg;

  always @(posedge clk) begin
    lock_out_reg     <= lock_next;
    centroid_out_reg <= centroid_next;
  end

  // The groups' edges are ORed ahead of a register, because the output budget leaves no room
  // for gates after the toggles. tap_saturated comes one cycle after the vector's out_valid.
  reg tap_saturated_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_saturated_reg <= 1'b0;
    end else begin
      tap_saturated_reg <= |(sat_toggle ^ sat_toggle_q);
    end
  end

  assign out_valid     = out_valid_reg;
  assign out_suspect   = out_suspect_reg;
  assign out_x_data    = fir_x;
  assign out_y_data    = fir_y;
  assign mimo_lock     = lock_out_reg;
  assign mimo_centroid = centroid_out_reg;
  assign tap_saturated = tap_saturated_reg;

endmodule
