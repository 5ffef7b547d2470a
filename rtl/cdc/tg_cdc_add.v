// Carry-select add of two W-bit words with the carry out. Synthesis builds a plain add as one
// ripple chain, which is too slow past about 28 bits at full size, so the upper half is formed
// for both carries and picked by the carry of the lower half.
module tg_cdc_add #(
    parameter W = 32
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    output wire [  W:0] sum
);
  localparam LOW_W = W / 2;
  localparam HIGH_W = W - LOW_W;

  wire [ LOW_W:0] low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
  wire [HIGH_W:0] high_0 = {1'b0, a[W-1:LOW_W]} + {1'b0, b[W-1:LOW_W]};
  wire [HIGH_W:0] high_1 = {1'b0, a[W-1:LOW_W]} + {1'b0, b[W-1:LOW_W]} + {{HIGH_W{1'b0}}, 1'b1};

  assign sum = {low[LOW_W] ? high_1 : high_0, low[LOW_W-1:0]};

endmodule
