// Sum of four or eight terms as a carry-save tree and one carry-propagate add
module tg_mimo_add #(
    parameter NIN = 4,
    parameter W   = 32,
    parameter SELECT = 0,
    parameter SELECT_HIGH = 0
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
  wire [W-1:0] sum_row;
  wire [W-1:0] carry_row;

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
      assign sum_row   = csa_sum(s4, c4, c3);
      assign carry_row = csa_carry(s4, c4, c3);
    end else begin : g_four
      // Four rows to three and two
      wire [W-1:0] s0 = csa_sum(t[0], t[1], t[2]);
      wire [W-1:0] c0 = csa_carry(t[0], t[1], t[2]);
      assign sum_row   = csa_sum(s0, c0, t[3]);
      assign carry_row = csa_carry(s0, c0, t[3]);
    end

    // With SELECT set, the bits from SELECT up are added for both carries out of the bits below
    // and picked by that carry. Synthesis builds a plain add as one ripple chain, which is late
    // where the next register is far away. SELECT_HIGH splits the upper part once more.
    if (SELECT > 0 && SELECT_HIGH > SELECT) begin : g_select3
      localparam MID_W = SELECT_HIGH - SELECT;
      localparam HIGH_W = W - SELECT_HIGH;
      wire [SELECT:0] low = {1'b0, sum_row[SELECT-1:0]} + {1'b0, carry_row[SELECT-1:0]};
      wire [MID_W:0] mid_0 = {1'b0, sum_row[SELECT_HIGH-1:SELECT]} +
          {1'b0, carry_row[SELECT_HIGH-1:SELECT]};
      wire [MID_W:0] mid_1 = {1'b0, sum_row[SELECT_HIGH-1:SELECT]} +
          {1'b0, carry_row[SELECT_HIGH-1:SELECT]} + {{MID_W{1'b0}}, 1'b1};
      wire [HIGH_W-1:0] high_0 = sum_row[W-1:SELECT_HIGH] + carry_row[W-1:SELECT_HIGH];
      wire [HIGH_W-1:0] high_1 = sum_row[W-1:SELECT_HIGH] + carry_row[W-1:SELECT_HIGH] +
          {{(HIGH_W - 1) {1'b0}}, 1'b1};
      wire [MID_W:0] mid = low[SELECT] ? mid_1 : mid_0;
      assign out_sum = {mid[MID_W] ? high_1 : high_0, mid[MID_W-1:0], low[SELECT-1:0]};
    end else if (SELECT > 0) begin : g_select
      localparam HIGH_W = W - SELECT;
      wire [SELECT:0] low = {1'b0, sum_row[SELECT-1:0]} + {1'b0, carry_row[SELECT-1:0]};
      wire [HIGH_W-1:0] high_0 = sum_row[W-1:SELECT] + carry_row[W-1:SELECT];
      wire [HIGH_W-1:0] high_1 = sum_row[W-1:SELECT] + carry_row[W-1:SELECT] +
          {{(HIGH_W - 1) {1'b0}}, 1'b1};
      assign out_sum = {low[SELECT] ? high_1 : high_0, low[SELECT-1:0]};
    end else begin : g_single
      assign out_sum = sum_row + carry_row;
    end
  endgenerate

endmodule
