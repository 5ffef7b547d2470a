`include "tg_defs.vh"

// GSOP coefficient unit shared by both polarizations. On start it takes the window sums of X and
// then Y and computes 1/sqrt(P_I), -rho/P_I and 1/sqrt(P_Q') from a reciprocal-square-root table
// refined by two Newton steps, using one two-stage multiplier and no divider. Each micro-step
// issues one product and writes it back three cycles later. Results wait in the pending set until
// the caller loads them at a window boundary.
module tg_ingress_gsop (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire        [ 5:0] exponent,
    input  wire        [47:0] x_sii,
    input  wire        [47:0] x_sqq,
    input  wire signed [47:0] x_siq,
    input  wire        [47:0] y_sii,
    input  wire        [47:0] y_sqq,
    input  wire signed [47:0] y_siq,
    output reg                done,
    output reg                good,
    output reg signed  [15:0] x_m11,
    output reg signed  [15:0] x_m21,
    output reg signed  [15:0] x_m22,
    output reg signed  [15:0] y_m11,
    output reg signed  [15:0] y_m21,
    output reg signed  [15:0] y_m22
);

  localparam SUM_W = 48;
  localparam NORM_W = 50;
  localparam WIDE_W = 64;
  localparam MUL_W = 20;
  localparam PROD_W = 2 * MUL_W;
  localparam Y_W = 18;
  localparam MIN_POWER = 16;
  localparam THREE = 3 * 65536;

  // Micro-steps
  localparam ST_IDLE = 5'd0;
  localparam ST_LOAD = 5'd1;
  localparam ST_NORM_I = 5'd2;
  localparam ST_MANT_I = 5'd3;
  localparam ST_NEWTON_S = 5'd4;
  localparam ST_NEWTON_P = 5'd5;
  localparam ST_NEWTON_Y = 5'd6;
  localparam ST_M11 = 5'd7;
  localparam ST_INV = 5'd8;
  localparam ST_ALIGN = 5'd9;
  localparam ST_C = 5'd10;
  localparam ST_T = 5'd11;
  localparam ST_RESIDUAL = 5'd12;
  localparam ST_NORM_Q = 5'd13;
  localparam ST_MANT_Q = 5'd14;
  localparam ST_M22 = 5'd15;
  localparam ST_M21 = 5'd16;
  localparam ST_NEXT = 5'd17;

  reg        [       4:0] state_reg;
  reg                     pol_reg;
  reg                     second_reg;
  reg                     quad_reg;
  reg        [       1:0] phase_reg;
  reg        [       5:0] exponent_reg;

  reg        [ SUM_W-1:0] sii_reg;
  reg        [ SUM_W-1:0] sqq_reg;
  reg signed [ SUM_W-1:0] siq_reg;
  reg        [ SUM_W-1:0] y_sii_reg;
  reg        [ SUM_W-1:0] y_sqq_reg;
  reg signed [ SUM_W-1:0] y_siq_reg;
  reg                     good_x_reg;

  reg        [NORM_W-1:0] norm_reg;
  reg        [       5:0] zz_reg;
  reg        [       5:0] zz_i_reg;
  reg        [      15:0] mant_reg;
  reg        [   Y_W-1:0] y_reg;
  reg        [      18:0] s_reg;
  reg        [      18:0] inv_reg;
  reg signed [      17:0] siqa_reg;
  reg signed [      17:0] c_reg;
  reg signed [      19:0] t_reg;
  reg signed [      15:0] m11_reg;
  reg signed [      15:0] m22_reg;

  reg signed [ MUL_W-1:0] mul_a_reg;
  reg signed [ MUL_W-1:0] mul_b_reg;
  reg signed [PROD_W-1:0] mul_p1_reg;
  reg signed [PROD_W-1:0] mul_p2_reg;

  wire                    odd = exponent_reg[0];
  wire       [       4:0] exponent_half = exponent_reg[5:1] + {4'd0, odd};

  // Shared multiplier, two stages
  always @(posedge clk) begin
    mul_p1_reg <= mul_a_reg * mul_b_reg;
    mul_p2_reg <= mul_p1_reg;
  end

  // Leading zeros rounded down to even
  function [5:0] lead_zeros_even;
    input [NORM_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      lead_zeros_even = NORM_W[5:0];
      found = 1'b0;
      for (bit_index = NORM_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          lead_zeros_even = NORM_W[5:0] - 6'd1 - bit_index[5:0];
          found = 1'b1;
        end
      end
      lead_zeros_even[0] = 1'b0;
    end
  endfunction

  // Reciprocal square root seeds, round(2^16 / sqrt((i + 0.5) / 64))
  function [Y_W-1:0] rsqrt_seed;
    input [5:0] index;
    begin
      case (index)
        6'd16:   rsqrt_seed = 18'd129071;
        6'd17:   rsqrt_seed = 18'd125329;
        6'd18:   rsqrt_seed = 18'd121894;
        6'd19:   rsqrt_seed = 18'd118728;
        6'd20:   rsqrt_seed = 18'd115796;
        6'd21:   rsqrt_seed = 18'd113071;
        6'd22:   rsqrt_seed = 18'd110530;
        6'd23:   rsqrt_seed = 18'd108152;
        6'd24:   rsqrt_seed = 18'd105922;
        6'd25:   rsqrt_seed = 18'd103824;
        6'd26:   rsqrt_seed = 18'd101847;
        6'd27:   rsqrt_seed = 18'd99978;
        6'd28:   rsqrt_seed = 18'd98208;
        6'd29:   rsqrt_seed = 18'd96529;
        6'd30:   rsqrt_seed = 18'd94934;
        6'd31:   rsqrt_seed = 18'd93415;
        6'd32:   rsqrt_seed = 18'd91966;
        6'd33:   rsqrt_seed = 18'd90583;
        6'd34:   rsqrt_seed = 18'd89261;
        6'd35:   rsqrt_seed = 18'd87995;
        6'd36:   rsqrt_seed = 18'd86781;
        6'd37:   rsqrt_seed = 18'd85616;
        6'd38:   rsqrt_seed = 18'd84497;
        6'd39:   rsqrt_seed = 18'd83420;
        6'd40:   rsqrt_seed = 18'd82384;
        6'd41:   rsqrt_seed = 18'd81385;
        6'd42:   rsqrt_seed = 18'd80422;
        6'd43:   rsqrt_seed = 18'd79492;
        6'd44:   rsqrt_seed = 18'd78594;
        6'd45:   rsqrt_seed = 18'd77726;
        6'd46:   rsqrt_seed = 18'd76885;
        6'd47:   rsqrt_seed = 18'd76072;
        6'd48:   rsqrt_seed = 18'd75283;
        6'd49:   rsqrt_seed = 18'd74519;
        6'd50:   rsqrt_seed = 18'd73778;
        6'd51:   rsqrt_seed = 18'd73058;
        6'd52:   rsqrt_seed = 18'd72359;
        6'd53:   rsqrt_seed = 18'd71679;
        6'd54:   rsqrt_seed = 18'd71019;
        6'd55:   rsqrt_seed = 18'd70376;
        6'd56:   rsqrt_seed = 18'd69750;
        6'd57:   rsqrt_seed = 18'd69141;
        6'd58:   rsqrt_seed = 18'd68548;
        6'd59:   rsqrt_seed = 18'd67969;
        6'd60:   rsqrt_seed = 18'd67405;
        6'd61:   rsqrt_seed = 18'd66855;
        6'd62:   rsqrt_seed = 18'd66318;
        6'd63:   rsqrt_seed = 18'd65794;
        default: rsqrt_seed = 18'd131071;
      endcase
    end
  endfunction

  // Matrix entry from y, Q5.10 with saturation
  function signed [15:0] scale_entry;
    input [Y_W-1:0] y_value;
    input [4:0] zz_half;
    input [4:0] half_exponent;
    reg signed [7:0] shift;
    reg [Y_W:0] rounded;
    begin
      shift = $signed({3'b000, half_exponent}) + $signed({3'b000, zz_half}) - 8'sd22;
      if (shift >= 0) begin
        scale_entry = 16'sd32767;
      end else begin
        rounded = ({1'b0, y_value} + ({{Y_W{1'b0}}, 1'b1} << (-shift - 1))) >> (-shift);
        if (rounded > 19'd32767) begin
          scale_entry = 16'sd32767;
        end else begin
          scale_entry = rounded[15:0];
        end
      end
    end
  endfunction

  // Shift by a signed amount, left for positive
  function signed [WIDE_W-1:0] shift_signed;
    input signed [WIDE_W-1:0] value;
    input signed [7:0] amount;
    begin
      if (amount >= 0) begin
        shift_signed = value <<< amount;
      end else begin
        shift_signed = value >>> (-amount);
      end
    end
  endfunction

  wire [NORM_W-1:0] vi_value = {2'b00, sii_reg} << odd;
  wire signed [WIDE_W-1:0] siq_wide = $signed(
      {{(WIDE_W - SUM_W) {siq_reg[SUM_W-1]}}, siq_reg}
  ) <<< odd;
  wire signed [WIDE_W-1:0] sqq_wide = $signed({{(WIDE_W - SUM_W) {1'b0}}, sqq_reg}) <<< odd;
  wire signed [7:0] align = 8'sd34 - $signed({2'b00, zz_i_reg});
  wire signed [WIDE_W-1:0] siq_aligned = shift_signed(siq_wide, -align);
  wire signed [WIDE_W-1:0] residual = sqq_wide + shift_signed(
      {{(WIDE_W - 20) {t_reg[19]}}, t_reg}, align
  );
  wire [         NORM_W-1:0] vq_value = (residual < 1) ? {{(NORM_W - 1) {1'b0}}, 1'b1} :
      (residual >= (64'sd1 <<< NORM_W)) ? {NORM_W{1'b1}} : residual[NORM_W-1:0];
  // Only the top 16 bits of the normalized value are the mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORM_W-1:0] norm_shifted = norm_reg << zz_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [PROD_W-1:0] product = mul_p2_reg;
  wire signed [PROD_W-1:0] product_shift16 = product >>> 16;
  wire signed [PROD_W-1:0] c_negated = -product_shift16;
  wire [18:0] r_value = THREE[18:0] - product_shift16[18:0];

  wire                    good_pol = ((sii_reg >> exponent_reg) >= MIN_POWER) &&
      ((sqq_reg >> exponent_reg) >= MIN_POWER);

  // Micro-program
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      phase_reg <= 2'd0;
      pol_reg <= 1'b0;
      second_reg <= 1'b0;
      quad_reg <= 1'b0;
      done <= 1'b0;
      good <= 1'b0;
      good_x_reg <= 1'b0;
      x_m11 <= 16'sd0;
      x_m21 <= 16'sd0;
      x_m22 <= 16'sd0;
      y_m11 <= 16'sd0;
      y_m21 <= 16'sd0;
      y_m22 <= 16'sd0;
    end else begin
      done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            exponent_reg <= exponent;
            sii_reg <= x_sii;
            sqq_reg <= x_sqq;
            siq_reg <= x_siq;
            y_sii_reg <= y_sii;
            y_sqq_reg <= y_sqq;
            y_siq_reg <= y_siq;
            pol_reg <= 1'b0;
            state_reg <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          norm_reg  <= vi_value;
          quad_reg  <= 1'b0;
          state_reg <= ST_NORM_I;
        end

        ST_NORM_I, ST_NORM_Q: begin
          zz_reg <= lead_zeros_even(norm_reg);
          state_reg <= (state_reg == ST_NORM_I) ? ST_MANT_I : ST_MANT_Q;
        end

        ST_MANT_I, ST_MANT_Q: begin
          mant_reg <= norm_shifted[NORM_W-1:NORM_W-16];
          y_reg <= rsqrt_seed(norm_shifted[NORM_W-1:NORM_W-6]);
          if (state_reg == ST_MANT_I) begin
            zz_i_reg <= zz_reg;
          end
          second_reg <= 1'b0;
          phase_reg  <= 2'd0;
          state_reg  <= ST_NEWTON_S;
        end

        // s = (y*y) >> 16
        ST_NEWTON_S: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {2'b00, y_reg};
            mul_b_reg <= {2'b00, y_reg};
          end
          if (phase_reg == 2'd3) begin
            s_reg <= product_shift16[18:0];
            state_reg <= ST_NEWTON_P;
          end
        end

        // r = 3*2^16 - (mant*s) >> 16, kept in s_reg
        ST_NEWTON_P: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {4'd0, mant_reg};
            mul_b_reg <= {1'b0, s_reg};
          end
          if (phase_reg == 2'd3) begin
            s_reg <= r_value;
            state_reg <= ST_NEWTON_Y;
          end
        end

        // y = (y*r) >> 17
        ST_NEWTON_Y: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {2'b00, y_reg};
            mul_b_reg <= {1'b0, s_reg};
          end
          if (phase_reg == 2'd3) begin
            y_reg <= product[Y_W+16:17];
            second_reg <= 1'b1;
            if (!second_reg) begin
              state_reg <= ST_NEWTON_S;
            end else begin
              state_reg <= quad_reg ? ST_M22 : ST_M11;
            end
          end
        end

        ST_M11: begin
          m11_reg   <= scale_entry(y_reg, zz_reg[5:1], exponent_half);
          phase_reg <= 2'd0;
          state_reg <= ST_INV;
        end

        // inv = (y*y) >> 16
        ST_INV: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {2'b00, y_reg};
            mul_b_reg <= {2'b00, y_reg};
          end
          if (phase_reg == 2'd3) begin
            inv_reg   <= product_shift16[18:0];
            state_reg <= ST_ALIGN;
          end
        end

        ST_ALIGN: begin
          if (siq_aligned > 64'sd131071) begin
            siqa_reg <= 18'sd131071;
          end else if (siq_aligned < -64'sd131072) begin
            siqa_reg <= -18'sd131072;
          end else begin
            siqa_reg <= siq_aligned[17:0];
          end
          phase_reg <= 2'd0;
          state_reg <= ST_C;
        end

        // c = -(siqa*inv) >>> 16
        ST_C: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {{2{siqa_reg[17]}}, siqa_reg};
            mul_b_reg <= {1'b0, inv_reg};
          end
          if (phase_reg == 2'd3) begin
            if (c_negated > 40'sd131071) begin
              c_reg <= 18'sd131071;
            end else if (c_negated < -40'sd131072) begin
              c_reg <= -18'sd131072;
            end else begin
              c_reg <= c_negated[17:0];
            end
            state_reg <= ST_T;
          end
        end

        // t = (c*siqa) >>> 16
        ST_T: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd0) begin
            mul_a_reg <= {{2{c_reg[17]}}, c_reg};
            mul_b_reg <= {{2{siqa_reg[17]}}, siqa_reg};
          end
          if (phase_reg == 2'd3) begin
            t_reg <= product_shift16[19:0];
            state_reg <= ST_RESIDUAL;
          end
        end

        ST_RESIDUAL: begin
          norm_reg  <= vq_value;
          quad_reg  <= 1'b1;
          state_reg <= ST_NORM_Q;
        end

        // m22, then m21 = (m22*c) >>> 16
        ST_M22: begin
          m22_reg   <= scale_entry(y_reg, zz_reg[5:1], exponent_half);
          mul_a_reg <= {{4{1'b0}}, scale_entry(y_reg, zz_reg[5:1], exponent_half)};
          mul_b_reg <= {{2{c_reg[17]}}, c_reg};
          phase_reg <= 2'd1;
          state_reg <= ST_M21;
        end

        ST_M21: begin
          phase_reg <= phase_reg + 2'd1;
          if (phase_reg == 2'd3) begin
            if (!pol_reg) begin
              x_m11 <= m11_reg;
              x_m22 <= m22_reg;
              x_m21 <= (product_shift16 > 40'sd32767) ? 16'sd32767 :
                  (product_shift16 < -40'sd32768) ? -16'sd32768 : product_shift16[15:0];
              good_x_reg <= good_pol;
            end else begin
              y_m11 <= m11_reg;
              y_m22 <= m22_reg;
              y_m21 <= (product_shift16 > 40'sd32767) ? 16'sd32767 :
                  (product_shift16 < -40'sd32768) ? -16'sd32768 : product_shift16[15:0];
            end
            state_reg <= ST_NEXT;
          end
        end

        ST_NEXT: begin
          if (!pol_reg) begin
            pol_reg   <= 1'b1;
            sii_reg   <= y_sii_reg;
            sqq_reg   <= y_sqq_reg;
            siq_reg   <= y_siq_reg;
            state_reg <= ST_LOAD;
          end else begin
            good <= good_x_reg && good_pol;
            done <= 1'b1;
            state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

endmodule
