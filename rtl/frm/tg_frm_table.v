`include "tg_defs.vh"

// Hunt table of one polarization. Each of the 64 slots of a superframe remembers the header
// position last hit there and for how many superframes in a row it repeated. The updated entry
// of the current slot and the stored entry of the slot before it go to the pair check. Both
// entries are read into registers a step ahead, so the decision starts from flops rather than
// from a 64-way read.
module tg_frm_table #(
    parameter NS = 128
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      step,
    input  wire                      decide,
    input  wire                      clear,
    input  wire [               5:0] slot,
    input  wire [`TG_NSYM(NS)*4-1:0] hits,
    output wire [`TG_LANE_W(NS)-1:0] cur_offset,
    output wire                      cur_seed,
    output wire [               1:0] cur_mask,
    output wire [               3:0] cur_count,
    output wire [`TG_LANE_W(NS)-1:0] prev_offset,
    output wire                      prev_seed,
    output wire [               1:0] prev_mask,
    output wire [               3:0] prev_count
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LANE_W = `TG_LANE_W(NS);
  localparam SLOTS = `TG_BLOCKS;
  localparam PAIRS = NSYM * 2;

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

  wire [1:0] entry_hits = hits[{slot_offset_reg, slot_seed_reg, 1'b0}+:2];
  wire [1:0] entry_keep = entry_hits & slot_mask_reg;
  wire entry_repeats = (slot_count_reg != 4'd0) && (entry_keep != 2'd0);

  // First hit in offset-then-seed order, a tree of 2:1 picks that prefers the lower half
  localparam LOG_PAIRS = LANE_W + 1;

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LOG_PAIRS; level = level + 1) begin : g_pick
      localparam NODES = PAIRS >> level;
      wire [          NODES-1:0] found;
      wire [NODES*LOG_PAIRS-1:0] pick;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          localparam [LOG_PAIRS-1:0] PAIR = node;
          assign found[node] = hits[2*node+:2] != 2'd0;
          assign pick[node*LOG_PAIRS+:LOG_PAIRS] = PAIR;
        end else begin : g_merge
          wire left = g_pick[level-1].found[2*node];
          wire right = g_pick[level-1].found[2*node+1];
          assign found[node] = left | right;
          assign pick[node*LOG_PAIRS+:LOG_PAIRS] = left ?
              g_pick[level-1].pick[(2*node)*LOG_PAIRS+:LOG_PAIRS] :
              g_pick[level-1].pick[(2*node+1)*LOG_PAIRS+:LOG_PAIRS];
        end
      end
    end
  endgenerate

  wire first_any = g_pick[LOG_PAIRS].found[0];
  wire [LANE_W:0] first_pair = g_pick[LOG_PAIRS].pick;

  wire [1:0] first_mask = hits[{first_pair, 1'b0}+:2];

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
    end else if (first_any) begin
      next_offset = first_pair[LANE_W:1];
      next_seed   = first_pair[0];
      next_mask   = first_mask;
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
