`include "tg_defs.vh"

// One lane of the blind phase search: the symbol is reduced to 8 bits, turned by each of the
// 32 test phases with 8-bit coefficients, and the squared distance of every turned symbol to
// the nearest 16QAM point is rounded and saturated to 5 bits. Four register stages.
module tg_cpr_bps_lane (
    input  wire              clk,
    input  wire [`TG_CW-1:0] in_data,
    output wire [  32*5-1:0] distance
);

  localparam DW = `TG_DW;
  localparam TESTS = 32;
  localparam RED_W = 8;
  localparam RED_SHIFT = 4;
  localparam COEF_W = 8;
  localparam COEF_SHIFT = 6;
  localparam PROD_W = RED_W + COEF_W;
  localparam ROT_W = 9;
  localparam ERR_W = 5;
  localparam SQ_W = 2 * ERR_W + 1;
  localparam SQ_SHIFT = 3;
  localparam DIST_W = 5;
  localparam INNER = 14;
  localparam OUTER = 42;
  localparam EDGE = 28;

  // round(64 cos(pi (t - 16) / 64))
  function signed [COEF_W-1:0] test_cos;
    input integer test;
    begin
      case ((test < 16) ? 16 - test : test - 16)
        0, 1, 2: test_cos = 64;
        3, 4: test_cos = 63;
        5: test_cos = 62;
        6: test_cos = 61;
        7: test_cos = 60;
        8: test_cos = 59;
        9: test_cos = 58;
        10: test_cos = 56;
        11: test_cos = 55;
        12: test_cos = 53;
        13: test_cos = 51;
        14: test_cos = 49;
        15: test_cos = 47;
        default: test_cos = 45;
      endcase
    end
  endfunction

  // round(64 sin(pi (t - 16) / 64))
  function signed [COEF_W-1:0] test_sin;
    input integer test;
    reg signed [COEF_W-1:0] magnitude;
    begin
      case ((test < 16) ? 16 - test : test - 16)
        0: magnitude = 0;
        1: magnitude = 3;
        2: magnitude = 6;
        3: magnitude = 9;
        4: magnitude = 12;
        5: magnitude = 16;
        6: magnitude = 19;
        7: magnitude = 22;
        8: magnitude = 24;
        9: magnitude = 27;
        10: magnitude = 30;
        11: magnitude = 33;
        12: magnitude = 36;
        13: magnitude = 38;
        14: magnitude = 41;
        15: magnitude = 43;
        default: magnitude = 45;
      endcase
      test_sin = (test < 16) ? -magnitude : magnitude;
    end
  endfunction

  // Error from the nearest 16QAM level in the reduced scale
  function signed [ROT_W:0] level_error;
    input signed [ROT_W-1:0] value;
    reg signed [ROT_W:0] wide;
    begin
      wide = {value[ROT_W-1], value};
      if (wide >= EDGE) begin
        level_error = wide - OUTER;
      end else if (wide >= 0) begin
        level_error = wide - INNER;
      end else if (wide >= -EDGE) begin
        level_error = wide + INNER;
      end else begin
        level_error = wide + OUTER;
      end
    end
  endfunction

  // reduced symbol
  wire signed [RED_W-1:0] reduced_re;
  wire signed [RED_W-1:0] reduced_im;
  reg signed  [RED_W-1:0] re_reg;
  reg signed  [RED_W-1:0] im_reg;

  tg_round_sat #(
      .IN_W (DW),
      .SHIFT(RED_SHIFT),
      .OUT_W(RED_W)
  ) u_reduce_re (
      .in_value (in_data[DW-1:0]),
      .out_value(reduced_re)
  );

  tg_round_sat #(
      .IN_W (DW),
      .SHIFT(RED_SHIFT),
      .OUT_W(RED_W)
  ) u_reduce_im (
      .in_value (in_data[2*DW-1:DW]),
      .out_value(reduced_im)
  );

  always @(posedge clk) begin
    re_reg <= reduced_re;
    im_reg <= reduced_im;
  end

  // Rotation sums before rounding, observed only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TESTS*2*PROD_W-1:0] turned;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar t;
  generate
    for (t = 0; t < TESTS; t = t + 1) begin : g_test
      localparam signed [COEF_W-1:0] COS = test_cos(t);
      localparam signed [COEF_W-1:0] SIN = test_sin(t);
      wire signed [PROD_W-1:0] turned_re = re_reg * COS + im_reg * SIN;
      wire signed [PROD_W-1:0] turned_im = im_reg * COS - re_reg * SIN;
      wire signed [ROT_W-1:0] rot_re;
      wire signed [ROT_W-1:0] rot_im;
      reg signed [ROT_W-1:0] rot_re_reg;
      reg signed [ROT_W-1:0] rot_im_reg;
      wire signed [ERR_W-1:0] err_re;
      wire signed [ERR_W-1:0] err_im;
      reg signed [ERR_W-1:0] err_re_reg;
      reg signed [ERR_W-1:0] err_im_reg;
      wire signed [SQ_W-1:0] square_sum = err_re_reg * err_re_reg + err_im_reg * err_im_reg;
      // The rounded distance is never negative, so its sign bit drops out.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DIST_W:0] rounded_dist;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [DIST_W-1:0] dist_reg;

      // test rotation
      tg_round_sat #(
          .IN_W (PROD_W),
          .SHIFT(COEF_SHIFT),
          .OUT_W(ROT_W)
      ) u_rot_re (
          .in_value (turned_re),
          .out_value(rot_re)
      );

      tg_round_sat #(
          .IN_W (PROD_W),
          .SHIFT(COEF_SHIFT),
          .OUT_W(ROT_W)
      ) u_rot_im (
          .in_value (turned_im),
          .out_value(rot_im)
      );

      always @(posedge clk) begin
        rot_re_reg <= rot_re;
        rot_im_reg <= rot_im;
      end

      // error to the nearest level
      tg_round_sat #(
          .IN_W (ROT_W + 1),
          .SHIFT(0),
          .OUT_W(ERR_W)
      ) u_err_re (
          .in_value (level_error(rot_re_reg)),
          .out_value(err_re)
      );

      tg_round_sat #(
          .IN_W (ROT_W + 1),
          .SHIFT(0),
          .OUT_W(ERR_W)
      ) u_err_im (
          .in_value (level_error(rot_im_reg)),
          .out_value(err_im)
      );

      always @(posedge clk) begin
        err_re_reg <= err_re;
        err_im_reg <= err_im;
      end

      // squared distance, never negative
      tg_round_sat #(
          .IN_W (SQ_W),
          .SHIFT(SQ_SHIFT),
          .OUT_W(DIST_W + 1)
      ) u_dist (
          .in_value (square_sum),
          .out_value(rounded_dist)
      );

      always @(posedge clk) begin
        dist_reg <= rounded_dist[DIST_W-1:0];
      end

      assign distance[t*DIST_W+:DIST_W]   = dist_reg;
      assign turned[2*t*PROD_W+:2*PROD_W] = {turned_im, turned_re};
    end
  endgenerate

endmodule
