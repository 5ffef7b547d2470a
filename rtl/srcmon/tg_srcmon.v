`include "tg_defs.vh"

// Source monitor behind the equalizer. On every vector that tg_mimo takes it correlates the X
// and Y outputs at lags -3..+3 and measures both powers, sums them over windows of 2^W vectors,
// and declares a source loss when a correlation stays large against the powers for several
// windows. The scaled correlations also go back to tg_mimo as the MUCMA term.
module tg_srcmon #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_adv,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire [                    3:0] cfg_win_log2,
    input  wire [                    7:0] cfg_src_thresh,
    input  wire [                    3:0] cfg_src_count,
    input  wire                           seq_restart,
    output wire                           src_ok,
    output wire                           src_loss,
    output wire [  `TG_SRC_LAGS*2*16-1:0] mucma_corr
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LOG2_NSYM = $clog2(NSYM);
  localparam CW = `TG_CW;
  localparam DW = `TG_DW;
  localparam NLAG = `TG_SRC_LAGS;
  localparam MAXLAG = 3;
  localparam PW = 24;
  localparam AW = 48;
  localparam NTERM = 2 * NSYM;
  localparam NSUM = NLAG * 2 + 2;
  localparam SKIP = 8;
  localparam SCALE_BIAS = LOG2_NSYM + 5;
  localparam SPLIT = 12;
  localparam HIGH_W = PW - SPLIT;
  localparam LOW_W = SPLIT + 1;
  localparam HIGH_SUM_W = HIGH_W + $clog2(NTERM);
  localparam LOW_SUM_W = SPLIT + $clog2(NTERM);
  localparam [AW-1:0] NSYM_W = 48'd1 << LOG2_NSYM;

  // Registered advance and restart
  reg       adv_q;
  reg       restart_q;
  reg       loss_toggle_q;
  reg       loss_toggle_reg;

  // Configuration taken with the advance, like the restart
  reg [3:0] win_log2_q;
  reg [7:0] src_thresh_q;
  reg [3:0] src_count_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      adv_q         <= 1'b0;
      restart_q     <= 1'b0;
      loss_toggle_q <= 1'b0;
      win_log2_q    <= 4'd0;
      src_thresh_q  <= 8'd0;
      src_count_q   <= 4'd0;
    end else begin
      adv_q         <= in_adv;
      restart_q     <= seq_restart;
      loss_toggle_q <= loss_toggle_reg;
      win_log2_q    <= cfg_win_log2;
      src_thresh_q  <= cfg_src_thresh;
      src_count_q   <= cfg_src_count;
    end
  end

  wire gclk;
  wire gate_en = adv_q | !rst_n | restart_q;

  tg_clock_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  // Input vectors, registered before the products. Each symbol meets about fifteen multipliers,
  // which one register cannot drive within the product stage at full size, so every lag takes its
  // own kept copy, and the powers share the last one. Of the symbols kept from the vector before,
  // only the negative lags read X and only the positive lags read Y.
  localparam COPIES = NLAG;
  localparam PREV_W = $clog2(MAXLAG);
  (* keep *) reg [NSYM*CW-1:0] x_reg[0:COPIES-1];
  (* keep *) reg [NSYM*CW-1:0] y_reg[0:COPIES-1];
  (* keep *) reg [MAXLAG*CW-1:0] x_prev_reg[0:MAXLAG-1];
  (* keep *) reg [MAXLAG*CW-1:0] y_prev_reg[0:MAXLAG-1];
  integer copy;

  always @(posedge gclk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      x_reg[copy] <= in_x_data;
      y_reg[copy] <= in_y_data;
    end
    for (copy = 0; copy < MAXLAG; copy = copy + 1) begin
      x_prev_reg[copy] <= x_reg[copy][(NSYM-MAXLAG)*CW+:MAXLAG*CW];
      y_prev_reg[copy] <= y_reg[copy+MAXLAG+1][(NSYM-MAXLAG)*CW+:MAXLAG*CW];
    end
  end

  // Lag and power products
  reg [NSUM*NTERM*PW-1:0] prod_reg;
  reg [(NSYM+MAXLAG)*CW-1:0] x_ext;
  reg [(NSYM+MAXLAG)*CW-1:0] y_ext;

  reg [NSUM*NTERM*PW-1:0] prod_next;
  integer n;
  integer l;
  reg [PREV_W-1:0] x_prev_copy;
  reg [PREV_W-1:0] y_prev_copy;
  integer a;
  integer b;
  reg signed [DW-1:0] xr;
  reg signed [DW-1:0] xi;
  reg signed [DW-1:0] yr;
  reg signed [DW-1:0] yi;
  reg signed [PW-1:0] prod_a;
  reg signed [PW-1:0] prod_b;
  reg signed [PW-1:0] prod_c;
  reg signed [PW-1:0] prod_d;

  // Lag l is d = l - 3, and the later symbol of each pair is in the current vector
  always @* begin
    for (n = 0; n < NSYM; n = n + 1) begin
      for (l = 0; l < NLAG; l = l + 1) begin
        x_prev_copy = (l < MAXLAG) ? l[PREV_W-1:0] : {PREV_W{1'b0}};
        y_prev_copy = (l > MAXLAG) ? l[PREV_W-1:0] - MAXLAG[PREV_W-1:0] - 1'b1 : {PREV_W{1'b0}};
        x_ext = {x_reg[l], x_prev_reg[x_prev_copy]};
        y_ext = {y_reg[l], y_prev_reg[y_prev_copy]};
        if (l >= MAXLAG) begin
          a = n + MAXLAG;
          b = n + MAXLAG - (l - MAXLAG);
        end else begin
          a = n + MAXLAG + (l - MAXLAG);
          b = n + MAXLAG;
        end
        xr = x_ext[a*CW+:DW];
        xi = x_ext[a*CW+DW+:DW];
        yr = y_ext[b*CW+:DW];
        yi = y_ext[b*CW+DW+:DW];
        prod_a = xr * yr;
        prod_b = xi * yi;
        prod_c = xi * yr;
        prod_d = xr * yi;
        prod_next[((2*l)*NTERM+2*n)*PW+:PW] = prod_a;
        prod_next[((2*l)*NTERM+2*n+1)*PW+:PW] = prod_b;
        prod_next[((2*l+1)*NTERM+2*n)*PW+:PW] = prod_c;
        prod_next[((2*l+1)*NTERM+2*n+1)*PW+:PW] = ~prod_d;
      end
      xr = x_reg[COPIES-1][n*CW+:DW];
      xi = x_reg[COPIES-1][n*CW+DW+:DW];
      yr = y_reg[COPIES-1][n*CW+:DW];
      yi = y_reg[COPIES-1][n*CW+DW+:DW];
      prod_a = xr * xr;
      prod_b = xi * xi;
      prod_c = yr * yr;
      prod_d = yi * yi;
      prod_next[((2*NLAG)*NTERM+2*n)*PW+:PW] = prod_a;
      prod_next[((2*NLAG)*NTERM+2*n+1)*PW+:PW] = prod_b;
      prod_next[((2*NLAG+1)*NTERM+2*n)*PW+:PW] = prod_c;
      prod_next[((2*NLAG+1)*NTERM+2*n+1)*PW+:PW] = prod_d;
    end
  end

  always @(posedge gclk) begin
    prod_reg <= prod_next;
  end

  // Lane sums, three stages with eight terms in the first, so that the input register costs no
  // vector of latency. Each product is summed as a signed high half and an unsigned low half in
  // two trees, because one tree as wide as the whole sum misses the clock in its last stage.
  wire [NSUM*HIGH_SUM_W-1:0] high_sum;
  wire [ NSUM*LOW_SUM_W-1:0] low_sum;

  genvar g;
  genvar t;
  generate
    for (g = 0; g < NSUM; g = g + 1) begin : g_sum
      wire [NTERM*HIGH_W-1:0] high_terms;
      wire [ NTERM*LOW_W-1:0] low_terms;

      for (t = 0; t < NTERM; t = t + 1) begin : g_split
        assign high_terms[t*HIGH_W+:HIGH_W] = prod_reg[(g*NTERM+t)*PW+SPLIT+:HIGH_W];
        assign low_terms[t*LOW_W+:LOW_W] = {1'b0, prod_reg[(g*NTERM+t)*PW+:SPLIT]};
      end

      tg_mimo_tree #(
          .N     (NTERM),
          .IW    (HIGH_W),
          .OW    (HIGH_SUM_W),
          .STAGES(3),
          .FIRST (8)
      ) u_high (
          .clk     (gclk),
          .in_terms(high_terms),
          .out_sum (high_sum[g*HIGH_SUM_W+:HIGH_SUM_W])
      );

      tg_mimo_tree #(
          .N     (NTERM),
          .IW    (LOW_W),
          .OW    (LOW_SUM_W),
          .STAGES(3),
          .FIRST (8)
      ) u_low (
          .clk     (gclk),
          .in_terms(low_terms),
          .out_sum (low_sum[g*LOW_SUM_W+:LOW_SUM_W])
      );
    end
  endgenerate

  // Window position of each sample as it is read, carried beside the lane sums
  localparam FLAGS = 6;
  reg     [      3:0] skip_reg;
  reg     [     14:0] wpos_reg;
  reg     [      3:0] wlog_reg;
  reg     [FLAGS-1:0] flag_pipe_reg                                              [0:4];
  wire                sample_measure = skip_reg == SKIP[3:0];
  wire                sample_first = wpos_reg == 15'd0;
  wire    [      3:0] sample_wlog = sample_first ? win_log2_q : wlog_reg;
  wire                sample_last = wpos_reg == ((15'd1 << sample_wlog) - 15'd1);
  wire    [FLAGS-1:0] sample_flags = {sample_measure, sample_last, sample_wlog};

  integer             d;

  always @(posedge gclk) begin
    if (!rst_n || restart_q) begin
      skip_reg <= 4'd0;
      wpos_reg <= 15'd0;
      wlog_reg <= 4'd0;
      for (d = 0; d < 5; d = d + 1) begin
        flag_pipe_reg[d] <= {FLAGS{1'b0}};
      end
    end else if (adv_q) begin
      if (!sample_measure) begin
        skip_reg <= skip_reg + 4'd1;
      end else begin
        wlog_reg <= sample_wlog;
        wpos_reg <= sample_last ? 15'd0 : wpos_reg + 15'd1;
      end
      flag_pipe_reg[0] <= sample_flags;
      for (d = 1; d < 5; d = d + 1) begin
        flag_pipe_reg[d] <= flag_pipe_reg[d-1];
      end
    end
  end

  // Window sums
  reg        [NSUM*AW-1:0] acc_reg;
  reg        [NSUM*AW-1:0] snap_reg;
  reg        [        3:0] snap_log_reg;
  reg                      snap_valid_reg;
  wire                     measure = flag_pipe_reg[4][5];
  wire                     last = flag_pipe_reg[4][4];
  wire       [        3:0] wlog = flag_pipe_reg[4][3:0];

  reg        [NSUM*AW-1:0] sum_next;
  integer                  s;
  reg signed [     AW-1:0] total;

  // The imaginary lag sums carry NSYM inverted products
  always @* begin
    for (s = 0; s < NSUM; s = s + 1) begin
      total = acc_reg[s*AW+:AW];
      total = total + {{(AW - HIGH_SUM_W - SPLIT) {high_sum[s*HIGH_SUM_W+HIGH_SUM_W-1]}},
                       high_sum[s*HIGH_SUM_W+:HIGH_SUM_W], {SPLIT{1'b0}}};
      total = total + {{(AW - LOW_SUM_W) {1'b0}}, low_sum[s*LOW_SUM_W+:LOW_SUM_W]};
      if (s < 2 * NLAG && s % 2 == 1) begin
        total = total + NSYM_W;
      end
      sum_next[s*AW+:AW] = total;
    end
  end

  // The sums are cleared after the last sample of a window rather than ignored at the first,
  // which keeps the clear off the front of the long add
  always @(posedge gclk) begin
    if (!rst_n || restart_q) begin
      acc_reg        <= {NSUM * AW{1'b0}};
      snap_valid_reg <= 1'b0;
    end else if (adv_q) begin
      snap_valid_reg <= 1'b0;
      if (measure) begin
        acc_reg <= last ? {NSUM * AW{1'b0}} : sum_next;
        if (last) begin
          snap_reg       <= sum_next;
          snap_log_reg   <= wlog;
          snap_valid_reg <= 1'b1;
        end
      end
    end
  end

  // Scaled window results
  reg        [NLAG*2*16-1:0] corr_reg;
  reg        [         15:0] power_x_reg;
  reg        [         15:0] power_y_reg;
  reg                        scaled_valid_reg;
  wire       [          5:0] scale = {2'd0, snap_log_reg} + SCALE_BIAS[5:0];
  reg        [NLAG*2*16-1:0] corr_next;
  reg        [         15:0] power_x_next;
  reg        [         15:0] power_y_next;
  reg signed [         AW:0] rounded;

  always @* begin
    corr_next = corr_reg;
    power_x_next = power_x_reg;
    power_y_next = power_y_reg;
    for (s = 0; s < NSUM; s = s + 1) begin
      // Shifting one bit short and adding one before the last bit rounds half up, with a
      // short incrementer after the shifter instead of a full adder in front of it
      rounded = $signed({snap_reg[s*AW+AW-1], snap_reg[s*AW+:AW]}) >>> (scale - 6'd1);
      rounded = (rounded + 1) >>> 1;
      if (s < 2 * NLAG) begin
        if (rounded > 32767) begin
          corr_next[s*16+:16] = 16'h7FFF;
        end else if (rounded < -32768) begin
          corr_next[s*16+:16] = 16'h8000;
        end else begin
          corr_next[s*16+:16] = rounded[15:0];
        end
      end else if (s == 2 * NLAG) begin
        power_x_next = (rounded > 65535) ? 16'hFFFF : rounded[15:0];
      end else begin
        power_y_next = (rounded > 65535) ? 16'hFFFF : rounded[15:0];
      end
    end
  end

  always @(posedge gclk) begin
    if (!rst_n || restart_q) begin
      corr_reg         <= {(NLAG * 2 * 16) {1'b0}};
      power_x_reg      <= 16'd0;
      power_y_reg      <= 16'd0;
      scaled_valid_reg <= 1'b0;
    end else if (adv_q) begin
      scaled_valid_reg <= snap_valid_reg;
      if (snap_valid_reg) begin
        corr_reg    <= corr_next;
        power_x_reg <= power_x_next;
        power_y_reg <= power_y_next;
      end
    end
  end

  // Loss test, products split over two stages each. The high and low partial products of a
  // lag's two squares are added apart first, so that no stage holds a carry chain of 32 bits.
  reg        [NLAG*2*2*24-1:0] csq_part_reg;
  reg        [    NLAG*24-1:0] csq_high_reg;
  reg        [    NLAG*25-1:0] csq_low_reg;
  reg        [    NLAG*32-1:0] csq_reg;
  reg        [    NLAG*32-1:0] csq_late_reg;
  reg        [       2*24-1:0] pxy_part_reg;
  reg        [           31:0] pxy_reg;
  reg        [       2*24-1:0] limit_part_reg;
  reg        [           39:0] limit_reg;
  reg        [            3:0] stage_valid_reg;
  reg        [            3:0] hits_reg;
  reg                          loss_reg;
  wire       [            3:0] hits_needed = (src_count_q == 4'd0) ? 4'd1 : src_count_q;

  reg        [NLAG*2*2*24-1:0] csq_part_next;
  reg        [    NLAG*24-1:0] csq_high_next;
  reg        [    NLAG*25-1:0] csq_low_next;
  reg        [    NLAG*32-1:0] csq_next;
  reg                          hit;
  integer                      c;
  reg signed [           15:0] cval;
  reg signed [            7:0] chigh;
  reg        [            7:0] clow;
  reg        [           24:0] csq_low;

  // Squares of the correlations from high and low bytes
  always @* begin
    for (c = 0; c < NLAG * 2; c = c + 1) begin
      cval = corr_reg[c*16+:16];
      chigh = cval[15:8];
      clow = cval[7:0];
      csq_part_next[(2*c)*24+:24] = chigh * cval;
      csq_part_next[(2*c+1)*24+:24] = $signed({1'b0, clow}) * cval;
    end
    for (l = 0; l < NLAG; l = l + 1) begin
      csq_high_next[l*24+:24] = csq_part_reg[(4*l)*24+:24] + csq_part_reg[(4*l+2)*24+:24];
      csq_low_next[l*25+:25] = {csq_part_reg[(4*l+1)*24+23], csq_part_reg[(4*l+1)*24+:24]} +
          {csq_part_reg[(4*l+3)*24+23], csq_part_reg[(4*l+3)*24+:24]};
      csq_low = csq_low_reg[l*25+:25];
      csq_next[l*32+:32] = {csq_high_reg[l*24+:24], 8'd0} + {{7{csq_low[24]}}, csq_low};
    end
    hit = 1'b0;
    for (l = 0; l < NLAG; l = l + 1) begin
      if ({csq_late_reg[l*32+:32], 8'd0} > limit_reg) begin
        hit = 1'b1;
      end
    end
  end

  always @(posedge gclk) begin
    csq_part_reg <= csq_part_next;
    csq_high_reg <= csq_high_next;
    csq_low_reg <= csq_low_next;
    csq_reg <= csq_next;
    csq_late_reg <= csq_reg;

    // Power product and threshold
    pxy_part_reg[0+:24] <= power_y_reg[15:8] * power_x_reg;
    pxy_part_reg[24+:24] <= power_y_reg[7:0] * power_x_reg;
    pxy_reg <= {pxy_part_reg[0+:24], 8'd0} + {8'd0, pxy_part_reg[24+:24]};
    limit_part_reg[0+:24] <= pxy_reg[31:16] * src_thresh_q;
    limit_part_reg[24+:24] <= pxy_reg[15:0] * src_thresh_q;
    limit_reg <= {limit_part_reg[0+:24], 16'd0} + {16'd0, limit_part_reg[24+:24]};
  end

  // Hit count and loss
  always @(posedge gclk) begin
    if (!rst_n || restart_q) begin
      stage_valid_reg <= 4'd0;
      hits_reg        <= 4'd0;
      loss_reg        <= 1'b0;
      if (!rst_n) begin
        loss_toggle_reg <= 1'b0;
      end
    end else if (adv_q) begin
      stage_valid_reg <= {stage_valid_reg[2:0], scaled_valid_reg};
      if (stage_valid_reg[3]) begin
        if (!hit) begin
          hits_reg <= 4'd0;
        end else if (!loss_reg) begin
          hits_reg <= hits_reg + 4'd1;
          if (hits_reg + 4'd1 >= hits_needed) begin
            loss_reg        <= 1'b1;
            loss_toggle_reg <= ~loss_toggle_reg;
          end
        end
      end
    end
  end

  assign src_ok     = !loss_reg;
  assign src_loss   = loss_toggle_reg ^ loss_toggle_q;
  assign mucma_corr = corr_reg;

endmodule
