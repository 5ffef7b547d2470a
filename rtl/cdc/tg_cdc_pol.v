`include "tg_defs.vh"

// Overlap-save datapath of one polarization. Seven past vectors and the
// current one are captured as a block, transformed over four cycles, scaled
// by the shared coefficients and transformed back into an accumulator that
// keeps the center 6*NS samples. The top level supplies the block cycle of
// each stage from its tag pipeline, and the coefficients as they will stand
// at the next clock.
module tg_cdc_pol #(
    parameter NS    = 8,
    parameter BIN_W = 13 + $clog2(8 * NS) - ($clog2(8 * NS) / 2 - 2)
) (
    input  wire                     clk,
    input  wire                     in_accept,
    input  wire                     block_capture,
    input  wire [    NS*`TG_CW-1:0] in_data,
    input  wire                     cross_odd,
    input  wire [              1:0] merge_cyc,
    input  wire [              1:0] twiddle_cyc,
    input  wire [2*NS*2*`TG_TW-1:0] coef_next,
    input  wire [              1:0] inverse_cyc,
    input  wire                     acc_valid,
    input  wire [              1:0] acc_cyc,
    input  wire                     emit,
    input  wire [              2:0] emit_slot,
    output wire [ 2*NS*2*BIN_W-1:0] bin_data,
    output reg  [    NS*`TG_CW-1:0] out_data
);
  localparam N = 8 * NS;
  localparam P = 2 * NS;
  localparam LOG_N = $clog2(N);
  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam TW = `TG_TW;
  localparam VECTOR_W = NS * CW;
  localparam HIST = 7;
  localparam HALF_W = DW + 1;
  localparam CROSS_W = DW + 3;
  localparam WF = 13 + LOG_N;
  localparam SB = LOG_N / 2 - 2;
  localparam WB = WF - SB;
  localparam GUARD = 2;
  // One bit over the unit-gain bound, so a saturated Y rotated by 45 degrees
  // still fits when a coefficient exceeds 1.0.
  localparam WI = WF + GUARD + 1;
  localparam KEEP = 6 * NS;
  localparam signed [WF-1:0] BIN_ROUND = 1 <<< (SB - 1);

  // history and block capture
  reg     [VECTOR_W-1:0] history_reg  [0:HIST-1];
  reg     [    N*CW-1:0] block_reg;

  integer                vector_index;
  always @(posedge clk) begin
    if (in_accept) begin
      history_reg[0] <= in_data;
      for (vector_index = 1; vector_index < HIST; vector_index = vector_index + 1) begin
        history_reg[vector_index] <= history_reg[vector_index-1];
      end
    end
  end

  always @(posedge clk) begin
    if (block_capture) begin
      block_reg[HIST*VECTOR_W+:VECTOR_W] <= in_data;
      for (vector_index = 0; vector_index < HIST; vector_index = vector_index + 1) begin
        block_reg[vector_index*VECTOR_W+:VECTOR_W] <= history_reg[HIST-1-vector_index];
      end
    end
  end

  // cross-cycle radix 4: y_c = (x0 +- x2) + (-j)^c (x1 +- x3)
  wire [P*2*CROSS_W-1:0] cross_data;
  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_cross
      wire signed [HALF_W-1:0] x0_re = $signed(
          {block_reg[(lane)*CW+DW-1], block_reg[(lane)*CW+:DW]}
      );
      wire signed [HALF_W-1:0] x0_im = $signed(
          {block_reg[(lane)*CW+DW+DW-1], block_reg[(lane)*CW+DW+:DW]}
      );
      wire signed [HALF_W-1:0] x1_re = $signed(
          {block_reg[(P+lane)*CW+DW-1], block_reg[(P+lane)*CW+:DW]}
      );
      wire signed [HALF_W-1:0] x1_im = $signed(
          {block_reg[(P+lane)*CW+DW+DW-1], block_reg[(P+lane)*CW+DW+:DW]}
      );
      wire signed [HALF_W-1:0] x2_re = $signed(
          {block_reg[(2*P+lane)*CW+DW-1], block_reg[(2*P+lane)*CW+:DW]}
      );
      wire signed [HALF_W-1:0] x2_im = $signed(
          {block_reg[(2*P+lane)*CW+DW+DW-1], block_reg[(2*P+lane)*CW+DW+:DW]}
      );
      wire signed [HALF_W-1:0] x3_re = $signed(
          {block_reg[(3*P+lane)*CW+DW-1], block_reg[(3*P+lane)*CW+:DW]}
      );
      wire signed [HALF_W-1:0] x3_im = $signed(
          {block_reg[(3*P+lane)*CW+DW+DW-1], block_reg[(3*P+lane)*CW+DW+:DW]}
      );
      reg signed [HALF_W-1:0] u_re_reg;
      reg signed [HALF_W-1:0] u_im_reg;
      reg signed [HALF_W-1:0] v_re_reg;
      reg signed [HALF_W-1:0] v_im_reg;
      wire signed [CROSS_W-1:0] u_re = $signed(
          {{(CROSS_W - HALF_W) {u_re_reg[HALF_W-1]}}, u_re_reg}
      );
      wire signed [CROSS_W-1:0] u_im = $signed(
          {{(CROSS_W - HALF_W) {u_im_reg[HALF_W-1]}}, u_im_reg}
      );
      wire signed [CROSS_W-1:0] v_re = $signed(
          {{(CROSS_W - HALF_W) {v_re_reg[HALF_W-1]}}, v_re_reg}
      );
      wire signed [CROSS_W-1:0] v_im = $signed(
          {{(CROSS_W - HALF_W) {v_im_reg[HALF_W-1]}}, v_im_reg}
      );
      reg signed [CROSS_W-1:0] y_re;
      reg signed [CROSS_W-1:0] y_im;

      always @(posedge clk) begin
        if (cross_odd) begin
          u_re_reg <= x0_re - x2_re;
          u_im_reg <= x0_im - x2_im;
          v_re_reg <= x1_re - x3_re;
          v_im_reg <= x1_im - x3_im;
        end else begin
          u_re_reg <= x0_re + x2_re;
          u_im_reg <= x0_im + x2_im;
          v_re_reg <= x1_re + x3_re;
          v_im_reg <= x1_im + x3_im;
        end
      end

      // The merged word is registered at the cross twiddle's input.
      always @* begin
        case (merge_cyc)
          2'd0: begin
            y_re = u_re + v_re;
            y_im = u_im + v_im;
          end
          2'd1: begin
            y_re = u_re + v_im;
            y_im = u_im - v_re;
          end
          2'd2: begin
            y_re = u_re - v_re;
            y_im = u_im - v_im;
          end
          default: begin
            y_re = u_re - v_im;
            y_im = u_im + v_re;
          end
        endcase
      end

      assign cross_data[lane*2*CROSS_W+:2*CROSS_W] = {y_im, y_re};
    end
  endgenerate

  // forward twiddles and in-cycle transform
  wire [P*2*CROSS_W-1:0] cross_twiddled;
  wire [     P*2*WF-1:0] forward_bins;

  tg_cdc_twiddle #(
      .P    (P),
      .L    (N),
      .R    (4),
      .W    (CROSS_W),
      .CROSS(1),
      .INV  (0)
  ) u_cross_twiddle (
      .clk     (clk),
      .cyc     (twiddle_cyc),
      .in_data (cross_data),
      .out_data(cross_twiddled)
  );

  tg_cdc_fft #(
      .P  (P),
      .W  (CROSS_W),
      .INV(0),
      .OW (WF)
  ) u_fft (
      .clk     (clk),
      .in_data (cross_twiddled),
      .out_data(forward_bins)
  );

  // Bin rounding for the spectrum sums. Each coefficient product rounds and registers its own
  // copy, so that its multiplier starts at a register of its slice.
  reg [P*2*WB-1:0] bins_reg;
  generate
    for (lane = 0; lane < 2 * P; lane = lane + 1) begin : g_bin
      wire signed [WF-1:0] full = $signed(forward_bins[lane*WF+:WF]);
      // The rounded bin is SB bits narrower, so its top bits are sign copies.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [WF-1:0] rounded = (full + BIN_ROUND) >>> SB;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) bins_reg[lane*WB+:WB] <= rounded[WB-1:0];
    end
  endgenerate
  assign bin_data = bins_reg;

  // coefficient product and saturation
  wire [P*2*WI-1:0] inverse_in;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_coef
      wire [2*WB-1:0] scaled;

      tg_cdc_scale #(
          .WF(WF),
          .SB(SB)
      ) u_scale (
          .clk      (clk),
          .bin_full (forward_bins[lane*2*WF+:2*WF]),
          .coef_next(coef_next[lane*2*TW+:2*TW]),
          .scaled   (scaled)
      );

      genvar part;
      for (part = 0; part < 2; part = part + 1) begin : g_part
        assign inverse_in[lane*2*WI+part*WI+:WI] = {
          scaled[part*WB+WB-1], scaled[part*WB+:WB], {(SB + GUARD) {1'b0}}
        };
      end
    end
  endgenerate

  // inverse in-cycle transform and cross twiddle
  wire [P*2*WI-1:0] inverse_out;
  wire [P*2*WI-1:0] inverse_twiddled;

  tg_cdc_fft #(
      .P  (P),
      .W  (WI),
      .INV(1),
      .OW (WI)
  ) u_ifft (
      .clk     (clk),
      .in_data (inverse_in),
      .out_data(inverse_out)
  );

  tg_cdc_twiddle #(
      .P    (P),
      .L    (N),
      .R    (4),
      .W    (WI),
      .CROSS(1),
      .INV  (1)
  ) u_inverse_twiddle (
      .clk     (clk),
      .cyc     (inverse_cyc),
      .in_data (inverse_out),
      .out_data(inverse_twiddled)
  );

  // cross-cycle accumulation of the kept samples
  wire [KEEP*CW-1:0] kept;
  genvar sample;
  generate
    for (sample = NS; sample < 7 * NS; sample = sample + 1) begin : g_acc
      localparam CHUNK = sample / P;
      localparam POINT = sample % P;
      localparam [1:0] CHUNK_INDEX = CHUNK[1:0];

      tg_cdc_acc #(
          .WI   (WI),
          .GUARD(GUARD)
      ) u_acc (
          .clk      (clk),
          .acc_valid(acc_valid),
          .acc_cyc  (acc_cyc),
          .chunk    (CHUNK_INDEX),
          .in_data  (inverse_twiddled[POINT*2*WI+:2*WI]),
          .out_data (kept[(sample-NS)*CW+:CW])
      );
    end
  endgenerate

  // output vector
  wire [VECTOR_W-1:0] slot_data[0:7];
  genvar slot;
  generate
    for (slot = 0; slot < 8; slot = slot + 1) begin : g_slot
      if (slot < 6) begin : g_kept
        assign slot_data[slot] = kept[slot*VECTOR_W+:VECTOR_W];
      end else begin : g_spare
        assign slot_data[slot] = {VECTOR_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (emit) out_data <= slot_data[emit_slot];
  end

endmodule
