`include "tg_defs.vh"

// Elastic re-packer between the timing loop and the symbol-rate units. The write side appends the
// NSYM - 1 to NSYM + 1 pairs of a loop vector, and the read side runs every cycle on the free clock
// and takes the NSYM oldest pairs whenever that many are held. The buffer is kept packed from
// entry 0, so a read is a fixed shift. Only the write needs a variable position, and we get it by
// rotating the incoming pairs across NS lanes by the write position, after which entry k always
// takes lane k mod NS.
module tg_tr_repack #(
    parameter NS = 128
) (
    input  wire                         clk,
    input  wire                         clear,
    input  wire                         wr_en,
    input  wire [   $clog2(NS/2+2)-1:0] wr_count,
    input  wire [(NS/2+1)*4*`TG_CW-1:0] wr_pairs,
    input  wire                         wr_suspect,
    output reg                          out_valid,
    output reg                          out_suspect,
    output wire [        NS*`TG_CW-1:0] out_x_data,
    output wire [        NS*`TG_CW-1:0] out_y_data,
    output reg                          overflow,
    output reg                          underflow,
    output wire [                  8:0] fill
);

  localparam NSYM = NS / 2;
  localparam SLOTS = NSYM + 1;
  localparam LANES = NS;
  localparam LOG_LANES = $clog2(LANES);
  localparam CNT_W = $clog2(NSYM + 2);
  localparam CW = `TG_CW;
  localparam PAIR_W = 4 * CW;
  localparam ENTRY_W = PAIR_W + 1;
  localparam DEPTH = 5 * NSYM / 2 + 8;
  localparam FILL_W = 9;
  localparam MIN_PER_WINDOW = 1000;

  genvar k;
  genvar s;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];

  localparam [FILL_W-1:0] NSYM_FILL = NSYM[FILL_W-1:0];
  localparam [FILL_W:0] DEPTH_WIDE = DEPTH[FILL_W:0];

  // The read decision and the write position for the next cycle are registered with the fill
  reg                     read_reg;
  reg  [      FILL_W-1:0] base_reg;
  wire                    read = read_reg;
  wire [      FILL_W-1:0] base = base_reg;
  wire [        FILL_W:0] count_wide = {{(FILL_W + 1 - CNT_W) {1'b0}}, wr_count};
  wire [        FILL_W:0] wanted = {1'b0, base} + (wr_en ? count_wide : {(FILL_W + 1) {1'b0}});
  wire                    too_many = wanted > DEPTH_WIDE;

  // Operation stage: the read and write of a cycle are decoded per entry and registered with the
  // incoming pairs, and the storage applies them one cycle later. The entry compares and the
  // rotator then each get a cycle of their own, and the read reaches each entry as its own move
  // flag rather than through one shared select.
  reg  [       DEPTH-1:0] move_reg;
  reg  [       DEPTH-1:0] append_reg;
  reg  [   LOG_LANES-1:0] turn_reg;
  reg  [SLOTS*PAIR_W-1:0] pairs_reg;
  reg                     suspect_reg;

  wire [       DEPTH-1:0] move;
  wire [       DEPTH-1:0] append;

  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_decode
      localparam [FILL_W:0] INDEX = k;
      wire [FILL_W:0] offset = INDEX - {1'b0, base};
      wire keep = INDEX < {1'b0, base};
      assign move[k]   = read && keep && (k + NSYM < DEPTH);
      assign append[k] = wr_en && !keep && (offset < count_wide);
    end
  endgenerate

  always @(posedge clk) begin
    if (clear) begin
      move_reg   <= {DEPTH{1'b0}};
      append_reg <= {DEPTH{1'b0}};
    end else begin
      move_reg   <= move;
      append_reg <= append;
    end
    turn_reg <= base[LOG_LANES-1:0];
    pairs_reg <= wr_pairs;
    suspect_reg <= wr_suspect;
  end

  // Rotation by the write position, one level per bit
  wire [LANES*PAIR_W-1:0] level[0:LOG_LANES];
  assign level[0] = {{((LANES - SLOTS) * PAIR_W) {1'b0}}, pairs_reg};

  generate
    for (s = 0; s < LOG_LANES; s = s + 1) begin : g_rotate
      localparam SHIFT_W = (1 << s) * PAIR_W;
      wire [LANES*PAIR_W-1:0] turned = {
        level[s][LANES*PAIR_W-SHIFT_W-1:0], level[s][LANES*PAIR_W-1:LANES*PAIR_W-SHIFT_W]
      };
      assign level[s+1] = turn_reg[s] ? turned : level[s];
    end
  endgenerate

  wire [LANES*PAIR_W-1:0] rotated = level[LOG_LANES];

  // Storage update: shift out a read, append the write behind what stays
  wire [NSYM*ENTRY_W-1:0] head_next;

  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
      wire [ENTRY_W-1:0] older = entry_reg[(k+NSYM<DEPTH)?k+NSYM : k];
      wire [PAIR_W-1:0] incoming = rotated[(k%LANES)*PAIR_W+:PAIR_W];
      wire [ENTRY_W-1:0] updated = move_reg[k] ? older :
          append_reg[k] ? {suspect_reg, incoming} : entry_reg[k];

      always @(posedge clk) begin
        entry_reg[k] <= updated;
      end

      if (k < NSYM) begin : g_head
        assign head_next[k*ENTRY_W+:ENTRY_W] = updated;
      end
    end
  endgenerate

  wire [FILL_W-1:0] fill_next = too_many ? DEPTH_WIDE[FILL_W-1:0] : wanted[FILL_W-1:0];
  wire              read_next = fill_next >= NSYM_FILL;

  // The port takes a copy of the fill that nothing else reads, because synthesis would share a
  // fill register with the read base, and its fan-out inside the unit would use up the output budget.
  (* keep *) reg [FILL_W-1:0] fill_out_reg;

  always @(posedge clk) begin
    if (clear) begin
      fill_out_reg <= {FILL_W{1'b0}};
    end else begin
      fill_out_reg <= fill_next;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      read_reg <= 1'b0;
      base_reg <= {FILL_W{1'b0}};
      overflow <= 1'b0;
    end else begin
      read_reg <= read_next;
      base_reg <= read_next ? fill_next - NSYM_FILL : fill_next;
      overflow <= too_many;
    end
  end

  // Output vector. It takes the oldest entries as they are being stored, because the storage
  // lags the read decision by the operation stage and a read must still leave in the next cycle.
  reg [PAIR_W*NSYM-1:0] out_reg;
  integer m;
  reg any_suspect;
  always @(*) begin
    any_suspect = 1'b0;
    for (m = 0; m < NSYM; m = m + 1) begin
      any_suspect = any_suspect | head_next[m*ENTRY_W+PAIR_W];
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      out_valid   <= 1'b0;
      out_suspect <= 1'b0;
    end else begin
      out_valid   <= read;
      out_suspect <= read && any_suspect;
    end
    for (m = 0; m < NSYM; m = m + 1) begin
      out_reg[m*PAIR_W+:PAIR_W] <= head_next[m*ENTRY_W+:PAIR_W];
    end
  end

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_lanes
      wire [PAIR_W-1:0] pair = out_reg[k*PAIR_W+:PAIR_W];
      assign out_x_data[(2*k)*CW+:CW]   = pair[0*CW+:CW];
      assign out_x_data[(2*k+1)*CW+:CW] = pair[1*CW+:CW];
      assign out_y_data[(2*k)*CW+:CW]   = pair[2*CW+:CW];
      assign out_y_data[(2*k+1)*CW+:CW] = pair[3*CW+:CW];
    end
  endgenerate

  // Rate monitor: fewer than 1,000 vectors in a 1,024-cycle window after the first output
  reg [ 9:0] cycle_reg;
  reg [10:0] emitted_reg;
  reg        started_reg;
  reg        armed_reg;

  always @(posedge clk) begin
    if (clear) begin
      cycle_reg   <= 10'd0;
      emitted_reg <= 11'd0;
      started_reg <= 1'b0;
      armed_reg   <= 1'b0;
      underflow   <= 1'b0;
    end else begin
      cycle_reg <= cycle_reg + 10'd1;
      underflow <= 1'b0;
      if (read) begin
        started_reg <= 1'b1;
      end
      if (cycle_reg == 10'd1023) begin
        emitted_reg <= 11'd0;
        armed_reg   <= started_reg || read;
        underflow   <= armed_reg && (emitted_reg + {10'd0, read} < MIN_PER_WINDOW);
      end else begin
        emitted_reg <= emitted_reg + {10'd0, read};
      end
    end
  end

  assign fill = fill_out_reg;

endmodule
