`include "tg_defs.vh"

// Cross-cycle accumulation of one kept output sample. The four inverse-transform words of a
// block are turned by the chunk's twiddle of the block cycle and summed, and the sum is
// rounded and saturated to 12 bits on the last cycle.
module tg_cdc_acc #(
    parameter WI    = 24,
    parameter GUARD = 2
) (
    input  wire              clk,
    input  wire              acc_valid,
    input  wire [       1:0] acc_cyc,
    input  wire [       1:0] chunk,
    input  wire [  2*WI-1:0] in_data,
    output reg  [`TG_CW-1:0] out_data
);

  localparam DW = `TG_DW;
  localparam ACC_W = WI + 2;
  localparam signed [ACC_W-1:0] DATA_MAX = (1 <<< (DW - 1)) - 1;
  localparam signed [ACC_W-1:0] DATA_MIN = -(1 <<< (DW - 1));
  localparam signed [ACC_W-1:0] ACC_ROUND = 1 <<< (GUARD + 1);

  wire signed [ACC_W-1:0] z_re = $signed({{(ACC_W - WI) {in_data[WI-1]}}, in_data[0+:WI]});
  wire signed [ACC_W-1:0] z_im = $signed({{(ACC_W - WI) {in_data[2*WI-1]}}, in_data[WI+:WI]});
  wire [1:0] turn = chunk * acc_cyc;
  reg signed [ACC_W-1:0] term_re;
  reg signed [ACC_W-1:0] term_im;
  reg signed [ACC_W-1:0] acc_re_reg;
  reg signed [ACC_W-1:0] acc_im_reg;

  always @* begin
    case (turn)
      2'd0: begin
        term_re = z_re;
        term_im = z_im;
      end
      2'd1: begin
        term_re = -z_im;
        term_im = z_re;
      end
      2'd2: begin
        term_re = -z_re;
        term_im = -z_im;
      end
      default: begin
        term_re = z_im;
        term_im = -z_re;
      end
    endcase
  end

  // Saturation keeps DW bits, the rest only feed the range compare.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] final_re = (acc_re_reg + term_re) >>> (GUARD + 2);
  wire signed [ACC_W-1:0] final_im = (acc_im_reg + term_im) >>> (GUARD + 2);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DW-1:0] out_re = (final_re > DATA_MAX) ? DATA_MAX[DW-1:0] :
      (final_re < DATA_MIN) ? DATA_MIN[DW-1:0] : final_re[DW-1:0];
  wire [DW-1:0] out_im = (final_im > DATA_MAX) ? DATA_MAX[DW-1:0] :
      (final_im < DATA_MIN) ? DATA_MIN[DW-1:0] : final_im[DW-1:0];

  // The rounding constant of the final shift is loaded with the first term.
  always @(posedge clk) begin
    if (acc_valid) begin
      if (acc_cyc == 2'd0) begin
        acc_re_reg <= term_re + ACC_ROUND;
        acc_im_reg <= term_im + ACC_ROUND;
      end else begin
        acc_re_reg <= acc_re_reg + term_re;
        acc_im_reg <= acc_im_reg + term_im;
      end
    end
  end

  always @(posedge clk) begin
    if (acc_valid && acc_cyc == 2'd3) begin
      out_data <= {out_im, out_re};
    end
  end

endmodule
