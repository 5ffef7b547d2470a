`include "tg_defs.vh"

// Carrier phase recovery. Each polarization gets its own phase estimate over a sliding
// window, fourth power for QPSK or blind phase search for 16QAM, then a parallel unwrap across
// the lanes and a derotation through the sine table. The symbols wait in a delay line for their
// estimates. Lock compares window sums of lane 0, with run-length hysteresis.
module tg_cpr #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire                           in_suspect,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire                           cfg_mode,
    input  wire [                    3:0] cfg_cpr_window,
    input  wire [                   15:0] cfg_lock_thresh,
    input  wire                           seq_restart,
    output wire                           out_valid,
    output wire                           out_suspect,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                           cpr_lock
);

  localparam NSYM = `TG_NSYM(NS);
  localparam CW = `TG_CW;
  localparam PH_W = 16;
  localparam LOOK = (15 + NSYM - 1) / NSYM;
  localparam PREFIX_STAGES = ($clog2(NSYM) + 1) / 2;
  localparam ESTIMATE_STAGES = 22 + LOOK + $clog2(NSYM) + PREFIX_STAGES;
  localparam OUT_STAGES = ESTIMATE_STAGES + 3;
  localparam FILL = 16;
  localparam WARMUP = FILL + 2 * LOOK + $clog2(NSYM) + 23;
  localparam COUNT_W = 6;
  localparam LOCK_RUN = 8;
  localparam RUN_W = 4;
  localparam MAG_W = 23;
  localparam INC_W = 21;
  localparam SEARCH_W = 10;
  localparam PROD_W = INC_W + 16;

  // clock gates
  wire data_clk;
  wire ctrl_clk;

  tg_clock_gate u_data_gate (
      .clk    (clk),
      .en     (in_valid),
      .test_en(1'b0),
      .gclk   (data_clk)
  );

  tg_clock_gate u_ctrl_gate (
      .clk    (clk),
      .en     (in_valid || !rst_n || seq_restart),
      .test_en(1'b0),
      .gclk   (ctrl_clk)
  );

  // The data registers of tg_mimo and tg_foe are not reset, so the first FILL vectors after a
  // reset or restart can be leftovers. The count runs until the first lock decision and the
  // first unwrapped estimate both have their whole window past them.
  reg  [COUNT_W-1:0] warmup_reg;
  wire               warm = (warmup_reg == WARMUP[COUNT_W-1:0]);

  always @(posedge ctrl_clk) begin
    if (!rst_n || seq_restart) begin
      warmup_reg <= {COUNT_W{1'b0}};
    end else if (in_valid && !warm) begin
      warmup_reg <= warmup_reg + 1'b1;
    end
  end

  // Symbol delay line, aligned with the unwrapped phases. Its first stage is also the input
  // register of the search. The fourth-power lanes keep their own copy beside their products.
  reg [NSYM*CW-1:0] delay_x_reg[0:ESTIMATE_STAGES-1];
  reg [NSYM*CW-1:0] delay_y_reg[0:ESTIMATE_STAGES-1];

  always @(posedge data_clk) begin
    delay_x_reg[0] <= in_x_data;
    delay_y_reg[0] <= in_y_data;
  end

  genvar j;
  generate
    for (j = 1; j < ESTIMATE_STAGES; j = j + 1) begin : g_delay
      always @(posedge data_clk) begin
        delay_x_reg[j] <= delay_x_reg[j-1];
        delay_y_reg[j] <= delay_y_reg[j-1];
      end
    end
  endgenerate

  // estimation and unwrap per polarization
  wire [NSYM*PH_W-1:0] phase_x;
  wire [NSYM*PH_W-1:0] phase_y;
  wire [NSYM*PH_W-1:0] unwrapped_x;
  wire [NSYM*PH_W-1:0] unwrapped_y;
  wire [    MAG_W-1:0] mag_x;
  wire [    MAG_W-1:0] mag_y;
  wire [    INC_W-1:0] incoherent_x;
  wire [    INC_W-1:0] incoherent_y;
  wire                 unwrapped_valid_x;
  wire                 unwrapped_valid_y;

  tg_cpr_vv #(
      .NS(NS)
  ) u_vv_x (
      .clk             (data_clk),
      .ctrl_clk        (ctrl_clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .window          (cfg_cpr_window),
      .in_data         (in_x_data),
      .phase           (phase_x),
      .lane0_mag       (mag_x),
      .lane0_incoherent(incoherent_x)
  );

  tg_cpr_vv #(
      .NS(NS)
  ) u_vv_y (
      .clk             (data_clk),
      .ctrl_clk        (ctrl_clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .window          (cfg_cpr_window),
      .in_data         (in_y_data),
      .phase           (phase_y),
      .lane0_mag       (mag_y),
      .lane0_incoherent(incoherent_y)
  );

  // blind phase search for 16QAM
  wire [NSYM*PH_W-1:0] search_x;
  wire [NSYM*PH_W-1:0] search_y;
  wire [ SEARCH_W-1:0] best_x;
  wire [ SEARCH_W-1:0] best_y;
  wire [ SEARCH_W-1:0] opposite_x;
  wire [ SEARCH_W-1:0] opposite_y;

  tg_cpr_bps #(
      .NS(NS)
  ) u_bps_x (
      .clk           (data_clk),
      .ctrl_clk      (ctrl_clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .window        (cfg_cpr_window),
      .in_data       (delay_x_reg[0]),
      .phase         (search_x),
      .lane0_best    (best_x),
      .lane0_opposite(opposite_x)
  );

  tg_cpr_bps #(
      .NS(NS)
  ) u_bps_y (
      .clk           (data_clk),
      .ctrl_clk      (ctrl_clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .window        (cfg_cpr_window),
      .in_data       (delay_y_reg[0]),
      .phase         (search_y),
      .lane0_best    (best_y),
      .lane0_opposite(opposite_y)
  );

  wire [NSYM*PH_W-1:0] estimate_x = (cfg_mode == `TG_MODE_16QAM) ? search_x : phase_x;
  wire [NSYM*PH_W-1:0] estimate_y = (cfg_mode == `TG_MODE_16QAM) ? search_y : phase_y;

  tg_cpr_unwrap #(
      .NS(NS)
  ) u_unwrap_x (
      .data_clk       (data_clk),
      .ctrl_clk       (ctrl_clk),
      .rst_n          (rst_n),
      .restart        (seq_restart),
      .in_valid       (in_valid),
      .warm           (warm),
      .phase          (estimate_x),
      .unwrapped      (unwrapped_x),
      .unwrapped_valid(unwrapped_valid_x)
  );

  tg_cpr_unwrap #(
      .NS(NS)
  ) u_unwrap_y (
      .data_clk       (data_clk),
      .ctrl_clk       (ctrl_clk),
      .rst_n          (rst_n),
      .restart        (seq_restart),
      .in_valid       (in_valid),
      .warm           (warm),
      .phase          (estimate_y),
      .unwrapped      (unwrapped_y),
      .unwrapped_valid(unwrapped_valid_y)
  );

  // derotation
  genvar k;
  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_lane
      tg_cpr_derotate u_derotate_x (
          .clk     (clk),
          .data_clk(data_clk),
          .in_valid(in_valid),
          .in_data (delay_x_reg[ESTIMATE_STAGES-1][k*CW+:CW]),
          .phase   (unwrapped_x[k*PH_W+:PH_W]),
          .out_data(out_x_data[k*CW+:CW])
      );

      tg_cpr_derotate u_derotate_y (
          .clk     (clk),
          .data_clk(data_clk),
          .in_valid(in_valid),
          .in_data (delay_y_reg[ESTIMATE_STAGES-1][k*CW+:CW]),
          .phase   (unwrapped_y[k*PH_W+:PH_W]),
          .out_data(out_y_data[k*CW+:CW])
      );
    end
  endgenerate

  // Lock metric with a two-stage threshold product. QPSK asks for a coherent magnitude above
  // a fraction of the incoherent sum, 16QAM for a best distance sum below a fraction of the
  // sum a half test range away.
  wire              qam = (cfg_mode == `TG_MODE_16QAM);
  wire [ MAG_W-1:0] left_x = qam ? {{(MAG_W - SEARCH_W) {1'b0}}, best_x} : mag_x;
  wire [ MAG_W-1:0] left_y = qam ? {{(MAG_W - SEARCH_W) {1'b0}}, best_y} : mag_y;
  wire [ INC_W-1:0] right_x = qam ? {{(INC_W - SEARCH_W) {1'b0}}, opposite_x} : incoherent_x;
  wire [ INC_W-1:0] right_y = qam ? {{(INC_W - SEARCH_W) {1'b0}}, opposite_y} : incoherent_y;

  reg  [ MAG_W-1:0] left_x_reg                                                               [0:2];
  reg  [ MAG_W-1:0] left_y_reg                                                               [0:2];
  reg  [ INC_W-1:0] right_x_reg;
  reg  [ INC_W-1:0] right_y_reg;
  reg  [      15:0] thresh_reg;
  reg  [PROD_W-1:0] limit_x_reg                                                              [0:1];
  reg  [PROD_W-1:0] limit_y_reg                                                              [0:1];
  reg  [PROD_W-1:0] doubt_x_reg;
  reg  [PROD_W-1:0] doubt_y_reg;
  reg  [       2:0] qam_reg;

  always @(posedge data_clk) begin
    left_x_reg[0]  <= left_x;
    left_y_reg[0]  <= left_y;
    right_x_reg    <= right_x;
    right_y_reg    <= right_y;
    thresh_reg     <= cfg_lock_thresh;
    qam_reg        <= {qam_reg[1:0], qam};
    left_x_reg[1]  <= left_x_reg[0];
    left_y_reg[1]  <= left_y_reg[0];
    limit_x_reg[0] <= thresh_reg * right_x_reg;
    limit_y_reg[0] <= thresh_reg * right_y_reg;
    left_x_reg[2]  <= left_x_reg[1];
    left_y_reg[2]  <= left_y_reg[1];
    limit_x_reg[1] <= limit_x_reg[0];
    limit_y_reg[1] <= limit_y_reg[0];
    doubt_x_reg    <= limit_x_reg[0] - (limit_x_reg[0] >> 2);
    doubt_y_reg    <= limit_y_reg[0] - (limit_y_reg[0] >> 2);
  end

  wire [PROD_W-1:0] scaled_x = {left_x_reg[2], 14'd0};
  wire [PROD_W-1:0] scaled_y = {left_y_reg[2], 14'd0};
  wire              good_x = qam_reg[2] ? (scaled_x < limit_x_reg[1]) : (scaled_x > limit_x_reg[1]);
  wire              good_y = qam_reg[2] ? (scaled_y < limit_y_reg[1]) : (scaled_y > limit_y_reg[1]);
  wire              good = good_x && good_y;

  // A QPSK window whose ratio falls below the lock ratio is still far inside the decision margin,
  // so the phase-doubt flag asks only for three quarters of it there. 16QAM keeps the lock ratio.
  wire              sure_x = qam_reg[2] ? good_x : (scaled_x > doubt_x_reg);
  wire              sure_y = qam_reg[2] ? good_y : (scaled_y > doubt_y_reg);
  wire              sure = sure_x && sure_y;

  // Hysteresis on the free-running clock, because lock_reg drives cpr_lock and behind the control
  // clock gate its clock tree would use up the output budget. It only moves on the gate's enable.
  reg               lock_reg;
  reg  [ RUN_W-1:0] run_reg;
  wire [ RUN_W-1:0] run_next = run_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || seq_restart) begin
      lock_reg <= 1'b0;
      run_reg  <= {RUN_W{1'b0}};
    end else if (in_valid && warm) begin
      if (good == lock_reg) begin
        run_reg <= {RUN_W{1'b0}};
      end else if (run_next == LOCK_RUN[RUN_W-1:0]) begin
        lock_reg <= !lock_reg;
        run_reg  <= {RUN_W{1'b0}};
      end else begin
        run_reg <= run_next;
      end
    end
  end

  // Failed doubt tests of the last centre vectors. At the edge that loads the flag of output
  // vector n, entry i holds the test of centre vector n + PREFIX_STAGES - i.
  reg [PREFIX_STAGES+1:0] fail_reg;

  always @(posedge ctrl_clk) begin
    if (!rst_n || seq_restart) begin
      fail_reg <= {(PREFIX_STAGES + 2) {1'b0}};
    end else if (in_valid) begin
      fail_reg <= {fail_reg[PREFIX_STAGES:0], !sure};
    end
  end

  wire doubtful = |fail_reg[PREFIX_STAGES+1:PREFIX_STAGES-1];

  // valid and suspect
  reg out_valid_reg;
  reg out_suspect_reg;
  reg [OUT_STAGES-2:0] suspect_pipe_reg;
  wire lock_flip = in_valid && warm && (good != lock_reg) && (run_next == LOCK_RUN[RUN_W-1:0]);
  wire lock_next = !seq_restart && (lock_reg != lock_flip);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= in_valid;
    end
  end

  always @(posedge data_clk) begin
    suspect_pipe_reg <= {suspect_pipe_reg[OUT_STAGES-3:0], in_suspect};
  end

  // The output flag sits on the free-running clock and takes the lock state that lock_reg takes
  // at the same edge. Behind the clock gate its clock tree alone would use up the output budget.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_suspect_reg <= 1'b1;
    end else if (in_valid || seq_restart) begin
      out_suspect_reg <= (in_valid && (suspect_pipe_reg[OUT_STAGES-2] || doubtful)) || !lock_next;
    end
  end

  // The unwrap flags are only observed by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unwrap_both_valid = unwrapped_valid_x && unwrapped_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid   = out_valid_reg;
  assign out_suspect = out_suspect_reg;
  assign cpr_lock    = lock_reg;

endmodule
