`include "tg_defs.vh"

// Pipelined CORDIC in vectoring mode: angle and scaled magnitude of (x, y).
// A first stage folds the left half plane over by half a turn, then ITER stages of one
// micro-rotation each drive y to zero. The angle is kept with 4 guard bits and rounded to
// 16 bits at the output. Registers advance on every edge of clk, which callers gate.
module tg_atan2 #(
    parameter IN_W = 16,
    parameter ITER = 12
) (
    input  wire            clk,
    input  wire [IN_W-1:0] in_x,
    input  wire [IN_W-1:0] in_y,
    output wire [    15:0] angle,
    output wire [IN_W+1:0] mag
);

  localparam W = IN_W + 2;
  localparam Z_W = 20;
  localparam HALF_TURN = 20'h80000;

  function [Z_W-1:0] step_angle;
    input integer index;
    begin
      case (index)
        0: step_angle = 20'd131072;
        1: step_angle = 20'd77376;
        2: step_angle = 20'd40884;
        3: step_angle = 20'd20753;
        4: step_angle = 20'd10417;
        5: step_angle = 20'd5213;
        6: step_angle = 20'd2607;
        7: step_angle = 20'd1304;
        8: step_angle = 20'd652;
        9: step_angle = 20'd326;
        10: step_angle = 20'd163;
        11: step_angle = 20'd81;
        12: step_angle = 20'd41;
        13: step_angle = 20'd20;
        default: step_angle = 20'd0;
      endcase
    end
  endfunction

  reg signed  [  W-1:0] x_reg                             [0:ITER];
  reg signed  [  W-1:0] y_reg                             [0:ITER];
  reg         [Z_W-1:0] z_reg                             [0:ITER];
  reg         [ ITER:0] zero_reg;

  wire signed [  W-1:0] x_ext = {{2{in_x[IN_W-1]}}, in_x};
  wire signed [  W-1:0] y_ext = {{2{in_y[IN_W-1]}}, in_y};

  // A zero vector has no angle, and we report 0 rather than the sum of the step angles.
  always @(posedge clk) begin
    zero_reg <= {zero_reg[ITER-1:0], (in_x == {IN_W{1'b0}}) && (in_y == {IN_W{1'b0}})};
  end

  // fold to the right half plane
  always @(posedge clk) begin
    if (x_ext < 0) begin
      x_reg[0] <= -x_ext;
      y_reg[0] <= -y_ext;
      z_reg[0] <= HALF_TURN;
    end else begin
      x_reg[0] <= x_ext;
      y_reg[0] <= y_ext;
      z_reg[0] <= {Z_W{1'b0}};
    end
  end

  // micro-rotations
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      always @(posedge clk) begin
        if (!y_reg[i][W-1]) begin
          x_reg[i+1] <= x_reg[i] + (y_reg[i] >>> i);
          y_reg[i+1] <= y_reg[i] - (x_reg[i] >>> i);
          z_reg[i+1] <= z_reg[i] + step_angle(i);
        end else begin
          x_reg[i+1] <= x_reg[i] - (y_reg[i] >>> i);
          y_reg[i+1] <= y_reg[i] + (x_reg[i] >>> i);
          z_reg[i+1] <= z_reg[i] - step_angle(i);
        end
      end
    end
  endgenerate

  // round away the guard bits
  assign angle = zero_reg[ITER] ? 16'd0 : z_reg[ITER][Z_W-1:4] + {15'd0, z_reg[ITER][3]};
  assign mag   = x_reg[ITER];

endmodule
