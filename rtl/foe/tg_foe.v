`include "tg_defs.vh"

// Frequency offset estimation and removal. The coarse term is removed ahead of the CD equalizer
// by tg_foe_prerotator, whose word W this unit holds: the power-ratio estimate of the residual
// left by W is added to W once per coarse run, and W then slowly takes over the fine term. The
// NCO rotator here turns the symbols back by the fine term alone, a first-order loop on the
// differential fourth power of the rotated symbols.
module tg_foe #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire                           in_suspect,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire                           spec_valid,
    input  wire [         `TG_SPEC_W-1:0] spec_pos,
    input  wire [         `TG_SPEC_W-1:0] spec_neg,
    input  wire                           cfg_mode,
    input  wire [                   15:0] cfg_kappa,
    input  wire [                    3:0] cfg_coarse_avg_log2,
    input  wire [                    4:0] cfg_fine_shift,
    input  wire [                   15:0] cfg_disagree_bound,
    input  wire                           pilot_valid,
    input  wire [     `TG_LANE_W(NS)-1:0] pilot_lane_x,
    input  wire [     `TG_LANE_W(NS)-1:0] pilot_lane_y,
    input  wire                           seq_coarse_run,
    input  wire                           seq_fine_en,
    input  wire                           seq_freq_hold,
    input  wire                           seq_restart,
    input  wire                           front_valid,
    output wire [                   23:0] coarse_word,
    output wire                           out_valid,
    output wire                           out_suspect,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                           coarse_done,
    output wire                           fine_lock,
    output wire                           fine_loop_lock,
    output wire                           disagree,
    output wire [                   31:0] foe_freq
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LOG_NSYM = $clog2(NSYM);
  localparam F_W = 24;
  localparam STEP_W = 32;
  localparam E_W = 24;
  localparam ROT_STAGES = 5;
  localparam WARMUP = 32;
  localparam COUNT_W = 6;
  localparam signed [F_W:0] FINE_MAX = 1 <<< 21;
  localparam signed [F_W:0] FINE_MIN = -(1 <<< 21);
  localparam signed [E_W-1:0] E_PRESET = 1 <<< 20;
  localparam [E_W-1:0] LOCK_ENTER = 1 << 18;
  localparam [E_W-1:0] LOCK_LEAVE = 1 << 19;
  localparam [E_W-1:0] SPREAD_PRESET = 1 << 22;
  localparam [E_W-1:0] SPREAD_ENTER = 1 << 21;
  localparam [E_W-1:0] SPREAD_LEAVE = 3 << 20;
  localparam LOCK_RUN = 63;
  localparam RUN_W = 6;
  localparam signed [F_W+1:0] COARSE_MAX = (1 <<< 22) - 1;
  localparam signed [F_W+1:0] COARSE_MIN = -(1 <<< 22);
  localparam TRANSFER_EXTRA = 7;
  localparam [F_W-1:0] PRE_MIN = 1 << 18;
  localparam TRANSFER_W = 40;
  localparam SETTLE_VECTORS = 9;
  localparam SETTLE_LAST = 63;
  localparam SETTLE_V_W = 4;
  localparam SETTLE_C_W = 6;

  // clock gates
  wire data_clk;
  wire ctrl_clk;
  wire ctrl_enable = in_valid || !rst_n || seq_coarse_run || seq_fine_en || seq_freq_hold ||
      seq_restart;

  tg_clock_gate u_data_gate (
      .clk    (clk),
      .en     (in_valid),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  tg_clock_gate u_ctrl_gate (
      .clk    (clk),
      .en     (ctrl_enable),
      .test_en(1'b0),
      .gclk   (ctrl_clk)
  );

  // The loop registers move only on a valid vector or in reset, and they have a gate of their own
  // so that in_valid reaches them only through the gate. As an enable, synthesis put in_valid into
  // the carry chain of the phase sum, and arriving late from tg_mimo it missed the clock there.
  wire vector_clk;

  tg_clock_gate u_vector_gate (
      .clk    (clk),
      .en     (in_valid || !rst_n),
      .test_en(1'b0),
      .gclk   (vector_clk)
  );

  // coarse estimator, held cleared while the spectrum still shows an older word
  wire [F_W-1:0] coarse_estimate;
  wire           coarse_ready;
  reg            settle_reg;
  wire           coarse_run = seq_coarse_run && !settle_reg;

  tg_foe_coarse u_coarse (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (coarse_run),
      .avg_log2  (cfg_coarse_avg_log2),
      .kappa     (cfg_kappa),
      .spec_valid(spec_valid),
      .spec_pos  (spec_pos),
      .spec_neg  (spec_neg),
      .estimate  (coarse_estimate),
      .done      (coarse_ready)
  );

  // NCO state
  reg signed  [    F_W-1:0] word_reg;
  reg signed  [    F_W-1:0] fine_reg;
  reg         [    F_W-1:0] phase_reg;
  reg signed  [    E_W-1:0] error_avg_reg;
  reg         [    E_W-1:0] spread_avg_reg;
  reg                       lock_reg;
  reg         [  RUN_W-1:0] lock_run_reg;
  reg                       loaded_reg;
  reg                       fine_en_seen_reg;
  reg         [COUNT_W-1:0] warmup_reg;

  wire signed [    F_W-1:0] freq = fine_reg;

  // rotator
  tg_foe_rotator #(
      .NS(NS)
  ) u_rotator (
      .clk       (data_clk),
      .phase_base(phase_reg),
      .freq      (freq),
      .in_x_data (in_x_data),
      .in_y_data (in_y_data),
      .out_x_data(out_x_data),
      .out_y_data(out_y_data)
  );

  // fine detector on the rotated symbols
  wire signed [15:0] error_angle;
  wire               error_measured;

  tg_foe_fine #(
      .NS(NS)
  ) u_fine (
      .clk           (data_clk),
      .cfg_mode      (cfg_mode),
      .pilot_valid   (pilot_valid),
      .pilot_lane_x  (pilot_lane_x),
      .pilot_lane_y  (pilot_lane_y),
      .in_x_data     (out_x_data),
      .in_y_data     (out_y_data),
      .error_angle   (error_angle),
      .error_measured(error_measured)
  );

  // The loop shift is registered on entry, because from tg_csr it arrives too late to steer the
  // step's shifter and the transfer's in the same cycle.
  reg [4:0] fine_shift_reg;

  always @(posedge clk) begin
    fine_shift_reg <= cfg_fine_shift;
  end

  // loop arithmetic
  wire signed [STEP_W-1:0] error_scaled = {{(STEP_W - 22) {error_angle[15]}}, error_angle, 6'd0};
  wire signed [STEP_W-1:0] step_round = (fine_shift_reg == 5'd0) ? {STEP_W{1'b0}} :
      ({{(STEP_W - 1) {1'b0}}, 1'b1} << (fine_shift_reg - 5'd1));
  // The step never exceeds 2^21 in magnitude, so its top bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [STEP_W-1:0] step = (error_scaled + step_round) >>> fine_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [F_W:0] fine_sum = {fine_reg[F_W-1], fine_reg} + step[F_W:0];
  wire signed [F_W-1:0] fine_next = (fine_sum > FINE_MAX) ? FINE_MAX[F_W-1:0] :
      (fine_sum < FINE_MIN) ? FINE_MIN[F_W-1:0] : fine_sum[F_W-1:0];
  wire signed [E_W-1:0] error_ext = {{(E_W - 16) {error_angle[15]}}, error_angle};
  wire signed [E_W-1:0] error_decay = error_avg_reg >>> 8;
  wire signed [E_W-1:0] error_next = error_avg_reg + error_ext - error_decay;
  wire [E_W-1:0] error_abs = error_avg_reg[E_W-1] ? -error_avg_reg : error_avg_reg;

  // Mean error magnitude. A sign-only average passes slowly through zero on a pull-in from
  // the far side of the preset, so lock also asks for a small mean magnitude.
  wire [15:0] angle_abs = error_angle[15] ? -error_angle : error_angle;
  wire [E_W-1:0] spread_next = spread_avg_reg + {{(E_W - 16) {1'b0}}, angle_abs} -
      (spread_avg_reg >> 8);
  wire lock_near = (error_abs < LOCK_ENTER) && (spread_avg_reg < SPREAD_ENTER);
  wire lock_far = (error_abs >= LOCK_LEAVE) || (spread_avg_reg >= SPREAD_LEAVE);

  // An estimate below Rs/64 starts the fine term instead, as it is mostly the estimator's own
  // error. In the word it would turn a still constellation slowly ahead of tg_tr, whose lock
  // detector can then take a slipping clock for a steady tone.
  wire [F_W-1:0] estimate_abs = coarse_estimate[F_W-1] ? -coarse_estimate : coarse_estimate;
  wire estimate_to_word = (estimate_abs >= PRE_MIN);

  wire warm = (warmup_reg == WARMUP[COUNT_W-1:0]);
  wire load_coarse = seq_coarse_run && coarse_ready && !loaded_reg && !seq_freq_hold;
  wire fine_rise = seq_fine_en && !fine_en_seen_reg;

  always @(posedge vector_clk) begin
    if (!rst_n) begin
      fine_reg         <= {F_W{1'b0}};
      phase_reg        <= {F_W{1'b0}};
      error_avg_reg    <= {E_W{1'b0}};
      spread_avg_reg   <= {E_W{1'b0}};
      lock_reg         <= 1'b0;
      lock_run_reg     <= {RUN_W{1'b0}};
      fine_en_seen_reg <= 1'b0;
      warmup_reg       <= {COUNT_W{1'b0}};
    end else begin
      phase_reg        <= phase_reg + (freq << LOG_NSYM);
      fine_en_seen_reg <= seq_fine_en;
      if (!warm) begin
        warmup_reg <= warmup_reg + 1'b1;
      end

      if (load_coarse) begin
        fine_reg       <= estimate_to_word ? {F_W{1'b0}} : coarse_estimate;
        error_avg_reg  <= E_PRESET;
        spread_avg_reg <= SPREAD_PRESET;
      end else if (!seq_freq_hold) begin
        if (fine_rise) begin
          error_avg_reg  <= E_PRESET;
          spread_avg_reg <= SPREAD_PRESET;
          if (warm) begin
            fine_reg <= fine_next;
          end
        end else if (seq_fine_en && warm) begin
          fine_reg      <= fine_next;
          error_avg_reg <= error_next;
          if (error_measured) begin
            spread_avg_reg <= spread_next;
          end
        end
      end

      // lock hysteresis, restarted with the smoothed error
      if (!seq_fine_en || load_coarse || fine_rise) begin
        lock_reg <= 1'b0;
        lock_run_reg <= {RUN_W{1'b0}};
      end else if (!seq_freq_hold) begin
        if (lock_far) begin
          lock_reg <= 1'b0;
          lock_run_reg <= {RUN_W{1'b0}};
        end else if (!lock_reg && lock_near) begin
          if (lock_run_reg == LOCK_RUN[RUN_W-1:0]) begin
            lock_reg <= 1'b1;
            lock_run_reg <= {RUN_W{1'b0}};
          end else begin
            lock_run_reg <= lock_run_reg + 1'b1;
          end
        end else if (!lock_reg) begin
          lock_run_reg <= {RUN_W{1'b0}};
        end
      end
    end
  end

  // Pre-rotator word. A load adds the estimated residual, and while the fine loop is locked and
  // the fine term is at least 2^18 in magnitude, 2^-(s+7) of it moves into the word on every
  // vector, a slow second integrator. The transfer is taken from the fine term one vector
  // earlier, so the shift and the word sum sit in separate stages.
  wire [5:0] transfer_shift = {1'b0, fine_shift_reg} + TRANSFER_EXTRA[5:0];
  wire signed [TRANSFER_W-1:0] fine_wide = {{(TRANSFER_W - F_W) {fine_reg[F_W-1]}}, fine_reg};
  wire [F_W-1:0] fine_abs = fine_reg[F_W-1] ? -fine_reg : fine_reg;

  // A fine term below Rs/64 stays where it is. Moving it would turn the constellation ahead of
  // tg_tr at a few MHz, and tg_tr's lock detector loses the tone at some orientations.
  wire signed [TRANSFER_W-1:0] transfer_round = {{(TRANSFER_W - 1) {1'b0}}, 1'b1} <<
      (transfer_shift - 6'd1);
  // The transfer stays within 2^14 in magnitude, so its top bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TRANSFER_W-1:0] transfer = (fine_wide + transfer_round) >>> transfer_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [F_W+1:0] transfer_reg;

  always @(posedge ctrl_clk) begin
    if (!rst_n) begin
      transfer_reg <= {(F_W + 2) {1'b0}};
    end else if (in_valid) begin
      transfer_reg <= (fine_abs >= PRE_MIN) ? transfer[F_W+1:0] : {(F_W + 2) {1'b0}};
    end
  end

  wire transfer_en = seq_fine_en && !seq_freq_hold && warm && lock_reg && !fine_rise &&
      !load_coarse;

  function signed [F_W-1:0] clamp_word;
    input signed [F_W+1:0] sum;
    begin
      if (sum > COARSE_MAX) begin
        clamp_word = COARSE_MAX[F_W-1:0];
      end else if (sum < COARSE_MIN) begin
        clamp_word = COARSE_MIN[F_W-1:0];
      end else begin
        clamp_word = sum[F_W-1:0];
      end
    end
  endfunction

  // Both candidate words come from registers alone, and the load only picks one of them. The
  // load follows seq_coarse_run, which arrives late from tg_seq, and put in front of the sum it
  // missed the clock at full size. The candidates are kept nets, because synthesis otherwise
  // shares one adder between the two sums and puts the choice of operand back in front of it.
  wire signed [F_W+1:0] word_ext = {{2{word_reg[F_W-1]}}, word_reg};
  wire signed [F_W+1:0] estimate_ext = {{2{coarse_estimate[F_W-1]}}, coarse_estimate};
  (* keep *)wire signed [F_W-1:0] word_loaded = clamp_word(word_ext + estimate_ext);
  (* keep *)wire signed [F_W-1:0] word_moved = clamp_word(word_ext + transfer_reg);
  wire signed [F_W-1:0] word_next = load_coarse ? word_loaded : word_moved;

  always @(posedge ctrl_clk) begin
    if (!rst_n || seq_restart) begin
      word_reg <= {F_W{1'b0}};
    end else if (in_valid && ((load_coarse && estimate_to_word) || transfer_en)) begin
      word_reg <= word_next;
    end
  end

  // Estimator hold after a change of word. Blocks of tg_cdc that hold samples rotated by the
  // older word reach the estimator up to 8 vectors, the pre-rotator and the spectrum delay later,
  // so the estimator restarts 64 cycles after the ninth valid pre-rotator vector.
  reg [SETTLE_V_W-1:0] settle_vectors_reg;
  reg [SETTLE_C_W-1:0] settle_cycles_reg;
  wire settle_start = !rst_n || seq_restart || (in_valid && load_coarse);

  always @(posedge clk) begin
    if (settle_start) begin
      settle_reg         <= 1'b1;
      settle_vectors_reg <= {SETTLE_V_W{1'b0}};
      settle_cycles_reg  <= {SETTLE_C_W{1'b0}};
    end else if (settle_reg) begin
      if (settle_vectors_reg != SETTLE_VECTORS[SETTLE_V_W-1:0]) begin
        if (front_valid) begin
          settle_vectors_reg <= settle_vectors_reg + 1'b1;
        end
      end else if (settle_cycles_reg == SETTLE_LAST[SETTLE_C_W-1:0]) begin
        settle_reg <= 1'b0;
      end else begin
        settle_cycles_reg <= settle_cycles_reg + 1'b1;
      end
    end
  end

  // The load flag clears on any cycle with the coarse run low, bubbles included.
  always @(posedge clk) begin
    if (!rst_n || !seq_coarse_run) begin
      loaded_reg <= 1'b0;
    end else if (in_valid && load_coarse) begin
      loaded_reg <= 1'b1;
    end
  end

  // Disagreement. The estimate and the fine term both measure what the word leaves, so
  // comparing them compares the estimated offset with the word plus the fine term. An unlocked
  // fine term is a pull-in or a walk on noise and is not compared.
  wire signed [F_W+1:0] fine_ext = {{2{fine_reg[F_W-1]}}, fine_reg};
  wire signed [F_W+1:0] gap = estimate_ext - fine_ext;
  wire [F_W+1:0] gap_abs = gap[F_W+1] ? -gap : gap;
  wire [F_W+1:0] bound = {2'd0, cfg_disagree_bound, 8'd0};
  reg disagree_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      disagree_reg <= 1'b0;
    end else begin
      disagree_reg <= coarse_ready && loaded_reg && !settle_reg && fine_lock && (gap_abs > bound);
    end
  end

  // valid and suspect
  reg                  out_valid_reg;
  reg [ROT_STAGES-1:0] suspect_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= in_valid;
    end
  end

  always @(posedge data_clk) begin
    suspect_pipe_reg <= {suspect_pipe_reg[ROT_STAGES-2:0], in_suspect};
  end

  assign out_valid   = out_valid_reg;
  assign out_suspect = suspect_pipe_reg[ROT_STAGES-1] || (seq_fine_en && !fine_lock);
  assign coarse_done = coarse_ready;
  assign fine_lock   = lock_reg && seq_fine_en;
  assign fine_loop_lock = lock_reg;
  assign disagree    = disagree_reg;
  assign foe_freq    = {word_reg[F_W-1:8], fine_reg[F_W-1:8]};
  assign coarse_word = word_reg;

endmodule
