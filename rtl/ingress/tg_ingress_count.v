// Pipelined population count: groups of eight summed per register stage, padded to STAGES
module tg_ingress_count #(
    parameter IN_N   = 32,
    parameter OUT_W  = 6,
    parameter STAGES = 6
) (
    input  wire             clk,
    input  wire [ IN_N-1:0] flags,
    output wire [OUT_W-1:0] count
);

  localparam LEVELS = (IN_N <= 8) ? 1 : (IN_N <= 64) ? 2 : (IN_N <= 512) ? 3 : (IN_N <= 4096) ? 4 : 5;
  localparam PAD_N = 1 << (3 * LEVELS);
  localparam FAN_IN = 8;

  wire [PAD_N*OUT_W-1:0] level_data[0:LEVELS];

  genvar level;
  genvar node;
  generate
    for (node = 0; node < PAD_N; node = node + 1) begin : g_leaf
      if (node < IN_N) begin : g_flag
        assign level_data[0][node*OUT_W+:OUT_W] = {{(OUT_W - 1) {1'b0}}, flags[node]};
      end else begin : g_pad
        assign level_data[0][node*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end

    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = PAD_N >> (3 * level);
      reg [NODES*OUT_W-1:0] sum_reg;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [FAN_IN*OUT_W-1:0] group = level_data[level-1][node*FAN_IN*OUT_W+:FAN_IN*OUT_W];
        wire [OUT_W-1:0] pair_01 = group[0*OUT_W+:OUT_W] + group[1*OUT_W+:OUT_W];
        wire [OUT_W-1:0] pair_23 = group[2*OUT_W+:OUT_W] + group[3*OUT_W+:OUT_W];
        wire [OUT_W-1:0] pair_45 = group[4*OUT_W+:OUT_W] + group[5*OUT_W+:OUT_W];
        wire [OUT_W-1:0] pair_67 = group[6*OUT_W+:OUT_W] + group[7*OUT_W+:OUT_W];

        always @(posedge clk) begin
          sum_reg[node*OUT_W+:OUT_W] <= (pair_01 + pair_23) + (pair_45 + pair_67);
        end
      end

      assign level_data[level][NODES*OUT_W-1:0] = sum_reg;
      if (NODES < PAD_N) begin : g_unused
        assign level_data[level][PAD_N*OUT_W-1:NODES*OUT_W] = {(PAD_N - NODES) * OUT_W{1'b0}};
      end
    end
  endgenerate

  // delay to the fixed latency
  wire [OUT_W-1:0] delay_data[0:STAGES-LEVELS];

  assign delay_data[0] = level_data[LEVELS][OUT_W-1:0];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES - LEVELS; stage = stage + 1) begin : g_delay
      reg [OUT_W-1:0] count_reg;
      always @(posedge clk) begin
        count_reg <= delay_data[stage];
      end
      assign delay_data[stage+1] = count_reg;
    end
  endgenerate

  assign count = delay_data[STAGES-LEVELS];

endmodule
