`include "tg_defs.vh"

// Pipelined adder tree. The first stage adds groups of FIRST terms (4 or 8) and every later stage
// groups of four, each with one carry-propagate add as wide as its exact sum. The inputs must be
// registers, and the sum leaves STAGES clocks after them (2, 3 or 4 stages). With CARRY_SELECT
// set, every carry-propagate add is split in two halves with a carry select.
module tg_mimo_tree #(
    parameter N = 60,
    parameter IW = 26,
    parameter OW = 32,
    parameter STAGES = 3,
    parameter FIRST = 4,
    parameter CARRY_SELECT = 0
) (
    input  wire            clk,
    input  wire [N*IW-1:0] in_terms,
    output wire [  OW-1:0] out_sum
);

  localparam FIRST_LOG2 = (FIRST == 8) ? 3 : 2;
  localparam N1 = (N + FIRST - 1) >> FIRST_LOG2;
  localparam N2 = (N1 + 3) >> 2;
  localparam N3 = (N2 + 3) >> 2;
  localparam N4 = (N3 + 3) >> 2;

  // Each stage is only as wide as its largest exact sum
  localparam W1 = (IW + FIRST_LOG2 < OW) ? IW + FIRST_LOG2 : OW;
  localparam W2 = (W1 + 2 < OW) ? W1 + 2 : OW;
  localparam W3 = (W2 + 2 < OW) ? W2 + 2 : OW;
  localparam W4 = (W3 + 2 < OW) ? W3 + 2 : OW;

  // Sign-extended and zero-padded groups
  wire [FIRST*N1*W1-1:0] level0;
  wire [    4*N2*W2-1:0] level1;
  wire [      N1*W1-1:0] sum1;
  wire [      N2*W2-1:0] sum2;
  reg  [      N1*W1-1:0] sum1_reg;
  reg  [      N2*W2-1:0] sum2_reg;

  genvar g;
  generate
    for (g = 0; g < FIRST * N1; g = g + 1) begin : g_level0
      if (g < N) begin : g_term
        assign level0[g*W1+:W1] = {{(W1 - IW + 1) {in_terms[g*IW+IW-1]}}, in_terms[g*IW+:IW-1]};
      end else begin : g_pad
        assign level0[g*W1+:W1] = {W1{1'b0}};
      end
    end
    for (g = 0; g < N1; g = g + 1) begin : g_add1
      tg_mimo_add #(
          .NIN   (FIRST),
          .W     (W1),
          .SELECT(CARRY_SELECT ? W1 / 2 : 0)
      ) u_add (
          .in_terms(level0[g*FIRST*W1+:FIRST*W1]),
          .out_sum (sum1[g*W1+:W1])
      );
    end

    for (g = 0; g < 4 * N2; g = g + 1) begin : g_level1
      if (g < N1) begin : g_term
        assign level1[g*W2+:W2] = {{(W2 - W1 + 1) {sum1_reg[g*W1+W1-1]}}, sum1_reg[g*W1+:W1-1]};
      end else begin : g_pad
        assign level1[g*W2+:W2] = {W2{1'b0}};
      end
    end
    for (g = 0; g < N2; g = g + 1) begin : g_add2
      tg_mimo_add #(
          .NIN   (4),
          .W     (W2),
          .SELECT(CARRY_SELECT ? W2 / 2 : 0)
      ) u_add (
          .in_terms(level1[g*4*W2+:4*W2]),
          .out_sum (sum2[g*W2+:W2])
      );
    end
  endgenerate

  always @(posedge clk) begin
    sum1_reg <= sum1;
    sum2_reg <= sum2;
  end

  generate
    if (STAGES == 2) begin : g_out2
      assign out_sum = {{(OW - W2 + 1) {sum2_reg[W2-1]}}, sum2_reg[W2-2:0]};
    end else begin : g_deeper
      wire [4*N3*W3-1:0] level2;
      wire [  N3*W3-1:0] sum3;
      reg  [  N3*W3-1:0] sum3_reg;

      for (g = 0; g < 4 * N3; g = g + 1) begin : g_level2
        if (g < N2) begin : g_term
          assign level2[g*W3+:W3] = {{(W3 - W2 + 1) {sum2_reg[g*W2+W2-1]}}, sum2_reg[g*W2+:W2-1]};
        end else begin : g_pad
          assign level2[g*W3+:W3] = {W3{1'b0}};
        end
      end
      for (g = 0; g < N3; g = g + 1) begin : g_add3
        tg_mimo_add #(
            .NIN   (4),
            .W     (W3),
            .SELECT(CARRY_SELECT ? W3 / 2 : 0)
        ) u_add (
            .in_terms(level2[g*4*W3+:4*W3]),
            .out_sum (sum3[g*W3+:W3])
        );
      end

      always @(posedge clk) begin
        sum3_reg <= sum3;
      end

      if (STAGES == 3) begin : g_out3
        assign out_sum = {{(OW - W3 + 1) {sum3_reg[W3-1]}}, sum3_reg[W3-2:0]};
      end else begin : g_out4
        wire [4*N4*W4-1:0] level3;
        wire [  N4*W4-1:0] sum4;
        reg  [  N4*W4-1:0] sum4_reg;

        for (g = 0; g < 4 * N4; g = g + 1) begin : g_level3
          if (g < N3) begin : g_term
            assign level3[g*W4+:W4] = {{(W4 - W3 + 1) {sum3_reg[g*W3+W3-1]}}, sum3_reg[g*W3+:W3-1]};
          end else begin : g_pad
            assign level3[g*W4+:W4] = {W4{1'b0}};
          end
        end
        for (g = 0; g < N4; g = g + 1) begin : g_add4
          tg_mimo_add #(
              .NIN   (4),
              .W     (W4),
              .SELECT(CARRY_SELECT ? W4 / 2 : 0)
          ) u_add (
              .in_terms(level3[g*4*W4+:4*W4]),
              .out_sum (sum4[g*W4+:W4])
          );
        end

        always @(posedge clk) begin
          sum4_reg <= sum4;
        end

        assign out_sum = {{(OW - W4 + 1) {sum4_reg[W4-1]}}, sum4_reg[W4-2:0]};
      end
    end
  endgenerate

endmodule
