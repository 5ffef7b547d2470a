`include "tg_defs.vh"

// Pipelined adder tree that adds groups of up to four terms per stage. The inputs must be
// registers, and the sum leaves STAGES clocks after them (2, 3 or 4 stages, N up to 4^STAGES).
module tg_mimo_tree #(
    parameter N = 60,
    parameter IW = 26,
    parameter OW = 32,
    parameter STAGES = 3
) (
    input  wire            clk,
    input  wire [N*IW-1:0] in_terms,
    output wire [  OW-1:0] out_sum
);

  localparam N1 = (N + 3) / 4;
  localparam N2 = (N1 + 3) / 4;
  localparam N3 = (N2 + 3) / 4;
  localparam N4 = (N3 + 3) / 4;

  function [OW-1:0] add4;
    input [4*OW-1:0] terms;
    begin
      add4 = terms[0+:OW] + terms[OW+:OW] + terms[2*OW+:OW] + terms[3*OW+:OW];
    end
  endfunction

  // Sign-extended and zero-padded input groups
  wire [4*N1*OW-1:0] level0;
  reg  [  N1*OW-1:0] sum1_reg;
  reg  [  N2*OW-1:0] sum2_reg;
  wire [4*N2*OW-1:0] level1;

  genvar g;
  generate
    for (g = 0; g < 4 * N1; g = g + 1) begin : g_level0
      if (g < N) begin : g_term
        assign level0[g*OW+:OW] = {{(OW - IW) {in_terms[g*IW+IW-1]}}, in_terms[g*IW+:IW]};
      end else begin : g_pad
        assign level0[g*OW+:OW] = {OW{1'b0}};
      end
    end
    for (g = 0; g < 4 * N2; g = g + 1) begin : g_level1
      if (g < N1) begin : g_term
        assign level1[g*OW+:OW] = sum1_reg[g*OW+:OW];
      end else begin : g_pad
        assign level1[g*OW+:OW] = {OW{1'b0}};
      end
    end
  endgenerate

  integer i;

  always @(posedge clk) begin
    for (i = 0; i < N1; i = i + 1) begin
      sum1_reg[i*OW+:OW] <= add4(level0[(4*i)*OW+:4*OW]);
    end
    for (i = 0; i < N2; i = i + 1) begin
      sum2_reg[i*OW+:OW] <= add4(level1[(4*i)*OW+:4*OW]);
    end
  end

  generate
    if (STAGES == 2) begin : g_out2
      assign out_sum = sum2_reg[OW-1:0];
    end else begin : g_deeper
      wire [4*N3*OW-1:0] level2;
      reg  [  N3*OW-1:0] sum3_reg;

      for (g = 0; g < 4 * N3; g = g + 1) begin : g_level2
        if (g < N2) begin : g_term
          assign level2[g*OW+:OW] = sum2_reg[g*OW+:OW];
        end else begin : g_pad
          assign level2[g*OW+:OW] = {OW{1'b0}};
        end
      end

      always @(posedge clk) begin
        for (i = 0; i < N3; i = i + 1) begin
          sum3_reg[i*OW+:OW] <= add4(level2[(4*i)*OW+:4*OW]);
        end
      end

      if (STAGES == 3) begin : g_out3
        assign out_sum = sum3_reg[OW-1:0];
      end else begin : g_out4
        wire [4*N4*OW-1:0] level3;
        reg  [  N4*OW-1:0] sum4_reg;

        for (g = 0; g < 4 * N4; g = g + 1) begin : g_level3
          if (g < N3) begin : g_term
            assign level3[g*OW+:OW] = sum3_reg[g*OW+:OW];
          end else begin : g_pad
            assign level3[g*OW+:OW] = {OW{1'b0}};
          end
        end

        always @(posedge clk) begin
          for (i = 0; i < N4; i = i + 1) begin
            sum4_reg[i*OW+:OW] <= add4(level3[(4*i)*OW+:4*OW]);
          end
        end

        assign out_sum = sum4_reg[OW-1:0];
      end
    end
  endgenerate

endmodule
