`include "tg_defs.vh"

// Frame lock from the two polarization tables. The frame locks when the entries of the two
// polarizations, in the same slot or in neighboring slots, have both repeated often enough,
// match different seeds and share a conjugation. The later slot becomes the alignment
// reference and the earlier polarization gets one extra vector. In lock each polarization
// checks its own header once per superframe and counts misses towards loss.
module tg_frm_lock #(
    parameter NS = 128,
    parameter COUNT_BITS = (NS < 32) ? $clog2(NS / 2) + 1 : 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      step,
    input  wire                      seq_hunt_en,
    input  wire [               5:0] slot,
    input  wire [`TG_NSYM(NS)*4-1:0] hits_x,
    input  wire [`TG_NSYM(NS)*4-1:0] hits_y,
    input  wire [`TG_NSYM(NS)*4-1:0] near_x,
    input  wire [`TG_NSYM(NS)*4-1:0] near_y,
    input  wire                      best_any_x,
    input  wire                      best_any_y,
    input  wire [  `TG_LANE_W(NS):0] best_pair_x,
    input  wire [  `TG_LANE_W(NS):0] best_pair_y,
    input  wire [      COUNT_BITS-1:0] best_count_x,
    input  wire [      COUNT_BITS-1:0] best_count_y,
    input  wire [`TG_NSYM(NS)*4*COUNT_BITS-1:0] counts_x,
    input  wire [`TG_NSYM(NS)*4*COUNT_BITS-1:0] counts_y,
    input  wire [               3:0] cfg_lock_hits,
    input  wire [               3:0] cfg_loss_misses,
    input  wire                      misaligned,
    output wire                      locked,
    output wire                      swap,
    output wire                      conj,
    output wire [`TG_LANE_W(NS)-1:0] offset_x,
    output wire [`TG_LANE_W(NS)-1:0] offset_y,
    output wire                      extra_x,
    output wire                      extra_y,
    output wire [               5:0] ref_slot
);

  localparam LANE_W = `TG_LANE_W(NS);
  localparam integer HUNT_DELAY = 3 + LANE_W + 2;

  // Decisions in the first HUNT_DELAY steps after reset refer to vectors before the first one
  reg [3:0] prime_reg;
  wire decide = step && (prime_reg == HUNT_DELAY[3:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      prime_reg <= 4'd0;
    end else if (step && (prime_reg != HUNT_DELAY[3:0])) begin
      prime_reg <= prime_reg + 4'd1;
    end
  end

  reg locked_reg;
  reg swap_reg;
  reg conj_reg;
  reg extra_x_reg;
  reg extra_y_reg;
  reg [5:0] ref_slot_reg;
  reg [LANE_W-1:0] offset_x_reg;
  reg [LANE_W-1:0] offset_y_reg;
  reg [3:0] miss_x_reg;
  reg [3:0] miss_y_reg;

  wire [3:0] lock_hits = (cfg_lock_hits == 4'd0) ? 4'd1 : cfg_lock_hits;
  wire [3:0] loss_misses = (cfg_loss_misses == 4'd0) ? 4'd1 : cfg_loss_misses;

  // Tables
  wire [LANE_W-1:0] cur_offset_x;
  wire [LANE_W-1:0] cur_offset_y;
  wire [LANE_W-1:0] prev_offset_x;
  wire [LANE_W-1:0] prev_offset_y;
  wire cur_seed_x;
  wire cur_seed_y;
  wire prev_seed_x;
  wire prev_seed_y;
  wire [1:0] cur_mask_x;
  wire [1:0] cur_mask_y;
  wire [1:0] prev_mask_x;
  wire [1:0] prev_mask_y;
  wire [3:0] cur_count_x;
  wire [3:0] cur_count_y;
  wire [3:0] prev_count_x;
  wire [3:0] prev_count_y;
  wire loss_now;
  wire clear = !seq_hunt_en || loss_now;
  wire table_decide = decide && !locked_reg;

  tg_frm_table #(
      .NS(NS)
  ) u_table_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .decide     (table_decide),
      .clear      (clear),
      .slot       (slot),
      .hits       (hits_x),
      .best_any   (best_any_x),
      .best_pair  (best_pair_x),
      .best_count (best_count_x),
      .counts     (counts_x),
      .cur_offset (cur_offset_x),
      .cur_seed   (cur_seed_x),
      .cur_mask   (cur_mask_x),
      .cur_count  (cur_count_x),
      .prev_offset(prev_offset_x),
      .prev_seed  (prev_seed_x),
      .prev_mask  (prev_mask_x),
      .prev_count (prev_count_x)
  );

  tg_frm_table #(
      .NS(NS)
  ) u_table_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .decide     (table_decide),
      .clear      (clear),
      .slot       (slot),
      .hits       (hits_y),
      .best_any   (best_any_y),
      .best_pair  (best_pair_y),
      .best_count (best_count_y),
      .counts     (counts_y),
      .cur_offset (cur_offset_y),
      .cur_seed   (cur_seed_y),
      .cur_mask   (cur_mask_y),
      .cur_count  (cur_count_y),
      .prev_offset(prev_offset_y),
      .prev_seed  (prev_seed_y),
      .prev_mask  (prev_mask_y),
      .prev_count (prev_count_y)
  );

  // Pair check, same slot first, then Y one slot earlier, then X one slot earlier
  wire [1:0] mask_same = cur_mask_x & cur_mask_y;
  wire [1:0] mask_y_early = cur_mask_x & prev_mask_y;
  wire [1:0] mask_x_early = prev_mask_x & cur_mask_y;
  wire pair_same = (cur_count_x >= lock_hits) && (cur_count_y >= lock_hits) &&
      (cur_seed_x != cur_seed_y) && (mask_same != 2'd0);
  wire pair_y_early = (cur_count_x >= lock_hits) && (prev_count_y >= lock_hits) &&
      (cur_seed_x != prev_seed_y) && (mask_y_early != 2'd0);
  wire pair_x_early = (prev_count_x >= lock_hits) && (cur_count_y >= lock_hits) &&
      (prev_seed_x != cur_seed_y) && (mask_x_early != 2'd0);
  wire lock_now = table_decide && seq_hunt_en && (pair_same || pair_y_early || pair_x_early);

  // Bit 0 of the shared mask alone decides the conjugation
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] pair_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  reg pair_extra_x;
  reg pair_extra_y;
  reg [LANE_W-1:0] pair_offset_x;
  reg [LANE_W-1:0] pair_offset_y;
  reg pair_seed_x;

  always @* begin
    pair_mask     = mask_same;
    pair_extra_x  = 1'b0;
    pair_extra_y  = 1'b0;
    pair_offset_x = cur_offset_x;
    pair_offset_y = cur_offset_y;
    pair_seed_x   = cur_seed_x;
    if (!pair_same && pair_y_early) begin
      pair_mask     = mask_y_early;
      pair_extra_y  = 1'b1;
      pair_offset_y = prev_offset_y;
    end else if (!pair_same) begin
      pair_mask     = mask_x_early;
      pair_extra_x  = 1'b1;
      pair_offset_x = prev_offset_x;
      pair_seed_x   = prev_seed_x;
    end
  end

  // Tracking of both headers in lock. At small NS a hit needs every known symbol of the window
  // right, which noise on the inner ring denies too often, so a near hit also counts.
  wire [5:0] slot_x = ref_slot_reg - {5'd0, extra_x_reg};
  wire [5:0] slot_y = ref_slot_reg - {5'd0, extra_y_reg};
  wire hit_x = hits_x[{offset_x_reg, swap_reg, conj_reg}] || near_x[{offset_x_reg, swap_reg, conj_reg}];
  wire hit_y = hits_y[{offset_y_reg, !swap_reg, conj_reg}] || near_y[{offset_y_reg, !swap_reg, conj_reg}];
  wire miss_x = decide && locked_reg && (slot == slot_x) && !hit_x;
  wire miss_y = decide && locked_reg && (slot == slot_y) && !hit_y;
  wire [3:0] miss_x_next = miss_x_reg + 4'd1;
  wire [3:0] miss_y_next = miss_y_reg + 4'd1;

  // The pilots can show a lost alignment long before the header checks do
  assign loss_now = (miss_x && (miss_x_next >= loss_misses)) ||
      (miss_y && (miss_y_next >= loss_misses)) || (step && locked_reg && misaligned);

  always @(posedge clk) begin
    if (!rst_n || !seq_hunt_en) begin
      locked_reg   <= 1'b0;
      swap_reg     <= 1'b0;
      conj_reg     <= 1'b0;
      extra_x_reg  <= 1'b0;
      extra_y_reg  <= 1'b0;
      ref_slot_reg <= 6'd0;
      offset_x_reg <= {LANE_W{1'b0}};
      offset_y_reg <= {LANE_W{1'b0}};
      miss_x_reg   <= 4'd0;
      miss_y_reg   <= 4'd0;
    end else if (lock_now) begin
      locked_reg   <= 1'b1;
      swap_reg     <= pair_seed_x;
      conj_reg     <= !pair_mask[0];
      extra_x_reg  <= pair_extra_x;
      extra_y_reg  <= pair_extra_y;
      ref_slot_reg <= slot;
      offset_x_reg <= pair_offset_x;
      offset_y_reg <= pair_offset_y;
      miss_x_reg   <= 4'd0;
      miss_y_reg   <= 4'd0;
    end else if (loss_now) begin
      locked_reg <= 1'b0;
      miss_x_reg <= 4'd0;
      miss_y_reg <= 4'd0;
    end else if (decide && locked_reg) begin
      if (slot == slot_x) begin
        miss_x_reg <= miss_x ? miss_x_next : 4'd0;
      end
      if (slot == slot_y) begin
        miss_y_reg <= miss_y ? miss_y_next : 4'd0;
      end
    end
  end

  assign locked   = locked_reg;
  assign swap     = swap_reg;
  assign conj     = conj_reg;
  assign offset_x = offset_x_reg;
  assign offset_y = offset_y_reg;
  assign extra_x  = extra_x_reg;
  assign extra_y  = extra_y_reg;
  assign ref_slot = ref_slot_reg;

endmodule
