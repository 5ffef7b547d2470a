`include "tg_defs.vh"

// CMA/RDE gradient path of the equalizer. It takes the error on every fourth output symbol,
// starting at a lane that steps with the block number, adds the MUCMA term to the
// Y outputs, correlates with the input window that produced the symbol and sums the result over
// the lanes and over blocks of four vectors. The window samples are carried along in a delay line
// so they meet their own output symbol.
module tg_mimo_grad #(
    parameter NS = 128
) (
    input  wire                                 clk,
    input  wire [      `TG_NSYM(NS)*`TG_CW-1:0] out_x,
    input  wire [      `TG_NSYM(NS)*`TG_CW-1:0] out_y,
    input  wire [           (NS+13)*`TG_CW-1:0] win_x,
    input  wire [           (NS+13)*`TG_CW-1:0] win_y,
    input  wire                                 cfg_mode,
    input  wire                                 acquire,
    input  wire [                         15:0] cfg_cma_r2,
    input  wire [                         47:0] cfg_rde_r2,
    input  wire [                          7:0] cfg_mucma_gamma,
    input  wire [                          4:0] cfg_mu_shift,
    input  wire [        `TG_SRC_LAGS*2*16-1:0] mucma_corr,
    input  wire                                 mucma_en,
    input  wire [             4*`TG_NTAP*2-1:0] block_first,
    input  wire [                          1:0] vector_phase,
    output wire [4*`TG_NTAP*2*`TG_UPDATE_W-1:0] delta,
    output wire [          4*`TG_NTAP*2*32-1:0] block_sum,
    output wire [                         31:0] err_power
);

  localparam NSYM = `TG_NSYM(NS);
  localparam LANES = NSYM / 4;
  localparam DW = `TG_DW;
  localparam CW = `TG_CW;
  localparam NTAP = `TG_NTAP;
  localparam NLAG = `TG_SRC_LAGS;
  localparam GW = 14;
  localparam PW = 24;
  localparam MPW = GW + DW;
  localparam AW = 32;
  localparam UW = `TG_UPDATE_W;
  localparam signed [AW:0] UPDATE_MAX = 1 <<< (UW - 2);
  localparam NCOEF = 4 * NTAP * 2;
  localparam DEPTH = 11;
  localparam SUBW = LANES * 2 * NTAP * CW;
  localparam GTERM = 2 * LANES;
  localparam CLIP12 = 2047;
  localparam CLIP14 = 8191;
  localparam [11:0] CLIP12_NEG = 12'h801;
  localparam [13:0] CLIP14_NEG = 14'h2001;

  function [DW-1:0] clip12;
    input signed [AW-1:0] value;
    begin
      if (value > CLIP12) begin
        clip12 = CLIP12;
      end else if (value < -CLIP12) begin
        clip12 = CLIP12_NEG;
      end else begin
        clip12 = value[DW-1:0];
      end
    end
  endfunction

  // The accumulators hold 24 bits, so an update beyond +-2^24 saturates them like its clamp does
  function [UW-1:0] clamp_update;
    input signed [AW:0] value;
    begin
      if (value > UPDATE_MAX) begin
        clamp_update = UPDATE_MAX[UW-1:0];
      end else if (value < -UPDATE_MAX) begin
        clamp_update = -UPDATE_MAX[UW-1:0];
      end else begin
        clamp_update = value[UW-1:0];
      end
    end
  endfunction

  // Block u takes lanes 4j + (u mod 4), with MUCMA too, because at NS = 8 the pilots can hold one
  // lane of every block. On a fixed lane both the gradient and the lock metric would then see the
  // known symbols alone, and the lock could rise on a mixed output. MUCMA lags past the end of the
  // block read zero. The window of block u is here at vector u + 1 and its symbols five vectors
  // later.
  wire [1:0] window_lane = vector_phase - 2'd1;
  reg [1:0] lane_delay_reg[0:4];
  wire [1:0] symbol_lane = lane_delay_reg[4];
  integer lane_stage;

  always @(posedge clk) begin
    lane_delay_reg[0] <= window_lane;
    for (lane_stage = 1; lane_stage < 5; lane_stage = lane_stage + 1) begin
      lane_delay_reg[lane_stage] <= lane_delay_reg[lane_stage-1];
    end
  end

  // Window samples of the gradient lanes
  wire [SUBW-1:0] window_sub;

  genvar gj;
  genvar gk;
  generate
    for (gj = 0; gj < LANES; gj = gj + 1) begin : g_sub_lane
      for (gk = 0; gk < NTAP; gk = gk + 1) begin : g_sub_tap
        assign window_sub[((gj*2+0)*NTAP+gk)*CW+:CW] =
            (window_lane == 2'd0) ? win_x[(8*gj+14-gk)*CW+:CW] :
            (window_lane == 2'd1) ? win_x[(8*gj+16-gk)*CW+:CW] :
            (window_lane == 2'd2) ? win_x[(8*gj+18-gk)*CW+:CW] : win_x[(8*gj+20-gk)*CW+:CW];
        assign window_sub[((gj*2+1)*NTAP+gk)*CW+:CW] =
            (window_lane == 2'd0) ? win_y[(8*gj+14-gk)*CW+:CW] :
            (window_lane == 2'd1) ? win_y[(8*gj+16-gk)*CW+:CW] :
            (window_lane == 2'd2) ? win_y[(8*gj+18-gk)*CW+:CW] : win_y[(8*gj+20-gk)*CW+:CW];
      end
    end
  endgenerate

  // Only the samples of the gradient lanes are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_window = &{1'b0, win_x, win_y};
  /* verilator lint_on UNUSEDSIGNAL */

  // MUCMA weights
  // The correlations reach the unit late, so they are registered with gamma ahead of the
  // product. The weights are therefore ready a vector later, and the lag samples wait for them.
  // Each product has its own copy of gamma, because one register drives the decode of every
  // product and is late at full size.
  reg [NLAG*2*16-1:0] corr_reg;
  (* keep *) reg [NLAG*2*8-1:0] gamma_reg;
  reg [NLAG*2*PW-1:0] weight_prod_reg;
  reg [NLAG*2*PW-1:0] weight_prod_next;
  reg [NLAG*2*GW-1:0] weight_reg;
  reg [NLAG*2*GW-1:0] weight_next;
  integer l;
  reg signed [15:0] corr_value;
  reg signed [PW-1:0] weight_sum;

  always @* begin
    for (l = 0; l < NLAG * 2; l = l + 1) begin
      corr_value = corr_reg[l*16+:16];
      weight_prod_next[l*PW+:PW] = corr_value * $signed({1'b0, gamma_reg[l*8+:8]});
      weight_sum = $signed(weight_prod_reg[l*PW+:PW]) + 256;
      if ((weight_sum >>> 9) > CLIP14) begin
        weight_next[l*GW+:GW] = CLIP14;
      end else if ((weight_sum >>> 9) < -CLIP14) begin
        weight_next[l*GW+:GW] = CLIP14_NEG;
      end else begin
        weight_next[l*GW+:GW] = weight_sum[9+:GW];
      end
    end
  end

  always @(posedge clk) begin
    corr_reg        <= mucma_corr;
    gamma_reg       <= {(NLAG * 2) {cfg_mucma_gamma}};
    weight_prod_reg <= weight_prod_next;
    weight_reg      <= weight_next;
  end

  // Stage 1: squares, symbol copy and MUCMA lag samples
  reg        [            3*CW-1:0] x_prev_reg;
  reg        [      LANES*2*CW-1:0] sym1_reg;
  reg        [      LANES*2*CW-1:0] sym1_next;
  reg        [      LANES*2*CW-1:0] sym2_reg;
  reg        [      LANES*2*CW-1:0] sym3_reg;
  reg        [      LANES*4*PW-1:0] square_reg;
  reg        [      LANES*4*PW-1:0] square_next;
  reg        [   LANES*NLAG*CW-1:0] lag_reg;
  reg        [   LANES*NLAG*CW-1:0] lag_next;
  reg        [LANES*2*NLAG*MPW-1:0] mucma_re_reg;
  reg        [LANES*2*NLAG*MPW-1:0] mucma_re_next;
  reg        [LANES*2*NLAG*MPW-1:0] mucma_im_reg;
  reg        [LANES*2*NLAG*MPW-1:0] mucma_im_next;
  integer                           j;
  integer                           p;
  integer                           idx;
  reg        [              CW-1:0] symbol;
  reg        [              CW-1:0] lag;
  reg signed [              DW-1:0] sym_re;
  reg signed [              DW-1:0] sym_im;
  reg signed [              DW-1:0] lag_re;
  reg signed [              DW-1:0] lag_im;
  reg signed [              GW-1:0] w_re;
  reg signed [              GW-1:0] w_im;
  reg signed [             MPW-1:0] mprod_a;
  reg signed [             MPW-1:0] mprod_b;
  reg signed [             MPW-1:0] mprod_c;
  reg signed [             MPW-1:0] mprod_d;
  reg signed [              PW-1:0] square_re;
  reg signed [              PW-1:0] square_im;

  // X outputs around the gradient lanes: the last three of the previous block, this block, and
  // zeros past its end
  wire       [     (NSYM+6)*CW-1:0] lag_x = {{(3 * CW) {1'b0}}, out_x, x_prev_reg};

  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        case (symbol_lane)
          2'd0: symbol = (p == 0) ? out_x[(4*j)*CW+:CW] : out_y[(4*j)*CW+:CW];
          2'd1: symbol = (p == 0) ? out_x[(4*j+1)*CW+:CW] : out_y[(4*j+1)*CW+:CW];
          2'd2: symbol = (p == 0) ? out_x[(4*j+2)*CW+:CW] : out_y[(4*j+2)*CW+:CW];
          default: symbol = (p == 0) ? out_x[(4*j+3)*CW+:CW] : out_y[(4*j+3)*CW+:CW];
        endcase
        sym_re = symbol[DW-1:0];
        sym_im = symbol[CW-1:DW];
        square_re = sym_re * sym_re;
        square_im = sym_im * sym_im;
        sym1_next[(j*2+p)*CW+:CW] = {sym_im, sym_re};
        square_next[((j*2+p)*2)*PW+:PW] = square_re;
        square_next[((j*2+p)*2+1)*PW+:PW] = square_im;
      end
      for (l = 0; l < NLAG; l = l + 1) begin
        case (symbol_lane)
          2'd0: lag = lag_x[(4*j+l)*CW+:CW];
          2'd1: lag = lag_x[(4*j+l+1)*CW+:CW];
          2'd2: lag = lag_x[(4*j+l+2)*CW+:CW];
          default: lag = lag_x[(4*j+l+3)*CW+:CW];
        endcase
        lag_next[(j*NLAG+l)*CW+:CW] = lag;
      end
    end
  end

  always @(posedge clk) begin
    x_prev_reg <= out_x[(NSYM-3)*CW+:3*CW];
    sym1_reg   <= sym1_next;
    square_reg <= square_next;
    lag_reg    <= lag_next;
  end

  // Stage 2: MUCMA products
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      for (l = 0; l < NLAG; l = l + 1) begin
        lag_re = lag_reg[(j*NLAG+l)*CW+:DW];
        lag_im = lag_reg[(j*NLAG+l)*CW+DW+:DW];
        w_re = weight_reg[(2*l)*GW+:GW];
        w_im = weight_reg[(2*l+1)*GW+:GW];
        mprod_a = w_re * lag_re;
        mprod_b = w_im * lag_im;
        mprod_c = w_re * lag_im;
        mprod_d = w_im * lag_re;
        mucma_re_next[((j*NLAG+l)*2)*MPW+:MPW] = mprod_a;
        mucma_re_next[((j*NLAG+l)*2+1)*MPW+:MPW] = mprod_b;
        mucma_im_next[((j*NLAG+l)*2)*MPW+:MPW] = mprod_c;
        mucma_im_next[((j*NLAG+l)*2+1)*MPW+:MPW] = ~mprod_d;
      end
    end
  end

  always @(posedge clk) begin
    mucma_re_reg <= mucma_re_next;
    mucma_im_reg <= mucma_im_next;
  end

  // MUCMA sums, two stages
  wire [LANES*2*AW-1:0] mucma_sum;
  generate
    for (gj = 0; gj < LANES; gj = gj + 1) begin : g_mucma
      tg_mimo_tree #(
          .N     (2 * NLAG),
          .IW    (MPW),
          .OW    (AW),
          .STAGES(2)
      ) u_tree_re (
          .clk     (clk),
          .in_terms(mucma_re_reg[gj*2*NLAG*MPW+:2*NLAG*MPW]),
          .out_sum (mucma_sum[(2*gj)*AW+:AW])
      );
      tg_mimo_tree #(
          .N     (2 * NLAG),
          .IW    (MPW),
          .OW    (AW),
          .STAGES(2)
      ) u_tree_im (
          .clk     (clk),
          .in_terms(mucma_im_reg[gj*2*NLAG*MPW+:2*NLAG*MPW]),
          .out_sum (mucma_sum[(2*gj+1)*AW+:AW])
      );
    end
  endgenerate

  // Stages 2 and 3: modulus and error
  reg [LANES*2*PW-1:0] modulus_reg;
  reg [LANES*2*PW-1:0] modulus_next;
  reg [LANES*2*DW-1:0] error_reg;
  reg [LANES*2*DW-1:0] error_next;
  reg [LANES*2*DW-1:0] metric_error_reg;
  reg [LANES*2*DW-1:0] metric_error_next;
  wire [15:0] ring1 = cfg_rde_r2[15:0];
  wire [15:0] ring2 = cfg_rde_r2[31:16];
  wire [15:0] ring3 = cfg_rde_r2[47:32];
  wire [16:0] ring_mid1 = ({1'b0, ring1} + {1'b0, ring2}) >> 1;
  wire [16:0] ring_mid2 = ({1'b0, ring2} + {1'b0, ring3}) >> 1;
  // 16QAM acquires with CMA against 21/16 of the middle ring, close to E|s|^4 / E|s|^2 = 1.32
  wire [16:0] acquire_r2 = {1'b0, ring2} + {3'd0, ring2[15:2]} + {5'd0, ring2[15:4]};
  reg [PW-1:0] modulus;
  reg signed [AW-1:0] error_full;
  reg signed [AW-1:0] error_acquire;

  // All errors are formed beside the ring compares, so only a mux follows the adders
  function signed [AW-1:0] ring_error;
    input [16:0] radius;
    input [PW-1:0] power;
    begin
      ring_error = $signed({11'd0, radius, 4'd0}) + 512 - $signed({8'd0, power});
    end
  endfunction

  always @* begin
    for (idx = 0; idx < LANES * 2; idx = idx + 1) begin
      modulus_next[idx*PW+:PW] = square_reg[(2*idx)*PW+:PW] + square_reg[(2*idx+1)*PW+:PW];
      modulus = modulus_reg[idx*PW+:PW];
      if (cfg_mode == `TG_MODE_QPSK) begin
        error_full = ring_error({1'b0, cfg_cma_r2}, modulus);
      end else if ({1'b0, modulus[PW-1:4]} < {4'd0, ring_mid1}) begin
        error_full = ring_error({1'b0, ring1}, modulus);
      end else if ({1'b0, modulus[PW-1:4]} < {4'd0, ring_mid2}) begin
        error_full = ring_error({1'b0, ring2}, modulus);
      end else begin
        error_full = ring_error({1'b0, ring3}, modulus);
      end
      error_acquire = ring_error(acquire_r2, modulus);
      metric_error_next[idx*DW+:DW] = clip12(error_full >>> 10);
      if (acquire && cfg_mode != `TG_MODE_QPSK) begin
        error_next[idx*DW+:DW] = clip12(error_acquire >>> 10);
      end else begin
        error_next[idx*DW+:DW] = clip12(error_full >>> 10);
      end
    end
  end

  always @(posedge clk) begin
    modulus_reg <= modulus_next;
    error_reg   <= error_next;
    metric_error_reg <= metric_error_next;
    sym2_reg    <= sym1_reg;
    sym3_reg    <= sym2_reg;
  end

  // Stages 4 to 6: error times output, MUCMA combine
  reg [LANES*2*2*PW-1:0] err_prod_reg;
  reg [LANES*2*2*PW-1:0] err_prod_next;
  reg [LANES*2*PW-1:0] err_square_reg;
  reg [LANES*2*PW-1:0] err_square_next;
  reg [LANES*2*DW-1:0] mucma_term_reg;
  reg [LANES*2*DW-1:0] mucma_term_next;
  reg [LANES*2*2*DW-1:0] z5_reg;
  reg [LANES*2*2*DW-1:0] z5_next;
  reg [LANES*2*2*DW-1:0] z6_next;
  integer c;
  reg signed [DW-1:0] err_value;
  reg signed [DW-1:0] err_re;
  reg signed [DW-1:0] err_im;
  reg signed [AW-1:0] z_value;
  reg signed [AW-1:0] m_value;

  always @* begin
    for (idx = 0; idx < LANES * 2; idx = idx + 1) begin
      err_value = error_reg[idx*DW+:DW];
      err_re = sym3_reg[idx*CW+:DW];
      err_im = sym3_reg[idx*CW+DW+:DW];
      err_prod_next[(2*idx)*PW+:PW] = err_value * err_re;
      err_prod_next[(2*idx+1)*PW+:PW] = err_value * err_im;
      err_value = metric_error_reg[idx*DW+:DW];
      err_square_next[idx*PW+:PW] = err_value * err_value;
    end

    // The imaginary sum carries seven inverted products
    for (j = 0; j < LANES; j = j + 1) begin
      m_value = $signed(mucma_sum[(2*j)*AW+:AW]) + 2048;
      mucma_term_next[(2*j)*DW+:DW] = clip12(m_value >>> 12);
      m_value = $signed(mucma_sum[(2*j+1)*AW+:AW]) + 2048 + NLAG;
      mucma_term_next[(2*j+1)*DW+:DW] = clip12(m_value >>> 12);
    end

    for (idx = 0; idx < LANES * 2 * 2; idx = idx + 1) begin
      z_value = $signed({{(AW - PW) {err_prod_reg[idx*PW+PW-1]}}, err_prod_reg[idx*PW+:PW]}) + 256;
      z5_next[idx*DW+:DW] = clip12(z_value >>> 9);
    end

    for (j = 0; j < LANES; j = j + 1) begin
      z6_next[(j*4)*DW+:2*DW] = z5_reg[(j*4)*DW+:2*DW];
      for (c = 0; c < 2; c = c + 1) begin
        m_value = $signed({{(AW - DW) {mucma_term_reg[(2*j+c)*DW+DW-1]}},
                           mucma_term_reg[(2*j+c)*DW+:DW]});
        z_value = $signed({{(AW - DW) {z5_reg[(j*4+2+c)*DW+DW-1]}}, z5_reg[(j*4+2+c)*DW+:DW]}) -
            m_value;
        if (mucma_en) begin
          z6_next[(j*4+2+c)*DW+:DW] = clip12(z_value);
        end else begin
          z6_next[(j*4+2+c)*DW+:DW] = z5_reg[(j*4+2+c)*DW+:DW];
        end
      end
    end
  end

  always @(posedge clk) begin
    err_prod_reg   <= err_prod_next;
    err_square_reg <= err_square_next;
    mucma_term_reg <= mucma_term_next;
    z5_reg         <= z5_next;
  end

  // Error power for the lock metric
  tg_mimo_tree #(
      .N     (LANES * 2),
      .IW    (PW),
      .OW    (AW),
      .STAGES(3)
  ) u_tree_power (
      .clk     (clk),
      .in_terms(err_square_reg),
      .out_sum (err_power)
  );

  // Stage 7: window delay and gradient products, one slice per lane
  wire [NCOEF*GTERM*PW-1:0] grad_prod;
  wire [      NCOEF*AW-1:0] grad_sum;

  generate
    for (gj = 0; gj < LANES; gj = gj + 1) begin : g_lane
      wire [NCOEF*2*PW-1:0] products;

      tg_mimo_grad_lane #(
          .DEPTH(DEPTH),
          .PW   (PW)
      ) u_lane (
          .clk     (clk),
          .window  (window_sub[gj*2*NTAP*CW+:2*NTAP*CW]),
          .z_next  (z6_next[gj*4*DW+:4*DW]),
          .products(products)
      );

      for (gk = 0; gk < NCOEF; gk = gk + 1) begin : g_coef
        assign grad_prod[(gk*GTERM+2*gj)*PW+:2*PW] = products[gk*2*PW+:2*PW];
      end
    end
  endgenerate

  genvar gc;
  generate
    for (gc = 0; gc < NCOEF; gc = gc + 1) begin : g_grad
      tg_mimo_tree #(
          .N     (GTERM),
          .IW    (PW),
          .OW    (AW),
          .STAGES(3),
          .CARRY_SELECT(1)
      ) u_tree (
          .clk     (clk),
          .in_terms(grad_prod[gc*GTERM*PW+:GTERM*PW]),
          .out_sum (grad_sum[gc*AW+:AW])
      );
    end
  endgenerate

  // Block accumulation and step, the imaginary sums carry LANES inverted products. Each block sum
  // ends in a carry-select add.
  reg [NCOEF*AW-1:0] block_sum_reg;
  wire [NCOEF*AW-1:0] block_sum_next;
  reg [NCOEF*4*AW-1:0] block_terms;
  reg [NCOEF*UW-1:0] delta_reg;
  reg [NCOEF*UW-1:0] delta_next;
  reg signed [AW:0] rounded;
  localparam [AW-1:0] LANES_TERM = LANES;

  always @* begin
    for (idx = 0; idx < NCOEF; idx = idx + 1) begin
      block_terms[(4*idx)*AW+:AW] = block_first[idx] ? {AW{1'b0}} : block_sum_reg[idx*AW+:AW];
      block_terms[(4*idx+1)*AW+:AW] = grad_sum[idx*AW+:AW];
      block_terms[(4*idx+2)*AW+:AW] = (idx % 2 == 1) ? LANES_TERM : {AW{1'b0}};
      block_terms[(4*idx+3)*AW+:AW] = {AW{1'b0}};
      rounded = {block_sum_reg[idx*AW+AW-1], block_sum_reg[idx*AW+:AW]};
      if (cfg_mu_shift != 5'd0) begin
        // Shifting one bit short and adding one before the last bit rounds half up, with a
        // short incrementer after the shifter instead of a full adder in front of it
        rounded = ((rounded >>> (cfg_mu_shift - 5'd1)) + 1) >>> 1;
      end
      delta_next[idx*UW+:UW] = clamp_update(rounded);
    end
  end

  generate
    for (gc = 0; gc < NCOEF; gc = gc + 1) begin : g_block
      tg_mimo_add #(
          .NIN   (4),
          .W     (AW),
          .SELECT(AW / 2)
      ) u_add (
          .in_terms(block_terms[4*gc*AW+:4*AW]),
          .out_sum (block_sum_next[gc*AW+:AW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    block_sum_reg <= block_sum_next;
    delta_reg     <= delta_next;
  end

  assign delta = delta_reg;
  assign block_sum = block_sum_reg;

endmodule
