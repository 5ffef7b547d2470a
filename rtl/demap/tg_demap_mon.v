`include "tg_defs.vh"

// Signal quality monitor over windows of 2^W data blocks. Each block adds the squared
// decisions, errors and samples and the first two moments of the distance to the decision
// threshold over lanes 1..NSYM/2 of both polarizations. A power-of-two sample count turns the
// means into shifts, and the dB results come from base-2 logarithms, so no divider is needed.
module tg_demap_mon #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           clear,
    input  wire                           in_valid,
    input  wire                           mode,
    input  wire [                    4:0] cfg_mon_win_log2,
    // Lane 0 and the upper half of the lanes are not monitored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                           mon_valid,
    output wire [                   15:0] mon_snr_db,
    output wire [                   15:0] mon_q_db,
    output wire [                   15:0] mon_evm
);

  localparam NSYM = `TG_NSYM(NS);
  localparam HALF_W = `TG_CW / 2;
  localparam LANES = NSYM / 2;
  localparam COMPS = LANES * 4;
  localparam GROUP = 4;
  localparam GROUPS = (COMPS + GROUP - 1) / GROUP;
  localparam ACC_W = 48;
  // Every square is at most 2048^2, so 23 bits hold it and the sums above are no wider than
  // their largest value
  localparam SQ_W = 23;
  localparam LOG_NC_BASE = $clog2(NSYM) + 1;
  localparam MAX_WIN = 16;
  localparam LEVEL_QPSK = `TG_QPSK_LEVEL;
  localparam LEVEL_INNER = `TG_QAM16_LEVEL;
  localparam LEVEL_OUTER = 3 * `TG_QAM16_LEVEL;
  localparam THRESHOLD = 2 * `TG_QAM16_LEVEL;
  localparam DB_SCALE = 3083;

  // Components of the monitored lanes, registered with the mode before the decisions, so that
  // no port reaches the folding arithmetic
  wire signed [HALF_W-1:0] in_comp[0:COMPS-1];
  reg signed [HALF_W-1:0] comp_reg[0:COMPS-1];
  reg mode_reg;
  reg valid_0_reg;
  integer in_index;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign in_comp[4*g]   = in_x_data[(g+1)*`TG_CW+:HALF_W];
      assign in_comp[4*g+1] = in_x_data[(g+1)*`TG_CW+HALF_W+:HALF_W];
      assign in_comp[4*g+2] = in_y_data[(g+1)*`TG_CW+:HALF_W];
      assign in_comp[4*g+3] = in_y_data[(g+1)*`TG_CW+HALF_W+:HALF_W];
    end
  endgenerate

  always @(posedge clk) begin
    mode_reg <= mode;
    for (in_index = 0; in_index < COMPS; in_index = in_index + 1) begin
      comp_reg[in_index] <= in_comp[in_index];
    end
  end

  // Decision, error and folded distance
  localparam WIDE_W = HALF_W + 2;
  localparam FOLD_W = HALF_W;
  reg signed [WIDE_W-1:0] wide;
  reg signed [WIDE_W-1:0] magnitude;
  reg signed [WIDE_W-1:0] level;
  reg signed [WIDE_W-1:0] decision_next[0:COMPS-1];
  reg signed [WIDE_W-1:0] error_next[0:COMPS-1];
  reg signed [WIDE_W-1:0] fold_next[0:COMPS-1];
  integer comp_index;
  integer reg_index;
  integer square_index;
  integer member;
  integer group_index;

  always @* begin
    for (comp_index = 0; comp_index < COMPS; comp_index = comp_index + 1) begin
      wide      = {{2{comp_reg[comp_index][HALF_W-1]}}, comp_reg[comp_index]};
      magnitude = (wide < 0) ? -wide : wide;
      if (mode_reg == `TG_MODE_16QAM) begin
        level = (magnitude >= THRESHOLD) ? LEVEL_OUTER : LEVEL_INNER;
        fold_next[comp_index] = (magnitude >= THRESHOLD) ? magnitude - THRESHOLD : THRESHOLD - magnitude;
      end else begin
        level = LEVEL_QPSK;
        fold_next[comp_index] = magnitude;
      end
      decision_next[comp_index] = (wide < 0) ? -level : level;
      error_next[comp_index]    = wide - decision_next[comp_index];
    end
  end

  // Decisions stay within +-687 and errors within +-1536, so 12 bits hold them exactly
  reg signed [HALF_W-1:0] decision_reg[0:COMPS-1];
  reg signed [HALF_W-1:0] error_reg[0:COMPS-1];
  reg signed [HALF_W-1:0] sample_reg[0:COMPS-1];
  reg [FOLD_W-1:0] fold_reg[0:COMPS-1];
  reg valid_1_reg;

  always @(posedge clk) begin
    for (reg_index = 0; reg_index < COMPS; reg_index = reg_index + 1) begin
      decision_reg[reg_index] <= decision_next[reg_index][HALF_W-1:0];
      error_reg[reg_index]    <= error_next[reg_index][HALF_W-1:0];
      sample_reg[reg_index]   <= comp_reg[reg_index];
      fold_reg[reg_index]     <= fold_next[reg_index][FOLD_W-1:0];
    end
  end

  // Squares
  reg [SQ_W-1:0] decision_sq_reg[0:COMPS-1];
  reg [SQ_W-1:0] error_sq_reg[0:COMPS-1];
  reg [SQ_W-1:0] sample_sq_reg[0:COMPS-1];
  reg [SQ_W-1:0] fold_sq_reg[0:COMPS-1];
  reg [FOLD_W-1:0] fold_2_reg[0:COMPS-1];
  reg valid_2_reg;

  always @(posedge clk) begin
    for (square_index = 0; square_index < COMPS; square_index = square_index + 1) begin
      decision_sq_reg[square_index] <= decision_reg[square_index] * decision_reg[square_index];
      error_sq_reg[square_index]    <= error_reg[square_index] * error_reg[square_index];
      sample_sq_reg[square_index]   <= sample_reg[square_index] * sample_reg[square_index];
      fold_sq_reg[square_index]     <= fold_reg[square_index] * fold_reg[square_index];
      fold_2_reg[square_index]      <= fold_reg[square_index];
    end
  end

  // Lane sums. Each square is summed as a low half of SPLIT bits and a high half in two trees,
  // which meet only in the window accumulator. With the whole square in one tree, synthesis built
  // every stage as one long chain of full adders, and the stages missed the clock at full size.
  // Part 2f of a stage is the low half of field f and part 2f+1 its high half, with the fields
  // P, E, Y, S1 and S2 in that order.
  localparam SPLIT = 12;
  localparam FIELDS = 5;
  localparam PARTS = 2 * FIELDS;
  localparam GROUP_SUM_W = SPLIT + 2;
  localparam PAIR = 2;
  localparam PAIRS = (GROUPS + PAIR - 1) / PAIR;
  localparam PAIR_SUM_W = GROUP_SUM_W + 1;
  localparam QUAD = 4;
  localparam QUADS = (PAIRS + QUAD - 1) / QUAD;
  localparam QUAD_SUM_W = PAIR_SUM_W + 2;
  localparam BLOCK_SUM_W = QUAD_SUM_W + $clog2(QUADS);

  reg [SPLIT-1:0] term[0:COMPS*PARTS-1];
  integer term_index;

  always @* begin
    for (term_index = 0; term_index < COMPS; term_index = term_index + 1) begin
      term[term_index*PARTS]   = decision_sq_reg[term_index][SPLIT-1:0];
      term[term_index*PARTS+1] = {1'b0, decision_sq_reg[term_index][SQ_W-1:SPLIT]};
      term[term_index*PARTS+2] = error_sq_reg[term_index][SPLIT-1:0];
      term[term_index*PARTS+3] = {1'b0, error_sq_reg[term_index][SQ_W-1:SPLIT]};
      term[term_index*PARTS+4] = sample_sq_reg[term_index][SPLIT-1:0];
      term[term_index*PARTS+5] = {1'b0, sample_sq_reg[term_index][SQ_W-1:SPLIT]};
      term[term_index*PARTS+6] = fold_2_reg[term_index];
      term[term_index*PARTS+7] = {SPLIT{1'b0}};
      term[term_index*PARTS+8] = fold_sq_reg[term_index][SPLIT-1:0];
      term[term_index*PARTS+9] = {1'b0, fold_sq_reg[term_index][SQ_W-1:SPLIT]};
    end
  end

  // groups of four components
  reg [GROUP_SUM_W-1:0] group_next[0:GROUPS*PARTS-1];
  reg [GROUP_SUM_W-1:0] group_reg[0:GROUPS*PARTS-1];
  reg valid_3_reg;
  integer grp;
  integer part;

  always @* begin
    for (grp = 0; grp < GROUPS; grp = grp + 1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        group_next[grp*PARTS+part] = {GROUP_SUM_W{1'b0}};
        for (member = grp * GROUP; member < grp * GROUP + GROUP; member = member + 1) begin
          if (member < COMPS) begin
            group_next[grp*PARTS+part] = group_next[grp*PARTS+part] + {2'd0, term[member*PARTS+part]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (group_index = 0; group_index < GROUPS * PARTS; group_index = group_index + 1) begin
      group_reg[group_index] <= group_next[group_index];
    end
  end

  // pairs of groups
  reg [PAIR_SUM_W-1:0] pair_next[0:PAIRS*PARTS-1];
  reg [PAIR_SUM_W-1:0] pair_reg[0:PAIRS*PARTS-1];
  reg valid_p_reg;
  integer pair;
  integer pair_member;
  integer pair_index;

  always @* begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        pair_next[pair*PARTS+part] = {PAIR_SUM_W{1'b0}};
        for (
            pair_member = pair * PAIR;
            pair_member < pair * PAIR + PAIR;
            pair_member = pair_member + 1
        ) begin
          if (pair_member < GROUPS) begin
            pair_next[pair*PARTS+part] = pair_next[pair*PARTS+part] +
                {1'b0, group_reg[pair_member*PARTS+part]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (pair_index = 0; pair_index < PAIRS * PARTS; pair_index = pair_index + 1) begin
      pair_reg[pair_index] <= pair_next[pair_index];
    end
  end

  // quads of pairs
  reg [QUAD_SUM_W-1:0] quad_next[0:QUADS*PARTS-1];
  reg [QUAD_SUM_W-1:0] quad_reg[0:QUADS*PARTS-1];
  reg valid_4_reg;
  integer quad;
  integer quad_member;
  integer quad_index;

  always @* begin
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      for (part = 0; part < PARTS; part = part + 1) begin
        quad_next[quad*PARTS+part] = {QUAD_SUM_W{1'b0}};
        for (
            quad_member = quad * QUAD;
            quad_member < quad * QUAD + QUAD;
            quad_member = quad_member + 1
        ) begin
          if (quad_member < PAIRS) begin
            quad_next[quad*PARTS+part] = quad_next[quad*PARTS+part] +
                {2'd0, pair_reg[quad_member*PARTS+part]};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (quad_index = 0; quad_index < QUADS * PARTS; quad_index = quad_index + 1) begin
      quad_reg[quad_index] <= quad_next[quad_index];
    end
  end

  // block sums, still in halves
  reg [BLOCK_SUM_W-1:0] block_next[0:PARTS-1];
  reg [BLOCK_SUM_W-1:0] block_reg[0:PARTS-1];
  reg valid_5_reg;
  integer block_quad;

  always @* begin
    for (part = 0; part < PARTS; part = part + 1) begin
      block_next[part] = {BLOCK_SUM_W{1'b0}};
      for (block_quad = 0; block_quad < QUADS; block_quad = block_quad + 1) begin
        block_next[part] = block_next[part] +
            {{(BLOCK_SUM_W - QUAD_SUM_W) {1'b0}}, quad_reg[block_quad*PARTS+part]};
      end
    end
  end

  always @(posedge clk) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      block_reg[part] <= block_next[part];
    end
  end

  // The halves meet in the accumulator's add
  wire [ACC_W-1:0] block_value[0:FIELDS-1];

  generate
    for (g = 0; g < FIELDS; g = g + 1) begin : g_field
      assign block_value[g] = {{(ACC_W - BLOCK_SUM_W - SPLIT) {1'b0}}, block_reg[2*g+1], {SPLIT{1'b0}}} +
          {{(ACC_W - BLOCK_SUM_W) {1'b0}}, block_reg[2*g]};
    end
  endgenerate

  wire [ACC_W-1:0] block_p = block_value[0];
  wire [ACC_W-1:0] block_e = block_value[1];
  wire [ACC_W-1:0] block_y = block_value[2];
  wire [ACC_W-1:0] block_s1 = block_value[3];
  wire [ACC_W-1:0] block_s2 = block_value[4];

  // Window accumulation
  wire [4:0] window_log2 = (cfg_mon_win_log2 > MAX_WIN) ? MAX_WIN[4:0] : cfg_mon_win_log2;
  wire [16:0] window_last = (17'd1 << window_log2) - 17'd1;
  reg [16:0] block_count_reg;
  reg [ACC_W-1:0] acc_p_reg;
  reg [ACC_W-1:0] acc_e_reg;
  reg [ACC_W-1:0] acc_y_reg;
  reg [ACC_W-1:0] acc_s1_reg;
  reg [ACC_W-1:0] acc_s2_reg;
  reg [ACC_W-1:0] win_p_reg;
  reg [ACC_W-1:0] win_e_reg;
  reg [ACC_W-1:0] win_y_reg;
  reg [ACC_W-1:0] win_s1_reg;
  reg [ACC_W-1:0] win_s2_reg;
  reg [4:0] win_log2_reg;
  reg win_valid_reg;
  wire window_end = valid_5_reg && (block_count_reg >= window_last);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_0_reg     <= 1'b0;
      valid_1_reg     <= 1'b0;
      valid_2_reg     <= 1'b0;
      valid_3_reg     <= 1'b0;
      valid_p_reg     <= 1'b0;
      valid_4_reg     <= 1'b0;
      valid_5_reg     <= 1'b0;
      block_count_reg <= 17'd0;
      acc_p_reg       <= {ACC_W{1'b0}};
      acc_e_reg       <= {ACC_W{1'b0}};
      acc_y_reg       <= {ACC_W{1'b0}};
      acc_s1_reg      <= {ACC_W{1'b0}};
      acc_s2_reg      <= {ACC_W{1'b0}};
      win_valid_reg   <= 1'b0;
    end else begin
      valid_0_reg   <= in_valid;
      valid_1_reg   <= valid_0_reg;
      valid_2_reg   <= valid_1_reg;
      valid_3_reg   <= valid_2_reg;
      valid_p_reg   <= valid_3_reg;
      valid_4_reg   <= valid_p_reg;
      valid_5_reg   <= valid_4_reg;
      win_valid_reg <= window_end;
      if (window_end) begin
        block_count_reg <= 17'd0;
        acc_p_reg       <= {ACC_W{1'b0}};
        acc_e_reg       <= {ACC_W{1'b0}};
        acc_y_reg       <= {ACC_W{1'b0}};
        acc_s1_reg      <= {ACC_W{1'b0}};
        acc_s2_reg      <= {ACC_W{1'b0}};
      end else if (valid_5_reg) begin
        block_count_reg <= block_count_reg + 17'd1;
        acc_p_reg       <= acc_p_reg + block_p;
        acc_e_reg       <= acc_e_reg + block_e;
        acc_y_reg       <= acc_y_reg + block_y;
        acc_s1_reg      <= acc_s1_reg + block_s1;
        acc_s2_reg      <= acc_s2_reg + block_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (window_end) begin
      win_p_reg    <= acc_p_reg + block_p;
      win_e_reg    <= acc_e_reg + block_e;
      win_y_reg    <= acc_y_reg + block_y;
      win_s1_reg   <= acc_s1_reg + block_s1;
      win_s2_reg   <= acc_s2_reg + block_s2;
      win_log2_reg <= window_log2;
    end
  end

  // Moments with 8 fractional bits: N_c = 2^(log2(NSYM) + 1 + W)
  wire [5:0] log_nc = LOG_NC_BASE[5:0] + {1'b0, win_log2_reg};
  // Only the low bits of the shifted sums can be set
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ACC_W+15:0] mean;
  reg [ACC_W+15:0] second;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [19:0] mean_reg;
  reg [39:0] second_reg;
  reg [ACC_W-1:0] p_1_reg;
  reg [ACC_W-1:0] e_1_reg;
  reg [ACC_W-1:0] y_1_reg;

  always @* begin
    if (log_nc >= 6'd8) begin
      mean = {16'd0, win_s1_reg} >> (log_nc - 6'd8);
    end else begin
      mean = {16'd0, win_s1_reg} << (6'd8 - log_nc);
    end
    if (log_nc >= 6'd16) begin
      second = {16'd0, win_s2_reg} >> (log_nc - 6'd16);
    end else begin
      second = {16'd0, win_s2_reg} << (6'd16 - log_nc);
    end
  end

  always @(posedge clk) begin
    mean_reg   <= mean[19:0];
    second_reg <= second[39:0];
    p_1_reg    <= win_p_reg;
    e_1_reg    <= win_e_reg;
    y_1_reg    <= win_y_reg;
  end

  // Mean squared from 10x10 partial products, two stages
  reg [19:0] high_sq_reg;
  reg [19:0] cross_reg;
  reg [19:0] low_sq_reg;
  reg [39:0] mean_sq_2_reg;
  reg [39:0] second_2_reg;
  reg [39:0] second_3_reg;
  reg [ACC_W-1:0] p_2_reg;
  reg [ACC_W-1:0] e_2_reg;
  reg [ACC_W-1:0] y_2_reg;
  reg [ACC_W-1:0] p_3_reg;
  reg [ACC_W-1:0] e_3_reg;
  reg [ACC_W-1:0] y_3_reg;

  always @(posedge clk) begin
    high_sq_reg   <= mean_reg[19:10] * mean_reg[19:10];
    cross_reg     <= mean_reg[19:10] * mean_reg[9:0];
    low_sq_reg    <= mean_reg[9:0] * mean_reg[9:0];
    mean_sq_2_reg <= {high_sq_reg, 20'd0} + {9'd0, cross_reg, 11'd0} + {20'd0, low_sq_reg};
    second_2_reg  <= second_reg;
    second_3_reg  <= second_2_reg;
    p_2_reg       <= p_1_reg;
    e_2_reg       <= e_1_reg;
    y_2_reg       <= y_1_reg;
    p_3_reg       <= p_2_reg;
    e_3_reg       <= e_2_reg;
    y_3_reg       <= y_2_reg;
  end

  wire [39:0] variance = (second_3_reg > mean_sq_2_reg) ? second_3_reg - mean_sq_2_reg : 40'd1;

  // Logarithms
  wire [13:0] log_p;
  wire [13:0] log_e;
  wire [13:0] log_y;
  wire [13:0] log_mean_sq;
  wire [13:0] log_var;

  tg_demap_log2 #(
      .IN_W(ACC_W)
  ) u_log_p (
      .clk      (clk),
      .value    (p_3_reg),
      .log_value(log_p)
  );

  tg_demap_log2 #(
      .IN_W(ACC_W)
  ) u_log_e (
      .clk      (clk),
      .value    (e_3_reg),
      .log_value(log_e)
  );

  tg_demap_log2 #(
      .IN_W(ACC_W)
  ) u_log_y (
      .clk      (clk),
      .value    (y_3_reg),
      .log_value(log_y)
  );

  tg_demap_log2 #(
      .IN_W(ACC_W)
  ) u_log_mean_sq (
      .clk      (clk),
      .value    ({8'd0, mean_sq_2_reg}),
      .log_value(log_mean_sq)
  );

  tg_demap_log2 #(
      .IN_W(ACC_W)
  ) u_log_var (
      .clk      (clk),
      .value    ({8'd0, variance}),
      .log_value(log_var)
  );

  // Differences of the logarithms, a stage ahead of their scaling, which missed the clock when
  // the two shared one
  function signed [14:0] log_diff;
    input [13:0] log_a;
    input [13:0] log_b;
    begin
      log_diff = $signed({1'b0, log_a}) - $signed({1'b0, log_b});
    end
  endfunction

  reg signed [14:0] snr_diff_reg;
  reg signed [14:0] q_diff_reg;
  reg signed [14:0] evm_diff_reg;

  always @(posedge clk) begin
    snr_diff_reg <= log_diff(log_p, log_e);
    q_diff_reg   <= log_diff(log_mean_sq, log_var);
    evm_diff_reg <= log_diff(log_e, log_y);
  end

  // dB x 256
  function [15:0] to_db;
    input signed [14:0] diff;
    reg signed [28:0] scaled;
    begin
      scaled = (diff * DB_SCALE + 29'sd512) >>> 10;
      if (scaled > 29'sd32767) begin
        to_db = 16'h7FFF;
      end else if (scaled < -29'sd32768) begin
        to_db = 16'h8000;
      end else begin
        to_db = scaled[15:0];
      end
    end
  endfunction

  reg [15:0] snr_reg;
  reg [15:0] q_reg;
  reg [15:0] evm_reg;
  reg [5:0] valid_pipe_reg;
  reg mon_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe_reg <= 6'd0;
      mon_valid_reg  <= 1'b0;
      snr_reg        <= 16'd0;
      q_reg          <= 16'd0;
      evm_reg        <= 16'd0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[4:0], win_valid_reg};
      mon_valid_reg  <= valid_pipe_reg[5];
      if (valid_pipe_reg[5]) begin
        snr_reg <= to_db(snr_diff_reg);
        q_reg   <= to_db(q_diff_reg);
        evm_reg <= to_db(evm_diff_reg);
      end
    end
  end

  assign mon_valid  = mon_valid_reg;
  assign mon_snr_db = snr_reg;
  assign mon_q_db   = q_reg;
  assign mon_evm    = evm_reg;

endmodule
