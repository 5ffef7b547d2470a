`include "tg_defs.vh"

// Event log with cycle stamps.
// Each source has one pending slot, and the lowest pending source is written to a 32-entry FIFO
// every cycle together with the free-running cycle count. Reading the head pops it and keeps its
// stamp in a holding register for the two stamp reads that follow.
module tg_csr_events #(
    parameter SOURCES = 15,
    parameter ARG_W   = 16,
    parameter STAMP_W = 48,
    parameter LEVEL_W = 6
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      SOURCES-1:0] fire,
    input  wire [SOURCES*ARG_W-1:0] args,
    input  wire                     pop,
    input  wire                     cycle_capture,
    output wire                     head_valid,
    output wire [     `TG_EV_W-1:0] head_code,
    output wire [        ARG_W-1:0] head_arg,
    output wire [      STAMP_W-1:0] head_stamp,
    output wire [      LEVEL_W-1:0] level,
    output wire [              4:0] lost,
    output wire [             31:0] cycle_low,
    output wire [             15:0] cycle_high_hold
);

  localparam DEPTH = 32;
  localparam [LEVEL_W-1:0] FULL_LEVEL = 32;
  localparam PTR_W = 5;
  localparam SRC_W = 4;
  localparam HALF_W = 24;
  localparam ENTRY_W = STAMP_W + ARG_W + `TG_EV_W;

  // The lock-change code has no shared macro because only the register block and software see it
  localparam [`TG_EV_W-1:0] EV_LOCKS = 8'h0F;

  // Code of each source, in logging order
  function [`TG_EV_W-1:0] source_code;
    input [SRC_W-1:0] index;
    begin
      case (index)
        4'd0: source_code = `TG_EV_TIMEOUT;
        4'd1: source_code = `TG_EV_STATE;
        4'd2: source_code = `TG_EV_LOS_ON;
        4'd3: source_code = `TG_EV_LOS_OFF;
        4'd4: source_code = `TG_EV_TIMING_LOSS;
        4'd5: source_code = `TG_EV_SOURCE_LOSS;
        4'd6: source_code = `TG_EV_DISAGREE;
        4'd7: source_code = `TG_EV_FRAME_LOCK;
        4'd8: source_code = `TG_EV_FRAME_LOSS;
        4'd9: source_code = `TG_EV_SLIP;
        4'd10: source_code = `TG_EV_PARITY;
        4'd11: source_code = `TG_EV_REPACK_ERR;
        4'd12: source_code = `TG_EV_DROP;
        4'd13: source_code = `TG_EV_BANK_SWAP;
        default: source_code = EV_LOCKS;
      endcase
    end
  endfunction

  // Free-running stamp, split so that no carry runs across all 48 bits in one cycle
  reg [HALF_W-1:0] cycle_low_reg;
  reg [HALF_W-1:0] cycle_high_reg;
  reg [      15:0] cycle_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_low_reg  <= {HALF_W{1'b0}};
      cycle_high_reg <= {HALF_W{1'b0}};
      cycle_hold_reg <= 16'd0;
    end else begin
      cycle_low_reg <= cycle_low_reg + 1'b1;
      if (&cycle_low_reg) begin
        cycle_high_reg <= cycle_high_reg + 1'b1;
      end
      if (cycle_capture) begin
        cycle_hold_reg <= cycle_high_reg[HALF_W-1:HALF_W-16];
      end
    end
  end

  wire    [      STAMP_W-1:0] cycle = {cycle_high_reg, cycle_low_reg};

  // Pending slots
  reg     [      SOURCES-1:0] pending_reg;
  reg     [SOURCES*ARG_W-1:0] pending_arg_reg;
  reg     [        SRC_W-1:0] pick;
  reg                         pick_valid;
  reg     [      SOURCES-1:0] pick_mask;
  integer                     i;

  always @(*) begin
    pick       = {SRC_W{1'b0}};
    pick_valid = 1'b0;
    pick_mask  = {SOURCES{1'b0}};
    for (i = SOURCES - 1; i >= 0; i = i - 1) begin
      if (pending_reg[i]) begin
        pick       = i[SRC_W-1:0];
        pick_valid = 1'b1;
      end
    end
    if (pick_valid) begin
      pick_mask[pick] = 1'b1;
    end
  end

  wire [SOURCES-1:0] collide = fire & pending_reg & ~pick_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {SOURCES{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~pick_mask) | fire;
    end
  end

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_slot
      always @(posedge clk) begin
        if (!rst_n) begin
          pending_arg_reg[g*ARG_W+:ARG_W] <= {ARG_W{1'b0}};
        end else if (fire[g] && !collide[g]) begin
          pending_arg_reg[g*ARG_W+:ARG_W] <= args[g*ARG_W+:ARG_W];
        end
      end
    end
  endgenerate

  // FIFO
  reg  [ENTRY_W-1:0] entry_mem                        [0:DEPTH-1];
  reg  [  PTR_W-1:0] write_ptr_reg;
  reg  [  PTR_W-1:0] read_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [STAMP_W-1:0] stamp_hold_reg;
  reg  [        4:0] lost_reg;

  wire               empty = (level_reg == 0);
  wire               full = (level_reg == FULL_LEVEL);
  wire               do_pop = pop && !empty;
  wire               do_push = pick_valid && !full;
  wire [ENTRY_W-1:0] head = entry_mem[read_ptr_reg];
  reg  [  ARG_W-1:0] pick_arg;

  always @(*) begin
    pick_arg = {ARG_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick_mask[i]) begin
        pick_arg = pending_arg_reg[i*ARG_W+:ARG_W];
      end
    end
  end

  // Lost events of this cycle
  reg [4:0] lost_count;

  always @(*) begin
    lost_count = {4'd0, pick_valid && full};
    for (i = 0; i < SOURCES; i = i + 1) begin
      lost_count = lost_count + {4'd0, collide[i]};
    end
  end

  // The FIFO array holds 2,304 bits, so it stays in flops without a reset
  always @(posedge clk) begin
    if (do_push) begin
      entry_mem[write_ptr_reg] <= {cycle, pick_arg, source_code(pick)};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg  <= {PTR_W{1'b0}};
      read_ptr_reg   <= {PTR_W{1'b0}};
      level_reg      <= {LEVEL_W{1'b0}};
      stamp_hold_reg <= {STAMP_W{1'b0}};
      lost_reg       <= 5'd0;
    end else begin
      if (do_push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg   <= read_ptr_reg + 1'b1;
        stamp_hold_reg <= head[ENTRY_W-1-:STAMP_W];
      end
      case ({
        do_push, do_pop
      })
        2'b10:   level_reg <= level_reg + 1'b1;
        2'b01:   level_reg <= level_reg - 1'b1;
        default: level_reg <= level_reg;
      endcase
      lost_reg <= lost_count;
    end
  end

  assign head_valid      = !empty;
  assign head_code       = head[`TG_EV_W-1:0];
  assign head_arg        = head[`TG_EV_W+:ARG_W];
  assign head_stamp      = stamp_hold_reg;
  assign level           = level_reg;
  assign lost            = lost_reg;
  assign cycle_high_hold = cycle_hold_reg;
  assign cycle_low       = cycle[31:0];

endmodule
