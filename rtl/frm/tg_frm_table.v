`include "tg_defs.vh"

// Hunt table of one polarization. Each of the 64 slots of a superframe remembers the header
// position last hit there and for how many superframes in a row it repeated. The updated entry
// of the current slot and the stored entry of the slot before it go to the pair check. Both
// entries are read into registers a step ahead, so the decision starts from flops rather than
// from a 64-way read.
module tg_frm_table #(
    parameter NS = 128,
    parameter COUNT_BITS = (NS < 32) ? $clog2(NS / 2) + 1 : 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      step,
    input  wire                      decide,
    input  wire                      clear,
    input  wire [               5:0] slot,
    input  wire [`TG_NSYM(NS)*4-1:0] hits,
    input  wire                      best_any,
    input  wire [  `TG_LANE_W(NS):0] best_pair,
    input  wire [    COUNT_BITS-1:0] best_count,
    input  wire [`TG_NSYM(NS)*4*COUNT_BITS-1:0] counts,
    output wire [`TG_LANE_W(NS)-1:0] cur_offset,
    output wire                      cur_seed,
    output wire [               1:0] cur_mask,
    output wire [               3:0] cur_count,
    output wire [`TG_LANE_W(NS)-1:0] prev_offset,
    output wire                      prev_seed,
    output wire [               1:0] prev_mask,
    output wire [               3:0] prev_count
);

  localparam LANE_W = `TG_LANE_W(NS);
  localparam SLOTS = `TG_BLOCKS;

  reg [LANE_W-1:0] entry_offset_reg[0:SLOTS-1];
  reg entry_seed_reg[0:SLOTS-1];
  reg [1:0] entry_mask_reg[0:SLOTS-1];
  reg [3:0] entry_count_reg[0:SLOTS-1];

  // Entries of this slot and the one before, as the table holds them
  reg [LANE_W-1:0] slot_offset_reg;
  reg slot_seed_reg;
  reg [1:0] slot_mask_reg;
  reg [3:0] slot_count_reg;
  reg [LANE_W-1:0] prev_offset_reg;
  reg prev_seed_reg;
  reg [1:0] prev_mask_reg;
  reg [3:0] prev_count_reg;

  // Counts of the entry's own header position. The tree reaches the decision LEVELS steps after
  // the counts, so the entry is read that many slots ahead and its counts travel alongside. No
  // decision writes that slot in between.
  localparam LEVELS = LANE_W + 2;

  wire [5:0] slot_ahead = slot + LEVELS[5:0];
  wire [LANE_W-1:0] ahead_offset = entry_offset_reg[slot_ahead];
  wire ahead_seed = entry_seed_reg[slot_ahead];
  wire [LANE_W:0] ahead_pair = {ahead_offset, ahead_seed};
  wire [2*COUNT_BITS-1:0] ahead_counts = counts[ahead_pair*(2*COUNT_BITS)+:2*COUNT_BITS];
  reg [2*COUNT_BITS-1:0] own_counts_reg[0:LEVELS-1];
  integer stage;

  always @(posedge clk) begin
    if (step) begin
      own_counts_reg[0] <= ahead_counts;
      for (stage = 1; stage < LEVELS; stage = stage + 1) begin
        own_counts_reg[stage] <= own_counts_reg[stage-1];
      end
    end
  end

  wire [COUNT_BITS-1:0] own_count_plain = own_counts_reg[LEVELS-1][0+:COUNT_BITS];
  wire [COUNT_BITS-1:0] own_count_conj = own_counts_reg[LEVELS-1][COUNT_BITS+:COUNT_BITS];

  // The entry repeats only while no other hit of the vector has a higher count, and a void best
  // hit voids the entry too
  wire [1:0] entry_hits = hits[{slot_offset_reg, slot_seed_reg, 1'b0}+:2];
  wire [1:0] entry_keep = entry_hits & slot_mask_reg;
  wire entry_best = best_any && ((entry_keep[0] && (own_count_plain == best_count)) ||
      (entry_keep[1] && (own_count_conj == best_count)));
  wire entry_repeats = (slot_count_reg != 4'd0) && entry_best;

  wire [1:0] best_mask = hits[{best_pair, 1'b0}+:2];

  // Next entry
  reg [LANE_W-1:0] next_offset;
  reg next_seed;
  reg [1:0] next_mask;
  reg [3:0] next_count;

  always @* begin
    next_offset = slot_offset_reg;
    next_seed   = slot_seed_reg;
    next_mask   = slot_mask_reg;
    next_count  = 4'd0;
    if (entry_repeats) begin
      next_mask  = entry_keep;
      next_count = (slot_count_reg == 4'd15) ? 4'd15 : slot_count_reg + 4'd1;
    end else if (best_any) begin
      next_offset = best_pair[LANE_W:1];
      next_seed   = best_pair[0];
      next_mask   = best_mask;
      next_count  = 4'd1;
    end
  end

  integer index;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (index = 0; index < SLOTS; index = index + 1) begin
        entry_count_reg[index] <= 4'd0;
      end
    end else if (decide) begin
      entry_count_reg[slot] <= next_count;
    end
  end

  always @(posedge clk) begin
    if (decide) begin
      entry_offset_reg[slot] <= next_offset;
      entry_seed_reg[slot]   <= next_seed;
      entry_mask_reg[slot]   <= next_mask;
    end
  end

  // Read ahead. The slot moves on every step, and a step writes only the slot it leaves, whose
  // updated entry becomes the one before. A clear empties both copies like the table.
  wire [5:0] slot_next = slot + 6'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_count_reg <= 4'd0;
      prev_count_reg <= 4'd0;
    end else if (step) begin
      slot_count_reg <= clear ? 4'd0 : entry_count_reg[slot_next];
      prev_count_reg <= clear ? 4'd0 : decide ? next_count : slot_count_reg;
    end else if (clear) begin
      slot_count_reg <= 4'd0;
      prev_count_reg <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      slot_offset_reg <= entry_offset_reg[slot_next];
      slot_seed_reg   <= entry_seed_reg[slot_next];
      slot_mask_reg   <= entry_mask_reg[slot_next];
      prev_offset_reg <= decide ? next_offset : slot_offset_reg;
      prev_seed_reg   <= decide ? next_seed : slot_seed_reg;
      prev_mask_reg   <= decide ? next_mask : slot_mask_reg;
    end
  end

  assign cur_offset  = next_offset;
  assign cur_seed    = next_seed;
  assign cur_mask    = next_mask;
  assign cur_count   = next_count;
  assign prev_offset = prev_offset_reg;
  assign prev_seed   = prev_seed_reg;
  assign prev_mask   = prev_mask_reg;
  assign prev_count  = prev_count_reg;

endmodule
