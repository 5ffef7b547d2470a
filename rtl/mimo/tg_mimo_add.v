// Sum of four or eight terms as a carry-save tree and one carry-propagate add
module tg_mimo_add #(
    parameter NIN = 4,
    parameter W   = 32
) (
    input  wire [NIN*W-1:0] in_terms,
    output wire [    W-1:0] out_sum
);

  function [W-1:0] csa_sum;
    input [W-1:0] a;
    input [W-1:0] b;
    input [W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  // The carry out of the top bit is dropped, the sum is exact modulo 2^W
  /* verilator lint_off UNUSEDSIGNAL */
  function [W-1:0] csa_carry;
    input [W-1:0] a;
    input [W-1:0] b;
    input [W-1:0] c;
    begin
      csa_carry = {(a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]), 1'b0};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [W-1:0] t[0:NIN-1];

  genvar g;
  generate
    for (g = 0; g < NIN; g = g + 1) begin : g_term
      assign t[g] = in_terms[g*W+:W];
    end

    if (NIN == 8) begin : g_eight
      // Eight rows to six, four, three and two
      wire [W-1:0] s0 = csa_sum(t[0], t[1], t[2]);
      wire [W-1:0] c0 = csa_carry(t[0], t[1], t[2]);
      wire [W-1:0] s1 = csa_sum(t[3], t[4], t[5]);
      wire [W-1:0] c1 = csa_carry(t[3], t[4], t[5]);
      wire [W-1:0] s2 = csa_sum(s0, c0, s1);
      wire [W-1:0] c2 = csa_carry(s0, c0, s1);
      wire [W-1:0] s3 = csa_sum(c1, t[6], t[7]);
      wire [W-1:0] c3 = csa_carry(c1, t[6], t[7]);
      wire [W-1:0] s4 = csa_sum(s2, c2, s3);
      wire [W-1:0] c4 = csa_carry(s2, c2, s3);
      wire [W-1:0] s5 = csa_sum(s4, c4, c3);
      wire [W-1:0] c5 = csa_carry(s4, c4, c3);
      assign out_sum = s5 + c5;
    end else begin : g_four
      // Four rows to three and two
      wire [W-1:0] s0 = csa_sum(t[0], t[1], t[2]);
      wire [W-1:0] c0 = csa_carry(t[0], t[1], t[2]);
      wire [W-1:0] s1 = csa_sum(s0, c0, t[3]);
      wire [W-1:0] c1 = csa_carry(s0, c0, t[3]);
      assign out_sum = s1 + c1;
    end
  endgenerate

endmodule
