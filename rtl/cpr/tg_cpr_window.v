`include "tg_defs.vh"

// Sliding window sums of one stream over 2W+1 symbols across lanes and neighboring vectors.
// Each vector's lane prefix sums plus the running total of all earlier vectors give a running
// sum R, and a lane's window sum is R[g+W] - R[g-W-1], picked out of the look-ahead history by
// two shifters on W. Sums wrap at WIDTH bits, which callers size so that a window sum fits.
module tg_cpr_window #(
    parameter NS          = 128,
    parameter WIDTH       = 21,
    parameter TERM_STAGES = 0
) (
    input  wire                          clk,
    input  wire                          ctrl_clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    input  wire [                   3:0] window,
    input  wire [`TG_NSYM(NS)*WIDTH-1:0] terms,
    output wire [`TG_NSYM(NS)*WIDTH-1:0] sums
);

  localparam NSYM = `TG_NSYM(NS);
  localparam WMAX = 15;
  localparam SHIFT_LEVELS = 4;
  localparam LOOK = (WMAX + NSYM - 1) / NSYM;
  localparam SPAN = (2 * LOOK + 1) * NSYM;
  localparam CENTER = LOOK * NSYM;
  localparam LEVELS = $clog2(NSYM);
  localparam ROW = NSYM + WMAX;

  // lane prefix sums, one adder level per stage
  wire [NSYM*WIDTH-1:0] level[0:LEVELS];

  assign level[0] = terms;

  genvar l;
  genvar k;
  generate
    for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
      localparam DIST = 1 << (l - 1);
      wire [NSYM*WIDTH-1:0] partial;
      reg  [NSYM*WIDTH-1:0] partial_reg;

      for (k = 0; k < NSYM; k = k + 1) begin : g_lane
        if (k >= DIST) begin : g_add
          assign partial[k*WIDTH+:WIDTH] = level[l-1][k*WIDTH+:WIDTH] +
              level[l-1][(k-DIST)*WIDTH+:WIDTH];
        end else begin : g_pass
          assign partial[k*WIDTH+:WIDTH] = level[l-1][k*WIDTH+:WIDTH];
        end
      end

      always @(posedge clk) begin
        partial_reg <= partial;
      end

      assign level[l] = partial_reg;
    end
  endgenerate

  // running sums
  wire [NSYM*WIDTH-1:0] prefix = level[LEVELS];
  wire [     WIDTH-1:0] total = prefix[(NSYM-1)*WIDTH+:WIDTH];
  reg  [     WIDTH-1:0] base_reg;
  wire [NSYM*WIDTH-1:0] running;
  reg  [NSYM*WIDTH-1:0] running_reg                           [0:2*LOOK];

  // Only differences of running sums are used, so the base may start anywhere. It is reset and
  // adds nothing until the term and prefix stages hold data of this reset, because in a
  // four-state simulation one unknown total would leave every later window sum unknown.
  localparam PRIME = TERM_STAGES + LEVELS;
  localparam PRIME_W = $clog2(PRIME + 1);

  reg [PRIME_W-1:0] prime_reg;
  wire              primed = (prime_reg == PRIME[PRIME_W-1:0]);

  always @(posedge ctrl_clk) begin
    if (!rst_n) begin
      base_reg  <= {WIDTH{1'b0}};
      prime_reg <= {PRIME_W{1'b0}};
    end else if (in_valid) begin
      if (primed) begin
        base_reg <= base_reg + total;
      end else begin
        prime_reg <= prime_reg + 1'b1;
      end
    end
  end

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_running
      assign running[k*WIDTH+:WIDTH] = base_reg + prefix[k*WIDTH+:WIDTH];
    end
  endgenerate

  always @(posedge clk) begin
    running_reg[0] <= running;
  end

  genvar j;
  generate
    for (j = 1; j <= 2 * LOOK; j = j + 1) begin : g_history
      always @(posedge clk) begin
        running_reg[j] <= running_reg[j-1];
      end
    end
  endgenerate

  // Flat symbol order, oldest first. Running sums outside the widest window are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN*WIDTH-1:0] flat;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j <= 2 * LOOK; j = j + 1) begin : g_flat
      assign flat[(2*LOOK-j)*NSYM*WIDTH+:NSYM*WIDTH] = running_reg[j];
    end
  endgenerate

  // Every shifter column keeps its own copy of the half window, to keep the select fan-out
  // small. The copies follow the port one valid vector late.
  reg [SHIFT_LEVELS-1:0] window_reg[0:ROW-1];

  generate
    for (k = 0; k < ROW; k = k + 1) begin : g_window
      always @(posedge clk) begin
        window_reg[k] <= window;
      end
    end
  endgenerate

  // Shifters: upper[k] = R[CENTER + k + W], lower[k] = R[CENTER + k - W - 1]
  wire [ROW*WIDTH-1:0] upper[0:SHIFT_LEVELS];
  wire [ROW*WIDTH-1:0] lower[0:SHIFT_LEVELS];

  assign upper[0] = flat[CENTER*WIDTH+:ROW*WIDTH];
  assign lower[0] = flat[(CENTER-WMAX-1)*WIDTH+:ROW*WIDTH];

  genvar s;
  generate
    for (s = 0; s < SHIFT_LEVELS; s = s + 1) begin : g_shift
      localparam STEP = 1 << s;
      for (k = 0; k < ROW; k = k + 1) begin : g_column
        if (k + STEP < ROW) begin : g_move
          assign upper[s+1][k*WIDTH+:WIDTH] = window_reg[k][s] ?
              upper[s][(k+STEP)*WIDTH+:WIDTH] : upper[s][k*WIDTH+:WIDTH];
          assign lower[s+1][k*WIDTH+:WIDTH] = window_reg[k][s] ?
              lower[s][k*WIDTH+:WIDTH] : lower[s][(k+STEP)*WIDTH+:WIDTH];
        end else begin : g_edge
          assign upper[s+1][k*WIDTH+:WIDTH] = upper[s][k*WIDTH+:WIDTH];
          assign lower[s+1][k*WIDTH+:WIDTH] = lower[s][k*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  // window sums
  reg [NSYM*WIDTH-1:0] sums_reg;

  generate
    for (k = 0; k < NSYM; k = k + 1) begin : g_sum
      always @(posedge clk) begin
        sums_reg[k*WIDTH+:WIDTH] <= upper[SHIFT_LEVELS][k*WIDTH+:WIDTH] -
            lower[SHIFT_LEVELS][k*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign sums = sums_reg;

endmodule
