`include "tg_defs.vh"

// Sample-rate NCO rotator between tg_ingress and tg_cdc. It turns sample k of a vector back by
// phi + k*W, where the word W from tg_foe is in turns per symbol times 2^24 and the phase phi is
// kept in 2^25 per turn, so one step of W per sample is half a symbol. The lane phases take three
// register stages and the derotation three, so every vector leaves six cycles after it entered.
module tg_foe_prerotator #(
    parameter NS = 128
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 seq_restart,
    input  wire                 in_valid,
    input  wire                 in_suspect,
    input  wire [NS*`TG_CW-1:0] in_x_data,
    input  wire [NS*`TG_CW-1:0] in_y_data,
    input  wire [         23:0] word,
    output wire                 out_valid,
    output wire                 out_suspect,
    output wire [NS*`TG_CW-1:0] out_x_data,
    output wire [NS*`TG_CW-1:0] out_y_data
);

  localparam CW = `TG_CW;
  localparam WORD_W = 24;
  localparam PH_W = 25;
  localparam INDEX_W = 12;
  localparam [PH_W-1:0] INDEX_HALF = 1 << (PH_W - INDEX_W - 1);
  localparam LOG_NS = $clog2(NS);
  localparam GROUP = 8;
  localparam GROUPS = (NS + GROUP - 1) / GROUP;
  localparam STAGES = 6;

  // word and vector phase
  reg  [WORD_W-1:0] word_reg;
  reg  [  PH_W-1:0] phase_reg;
  wire [  PH_W-1:0] word_ext = {word_reg[WORD_W-1], word_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {WORD_W{1'b0}};
    end else begin
      word_reg <= word;
    end
  end

  // The sum is a kept net, because synthesis otherwise gates the step with in_valid inside the
  // carry chain, and in_valid then arrives from tg_ingress too late for the whole chain.
  (* keep *) wire [PH_W-1:0] phase_next = phase_reg + (word_ext << LOG_NS);

  // A cold start clears the phase with the word, so the unit passes every sample unchanged until
  // the next load.
  always @(posedge clk) begin
    if (!rst_n || seq_restart) begin
      phase_reg <= {PH_W{1'b0}};
    end else if (in_valid) begin
      phase_reg <= phase_next;
    end
  end

  // Lane k = 8a + b gets phi + 8a*W + b*W. The two constant products and the two sums each take a
  // stage of their own, so no stage holds more than one carry chain.
  reg [PH_W-1:0] base_reg;
  reg [PH_W-1:0] group_offset_reg[0:GROUPS-1];
  reg [PH_W-1:0] lane_offset_reg[0:GROUP-1];
  reg [PH_W-1:0] group_phase_reg[0:GROUPS-1];
  reg [PH_W-1:0] lane_offset_late_reg[0:GROUP-1];
  reg [INDEX_W-1:0] lane_index_reg[0:NS-1];

  genvar g;
  genvar k;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam [PH_W-1:0] GROUP_START = g * GROUP;
      always @(posedge clk) begin
        group_offset_reg[g] <= word_ext * GROUP_START;
        group_phase_reg[g]  <= base_reg + group_offset_reg[g];
      end
    end

    for (k = 0; k < GROUP; k = k + 1) begin : g_offset
      localparam [PH_W-1:0] LANE = k;
      always @(posedge clk) begin
        lane_offset_reg[k]      <= word_ext * LANE;
        lane_offset_late_reg[k] <= lane_offset_reg[k];
      end
    end

    for (k = 0; k < NS; k = k + 1) begin : g_phase
      // The bits below the table index are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PH_W-1:0] lane_phase = group_phase_reg[k/GROUP] + lane_offset_late_reg[k%GROUP];
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        lane_index_reg[k] <= lane_phase[PH_W-1:PH_W-INDEX_W];
      end
    end
  endgenerate

  // Half a table step is added here, so the lane sums already give the rounded table index and
  // the table's own rounding adder drops out of the lane's first stage.
  always @(posedge clk) begin
    base_reg <= phase_reg + INDEX_HALF;
  end

  // samples wait for their phases
  reg [NS*CW-1:0] x_delay_reg[0:2];
  reg [NS*CW-1:0] y_delay_reg[0:2];

  always @(posedge clk) begin
    x_delay_reg[0] <= in_x_data;
    y_delay_reg[0] <= in_y_data;
    x_delay_reg[1] <= x_delay_reg[0];
    y_delay_reg[1] <= y_delay_reg[0];
    x_delay_reg[2] <= x_delay_reg[1];
    y_delay_reg[2] <= y_delay_reg[1];
  end

  // derotation
  generate
    for (k = 0; k < NS; k = k + 1) begin : g_lane
      tg_foe_rotator_lane u_lane (
          .clk       (clk),
          .index     (lane_index_reg[k]),
          .in_x_data (x_delay_reg[2][k*CW+:CW]),
          .in_y_data (y_delay_reg[2][k*CW+:CW]),
          .out_x_data(out_x_data[k*CW+:CW]),
          .out_y_data(out_y_data[k*CW+:CW])
      );
    end
  endgenerate

  // valid and suspect
  reg [STAGES-1:0] valid_pipe_reg;
  reg [STAGES-1:0] suspect_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGES{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    suspect_pipe_reg <= {suspect_pipe_reg[STAGES-2:0], in_suspect};
  end

  assign out_valid   = valid_pipe_reg[STAGES-1];
  assign out_suspect = suspect_pipe_reg[STAGES-1];

endmodule
