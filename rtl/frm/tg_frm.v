`include "tg_defs.vh"

// Frame synchronizer. Each polarization is hunted on its own for the training header with
// differential hard decisions, and the frame locks once both headers repeat one superframe
// apart with a consistent swap and conjugation. Each polarization is then aligned to lane 0
// with its own offset and delay, and the pilots remove the quadrant ambiguity block by block.
// All registers advance on valid input vectors only.
module tg_frm #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire                           in_suspect,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    // The known symbols are QPSK in both modes, so the mode is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                           cfg_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                    7:0] cfg_hunt_thresh,
    input  wire [                    3:0] cfg_lock_hits,
    input  wire [                    3:0] cfg_loss_misses,
    input  wire                           seq_hunt_en,
    output wire                           out_valid,
    output wire                           out_suspect,
    output wire                           out_header,
    output wire                           out_last,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [`TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire [     `TG_NSYM(NS)*2-1:0] out_x_ref,
    output wire [     `TG_NSYM(NS)*2-1:0] out_y_ref,
    output wire                           frm_lock,
    output wire                           slip,
    output wire [                    1:0] frm_hypothesis,
    output wire                           pilot_valid,
    output wire [     `TG_LANE_W(NS)-1:0] pilot_lane_x,
    output wire [     `TG_LANE_W(NS)-1:0] pilot_lane_y
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LANE_W = `TG_LANE_W(NS);
  localparam DATA_W = NSYM * `TG_CW;
  localparam HALF_W = `TG_CW / 2;
  localparam HUNT_DELAY = 3 + LANE_W + 2;
  localparam COUNT_W = (NSYM < 16) ? LANE_W + 1 : 5;

  wire step = in_valid;

  // Slot counter
  reg [5:0] step_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_count_reg <= 6'd0;
    end else if (step) begin
      step_count_reg <= step_count_reg + 6'd1;
    end
  end

  // Hunt and lock
  wire [NSYM*4-1:0] hits_x;
  wire [NSYM*4-1:0] hits_y;
  wire [NSYM*4-1:0] near_x;
  wire [NSYM*4-1:0] near_y;
  wire best_any_x;
  wire best_any_y;
  wire [LANE_W:0] best_x;
  wire [LANE_W:0] best_y;
  wire [COUNT_W-1:0] best_count_x;
  wire [COUNT_W-1:0] best_count_y;
  wire [NSYM*4*COUNT_W-1:0] counts_x;
  wire [NSYM*4*COUNT_W-1:0] counts_y;

  tg_frm_hunt #(
      .NS(NS)
  ) u_hunt_x (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .in_data        (in_x_data),
      .cfg_hunt_thresh(cfg_hunt_thresh),
      .hits           (hits_x),
      .near_hits      (near_x),
      .best_any       (best_any_x),
      .best_pair      (best_x),
      .best_count     (best_count_x),
      .counts         (counts_x)
  );

  tg_frm_hunt #(
      .NS(NS)
  ) u_hunt_y (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .in_data        (in_y_data),
      .cfg_hunt_thresh(cfg_hunt_thresh),
      .hits           (hits_y),
      .near_hits      (near_y),
      .best_any       (best_any_y),
      .best_pair      (best_y),
      .best_count     (best_count_y),
      .counts         (counts_y)
  );

  wire locked;
  wire swap;
  wire conj;
  wire [LANE_W-1:0] offset_x;
  wire [LANE_W-1:0] offset_y;
  wire extra_x;
  wire extra_y;
  wire [5:0] ref_slot;
  wire misaligned;

  tg_frm_lock #(
      .NS(NS)
  ) u_lock (
      .clk            (clk),
      .rst_n          (rst_n),
      .step           (step),
      .seq_hunt_en    (seq_hunt_en),
      .slot           (step_count_reg - HUNT_DELAY[5:0]),
      .hits_x         (hits_x),
      .hits_y         (hits_y),
      .near_x         (near_x),
      .near_y         (near_y),
      .best_any_x     (best_any_x),
      .best_any_y     (best_any_y),
      .best_pair_x    (best_x),
      .best_pair_y    (best_y),
      .best_count_x   (best_count_x),
      .best_count_y   (best_count_y),
      .counts_x       (counts_x),
      .counts_y       (counts_y),
      .cfg_lock_hits  (cfg_lock_hits),
      .cfg_loss_misses(cfg_loss_misses),
      .misaligned     (misaligned),
      .locked         (locked),
      .swap           (swap),
      .conj           (conj),
      .offset_x       (offset_x),
      .offset_y       (offset_y),
      .extra_x        (extra_x),
      .extra_y        (extra_y),
      .ref_slot       (ref_slot)
  );

  // Two previous vectors
  reg [DATA_W-1:0] prev_x_reg;
  reg [DATA_W-1:0] prev_y_reg;
  reg [DATA_W-1:0] prev2_x_reg;
  reg [DATA_W-1:0] prev2_y_reg;
  reg [1:0] prev_suspect_reg;

  always @(posedge clk) begin
    if (step) begin
      prev_x_reg  <= in_x_data;
      prev_y_reg  <= in_y_data;
      prev2_x_reg <= prev_x_reg;
      prev2_y_reg <= prev_y_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_suspect_reg <= 2'b00;
    end else if (step) begin
      prev_suspect_reg <= {prev_suspect_reg[0], in_suspect};
    end
  end

  // Lane rotators
  wire [2*DATA_W-1:0] window_x = extra_x ? {prev_x_reg, prev2_x_reg} : {in_x_data, prev_x_reg};
  wire [2*DATA_W-1:0] window_y = extra_y ? {prev_y_reg, prev2_y_reg} : {in_y_data, prev_y_reg};
  wire [  DATA_W-1:0] aligned_x;
  wire [  DATA_W-1:0] aligned_y;

  tg_frm_align #(
      .NS(NS)
  ) u_align_x (
      .window (window_x),
      .offset (offset_x),
      .aligned(aligned_x)
  );

  tg_frm_align #(
      .NS(NS)
  ) u_align_y (
      .window (window_y),
      .offset (offset_y),
      .aligned(aligned_y)
  );

  // Swap and conjugation
  wire [DATA_W-1:0] seed_x_data = swap ? aligned_y : aligned_x;
  wire [DATA_W-1:0] seed_y_data = swap ? aligned_x : aligned_y;
  reg [DATA_W-1:0] corrected_x;
  reg [DATA_W-1:0] corrected_y;
  integer lane;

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

  always @* begin
    corrected_x = seed_x_data;
    corrected_y = seed_y_data;
    if (conj) begin
      for (lane = 0; lane < NSYM; lane = lane + 1) begin
        corrected_x[lane*`TG_CW+HALF_W+:HALF_W] = negate(seed_x_data[lane*`TG_CW+HALF_W+:HALF_W]);
        corrected_y[lane*`TG_CW+HALF_W+:HALF_W] = negate(seed_y_data[lane*`TG_CW+HALF_W+:HALF_W]);
      end
    end
  end

  // Aligned block register
  reg [DATA_W-1:0] al_x_reg;
  reg [DATA_W-1:0] al_y_reg;
  reg al_suspect_reg;
  reg al_locked_reg;
  reg [5:0] al_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      al_locked_reg <= 1'b0;
    end else if (step) begin
      al_locked_reg <= locked;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      al_x_reg       <= corrected_x;
      al_y_reg       <= corrected_y;
      al_suspect_reg <= in_suspect || (prev_suspect_reg != 2'b00);
      al_index_reg   <= step_count_reg - ref_slot;
    end
  end

  tg_frm_pilot #(
      .NS(NS)
  ) u_pilot (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .al_x_data  (al_x_reg),
      .al_y_data  (al_y_reg),
      .al_suspect (al_suspect_reg),
      .al_locked  (al_locked_reg),
      .al_index   (al_index_reg),
      .out_valid  (out_valid),
      .out_suspect(out_suspect),
      .out_header (out_header),
      .out_last   (out_last),
      .out_x_data (out_x_data),
      .out_y_data (out_y_data),
      .out_x_ref  (out_x_ref),
      .out_y_ref  (out_y_ref),
      .slip       (slip),
      .misaligned (misaligned)
  );

  assign frm_lock       = locked;
  assign frm_hypothesis = {swap, conj};
  assign pilot_valid    = locked;
  assign pilot_lane_x   = offset_x;
  assign pilot_lane_y   = offset_y;

endmodule
