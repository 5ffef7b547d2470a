`include "tg_defs.vh"

// Differential header hunt of one polarization. For every lane offset, seed and conjugation it
// counts the differential quadrants of a two-vector window that match the first HUNT_LEN known
// differences, and it flags a hit where the count, scaled to NSYM, reaches the threshold. A
// compare tree then picks the hit with the highest count, one tree level per step, and the hits
// travel alongside it, with the near hits that the header check in lock also accepts. The
// pipeline advances on valid input vectors only.
module tg_frm_hunt #(
    parameter NS = 128,
    parameter COUNT_BITS = (NS < 32) ? $clog2(NS / 2) + 1 : 5
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           step,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_data,
    input  wire [                    7:0] cfg_hunt_thresh,
    output wire [     `TG_NSYM(NS)*4-1:0] hits,
    output wire [     `TG_NSYM(NS)*4-1:0] near_hits,
    output wire                           best_any,
    output wire [       `TG_LANE_W(NS):0] best_pair,
    output wire [        COUNT_BITS-1:0] best_count,
    output wire [`TG_NSYM(NS)*4*COUNT_BITS-1:0] counts
);

  localparam NSYM = `TG_NSYM(NS);
  localparam HUNT_LEN = (NSYM < 16) ? NSYM : 16;
  localparam HALF = HUNT_LEN / 2;
  localparam SPAN = NSYM + HUNT_LEN - 1;
  localparam SCALE_LOG2 = $clog2(NSYM / HUNT_LEN);
  localparam COUNT_W = $clog2(HUNT_LEN) + 1;
  localparam TOTAL_W = COUNT_W + SCALE_LOG2 + 1;
  localparam HYPS = 4;

  wire [NSYM*2-1:0] header_x;
  wire [NSYM*2-1:0] header_y;
  // Only the pilots of blocks 1 and 63 take part in the hunt
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TG_BLOCKS*2-3:0] pilots_x;
  wire [`TG_BLOCKS*2-3:0] pilots_y;
  /* verilator lint_on UNUSEDSIGNAL */

  tg_frm_lfsr #(
      .NS  (NS),
      .SEED(`TG_LFSR_SEED_X)
  ) u_lfsr_x (
      .header_bits(header_x),
      .pilot_bits (pilots_x)
  );

  tg_frm_lfsr #(
      .NS  (NS),
      .SEED(`TG_LFSR_SEED_Y)
  ) u_lfsr_y (
      .header_bits(header_y),
      .pilot_bits (pilots_y)
  );

  // Known differences, index m = 1..NSYM, for hypothesis h = {seed, conj}. The last one
  // reaches from the final header symbol to the pilot of block 1, and only a hunt length of
  // NSYM uses it.
  wire [NSYM*2+1:0] known_x = {pilots_x[1:0], header_x};
  wire [NSYM*2+1:0] known_y = {pilots_y[1:0], header_y};
  reg [NSYM*2+1:0] target[0:HYPS-1];
  reg [1:0] quad_a;
  reg [1:0] quad_b;
  reg [1:0] diff;
  integer h;
  integer m;

  always @* begin
    for (h = 0; h < HYPS; h = h + 1) begin
      target[h] = {NSYM * 2 + 2{1'b0}};
      for (m = 1; m <= NSYM; m = m + 1) begin
        if (h >= 2) begin
          quad_a = {known_y[2*m+1], known_y[2*m] ^ known_y[2*m+1]};
          quad_b = {known_y[2*m-1], known_y[2*m-2] ^ known_y[2*m-1]};
        end else begin
          quad_a = {known_x[2*m+1], known_x[2*m] ^ known_x[2*m+1]};
          quad_b = {known_x[2*m-1], known_x[2*m-2] ^ known_x[2*m-1]};
        end
        diff = quad_a - quad_b;
        target[h][2*m+:2] = h[0] ? (2'd0 - diff) : diff;
      end
    end
  end

  // The pilot before the header, one vector earlier at the same lane, must differ from header
  // symbol 0 by the known step too. It tells a header from its neighbors where the known
  // differences alone repeat.
  wire [1:0] last_bits_x = pilots_x[`TG_BLOCKS*2-3-:2];
  wire [1:0] last_bits_y = pilots_y[`TG_BLOCKS*2-3-:2];
  wire [1:0] before_x = {last_bits_x[1], last_bits_x[0] ^ last_bits_x[1]};
  wire [1:0] before_y = {last_bits_y[1], last_bits_y[0] ^ last_bits_y[1]};
  wire [1:0] first_x = {header_x[1], header_x[0] ^ header_x[1]};
  wire [1:0] first_y = {header_y[1], header_y[0] ^ header_y[1]};
  wire [1:0] step_x = first_x - before_x;
  wire [1:0] step_y = first_y - before_y;
  wire [7:0] step_target = {2'd0 - step_y, step_y, 2'd0 - step_x, step_x};

  // Differential quadrants of the newest vector
  reg [NSYM*2-1:0] quad_now;
  reg [NSYM*2-1:0] diff_now;
  integer lane;

  always @* begin
    for (lane = 0; lane < NSYM; lane = lane + 1) begin
      quad_now[2*lane+1] = in_data[lane*`TG_CW+`TG_CW-1];
      quad_now[2*lane]   = in_data[lane*`TG_CW+`TG_CW-1] ^ in_data[lane*`TG_CW+`TG_DW-1];
    end
  end

  reg [1:0] quad_last_reg;
  reg [NSYM*2-1:0] diff_cur_reg;
  reg [NSYM*2-1:0] diff_prev_reg;
  reg [NSYM*2-1:0] quad_cur_reg;
  reg [NSYM*2-1:0] quad_prev_reg;
  reg [NSYM*2-1:0] quad_prev2_reg;

  always @* begin
    diff_now[1:0] = quad_now[1:0] - quad_last_reg;
    for (lane = 1; lane < NSYM; lane = lane + 1) begin
      diff_now[2*lane+:2] = quad_now[2*lane+:2] - quad_now[2*lane-2+:2];
    end
  end

  // Symbols before the first vector count as quadrant 0
  always @(posedge clk) begin
    if (!rst_n) begin
      quad_last_reg  <= 2'd0;
      diff_cur_reg   <= {NSYM * 2{1'b0}};
      diff_prev_reg  <= {NSYM * 2{1'b0}};
      quad_cur_reg   <= {NSYM * 2{1'b0}};
      quad_prev_reg  <= {NSYM * 2{1'b0}};
      quad_prev2_reg <= {NSYM * 2{1'b0}};
    end else if (step) begin
      quad_last_reg  <= quad_now[NSYM*2-1-:2];
      diff_cur_reg   <= diff_now;
      diff_prev_reg  <= diff_cur_reg;
      quad_cur_reg   <= quad_now;
      quad_prev_reg  <= quad_cur_reg;
      quad_prev2_reg <= quad_prev_reg;
    end
  end

  // One-hot quadrant of every window position that an offset reaches
  wire [NSYM*4-1:0] window = {diff_cur_reg, diff_prev_reg};
  reg [SPAN*4+3:0] window_is;
  integer position;

  always @* begin
    window_is[3:0] = 4'd0;
    for (position = 1; position <= SPAN; position = position + 1) begin
      window_is[4*position+:4] = 4'd1 << window[2*position+:2];
    end
  end

  // Partial counts over the two halves of the hunt length
  reg [NSYM*HYPS*COUNT_W-1:0] part_a;
  reg [NSYM*HYPS*COUNT_W-1:0] part_b;
  reg [NSYM*HYPS*COUNT_W-1:0] part_a_reg;
  reg [NSYM*HYPS*COUNT_W-1:0] part_b_reg;
  reg [NSYM*HYPS-1:0] pilot_match;
  reg [NSYM*HYPS-1:0] pilot_match_reg;
  reg [NSYM*HYPS-1:0] adjacent;
  reg [NSYM*HYPS-1:0] adjacent_reg;
  reg [1:0] lane_step;
  reg [COUNT_W-1:0] count_a;
  reg [COUNT_W-1:0] count_b;
  reg [3:0] is_at;
  reg [HUNT_LEN:1] match;
  integer offset;

  always @* begin
    for (offset = 0; offset < NSYM; offset = offset + 1) begin
      lane_step = quad_prev_reg[2*offset+:2] - quad_prev2_reg[2*offset+:2];
      for (h = 0; h < HYPS; h = h + 1) begin
        count_a = {COUNT_W{1'b0}};
        count_b = {COUNT_W{1'b0}};
        for (m = 1; m <= HUNT_LEN; m = m + 1) begin
          is_at = window_is[4*(offset+m)+:4];
          match[m] = is_at[target[h][2*m+:2]];
          if (m <= HALF) begin
            count_a = count_a + {{(COUNT_W - 1) {1'b0}}, match[m]};
          end else begin
            count_b = count_b + {{(COUNT_W - 1) {1'b0}}, match[m]};
          end
        end
        part_a[(offset*HYPS+h)*COUNT_W+:COUNT_W] = count_a;
        part_b[(offset*HYPS+h)*COUNT_W+:COUNT_W] = count_b;

        // Two neighboring differences missed, the pilot term first, as one wrong symbol leaves them
        pilot_match[offset*HYPS+h] = (lane_step == step_target[2*h+:2]);
        adjacent[offset*HYPS+h] = !pilot_match[offset*HYPS+h] && !match[1];
        for (m = 1; m < HUNT_LEN; m = m + 1) begin
          adjacent[offset*HYPS+h] = adjacent[offset*HYPS+h] || (!match[m] && !match[m+1]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      part_a_reg <= {NSYM * HYPS * COUNT_W{1'b0}};
      part_b_reg <= {NSYM * HYPS * COUNT_W{1'b0}};
      pilot_match_reg <= {NSYM * HYPS{1'b0}};
      adjacent_reg <= {NSYM * HYPS{1'b0}};
    end else if (step) begin
      part_a_reg <= part_a;
      part_b_reg <= part_b;
      pilot_match_reg <= pilot_match;
      adjacent_reg <= adjacent;
    end
  end

  // Threshold compare on the count scaled to NSYM and the pilot before, hit bit
  // (offset*4 + seed*2 + conj)
  reg [NSYM*4-1:0] hits_reg;
  reg [NSYM*4-1:0] hits_next;
  reg [NSYM*4-1:0] near_reg;
  reg [NSYM*4-1:0] near_next;
  reg [COUNT_W:0] agreed;
  reg [NSYM*HYPS*COUNT_W-1:0] count_reg;
  reg [NSYM*HYPS*COUNT_W-1:0] count_next;
  reg [TOTAL_W-1:0] total;
  integer index;

  always @* begin
    for (index = 0; index < NSYM * HYPS; index = index + 1) begin
      total = {{(TOTAL_W - COUNT_W) {1'b0}}, part_a_reg[index*COUNT_W+:COUNT_W]} +
          {{(TOTAL_W - COUNT_W) {1'b0}}, part_b_reg[index*COUNT_W+:COUNT_W]};
      count_next[index*COUNT_W+:COUNT_W] = total[COUNT_W-1:0];

      // At most one known symbol of the window wrong: one missed difference, or two neighbors
      agreed = {1'b0, total[COUNT_W-1:0]} + {{COUNT_W{1'b0}}, pilot_match_reg[index]};
      near_next[index] = (agreed >= HUNT_LEN[COUNT_W:0]) ||
          ((agreed == HUNT_LEN[COUNT_W:0] - 1'b1) && adjacent_reg[index]);

      total = total << SCALE_LOG2;
      hits_next[index] = ({8'd0, total} >= {{TOTAL_W{1'b0}}, cfg_hunt_thresh}) && pilot_match_reg[index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hits_reg  <= {NSYM * 4{1'b0}};
      near_reg  <= {NSYM * 4{1'b0}};
      count_reg <= {NSYM * HYPS * COUNT_W{1'b0}};
    end else if (step) begin
      hits_reg  <= hits_next;
      near_reg  <= near_next;
      count_reg <= count_next;
    end
  end

  // Best hit, one registered level of 2:1 compares per step. The unscaled count orders the hits
  // like the scaled one, and the left child wins a tie.
  localparam LEAVES = NSYM * HYPS;
  localparam LEVELS = $clog2(LEAVES);
  localparam PAIR_W = LEVELS - 1;

  // Best count at the last offset of the previous vector, taken from the tree at offset level
  // and delayed to meet the root of the next vector. Offset 0 is its neighbor one symbol later.
  wire edge_found;
  wire [COUNT_W-1:0] edge_count;
  reg [LEVELS-3:0] edge_found_reg;
  reg [(LEVELS-2)*COUNT_W-1:0] edge_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_found_reg <= {(LEVELS - 2) {1'b0}};
      edge_count_reg <= {(LEVELS - 2) * COUNT_W{1'b0}};
    end else if (step) begin
      edge_found_reg <= {edge_found_reg[LEVELS-4:0], g_best[2].found[NSYM-1]};
      edge_count_reg <= {
          edge_count_reg[(LEVELS-3)*COUNT_W-1:0], g_best[2].count[(NSYM-1)*COUNT_W+:COUNT_W]
      };
    end
  end

  assign edge_found = edge_found_reg[LEVELS-3];
  assign edge_count = edge_count_reg[(LEVELS-3)*COUNT_W+:COUNT_W];

  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_best
      localparam NODES = LEAVES >> level;
      wire [NODES-1:0] found;
      wire [NODES*COUNT_W-1:0] count;
      wire [NODES*PAIR_W-1:0] pick;
      wire [NSYM*4-1:0] hits_at;
      wire [NSYM*4-1:0] near_at;
      if (level == 0) begin : g_leaf
        assign found   = hits_reg;
        assign count   = count_reg;
        assign hits_at = hits_reg;
        assign near_at = near_reg;
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          localparam integer PAIR = node / 2;
          assign pick[node*PAIR_W+:PAIR_W] = PAIR[PAIR_W-1:0];
        end
      end else begin : g_level
        reg [NODES-1:0] node_found_reg;
        reg [NODES*COUNT_W-1:0] node_count_reg;
        reg [NODES*PAIR_W-1:0] node_pick_reg;
        reg [NSYM*4-1:0] node_hits_reg;
        reg [NSYM*4-1:0] node_near_reg;
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire left_found = g_best[level-1].found[2*node];
          wire right_found = g_best[level-1].found[2*node+1];
          wire [COUNT_W-1:0] left_count = g_best[level-1].count[(2*node)*COUNT_W+:COUNT_W];
          wire [COUNT_W-1:0] right_count = g_best[level-1].count[(2*node+1)*COUNT_W+:COUNT_W];
          wire take_left = left_found && (!right_found || (left_count >= right_count));

          always @(posedge clk) begin
            if (!rst_n) begin
              node_found_reg[node] <= 1'b0;
              node_count_reg[node*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
              node_pick_reg[node*PAIR_W+:PAIR_W] <= {PAIR_W{1'b0}};
            end else if (step) begin
              node_found_reg[node] <= left_found || right_found;
              node_count_reg[node*COUNT_W+:COUNT_W] <= take_left ? left_count : right_count;
              node_pick_reg[node*PAIR_W+:PAIR_W] <= take_left ?
                  g_best[level-1].pick[(2*node)*PAIR_W+:PAIR_W] :
                  g_best[level-1].pick[(2*node+1)*PAIR_W+:PAIR_W];
            end
          end
        end

        // At the root a strictly better hit at the last offset of the previous vector voids the
        // pick. Both children are compared with it in parallel, so the stage keeps one compare.
        if (level == LEVELS) begin : g_root
          wire left_found = g_best[level-1].found[0];
          wire right_found = g_best[level-1].found[1];
          wire [COUNT_W-1:0] left_count = g_best[level-1].count[0+:COUNT_W];
          wire [COUNT_W-1:0] right_count = g_best[level-1].count[COUNT_W+:COUNT_W];
          wire edge_beats_left = !left_found || (edge_count > left_count);
          wire edge_beats_right = !right_found || (edge_count > right_count);
          reg void_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              void_reg <= 1'b0;
            end else if (step) begin
              void_reg <= edge_found && (g_node[0].take_left ? edge_beats_left : edge_beats_right);
            end
          end
        end

        // Hits travel with the tree
        always @(posedge clk) begin
          if (!rst_n) begin
            node_hits_reg <= {NSYM * 4{1'b0}};
            node_near_reg <= {NSYM * 4{1'b0}};
          end else if (step) begin
            node_hits_reg <= g_best[level-1].hits_at;
            node_near_reg <= g_best[level-1].near_at;
          end
        end

        assign found   = node_found_reg;
        assign count   = node_count_reg;
        assign pick    = node_pick_reg;
        assign hits_at = node_hits_reg;
        assign near_at = node_near_reg;
      end
    end
  endgenerate

  assign hits       = g_best[LEVELS].hits_at;
  assign near_hits  = g_best[LEVELS].near_at;
  assign best_any   = g_best[LEVELS].found[0] && !g_best[LEVELS].g_level.g_root.void_reg;
  assign best_pair  = g_best[LEVELS].pick;
  assign best_count = g_best[LEVELS].count;
  assign counts     = count_reg;

endmodule
