`include "tg_defs.vh"

// Demapper and output stream. Every data block becomes one beat of scaled 4-bit LLRs, written
// into the output FIFO while the superframe is open and output is enabled. A superframe cut
// short by overflow, loss of output enable or a new header is closed by a flagged tlast beat
// from the entry the FIFO keeps in reserve. The monitor and the pilot and header error counts
// run beside the datapath.
module tg_demap #(
    parameter NS = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           soft_rst,
    input  wire                           in_valid,
    input  wire                           in_suspect,
    input  wire                           in_header,
    input  wire                           in_last,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [`TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire [     `TG_NSYM(NS)*2-1:0] in_x_ref,
    input  wire [     `TG_NSYM(NS)*2-1:0] in_y_ref,
    input  wire                           cfg_mode,
    input  wire [                    7:0] cfg_llr_scale,
    input  wire [                    4:0] cfg_mon_win_log2,
    input  wire                           lock_down,
    input  wire                           out_enable,
    output wire                           m_axis_tvalid,
    input  wire                           m_axis_tready,
    output wire [    `TG_TDATA_W(NS)-1:0] m_axis_tdata,
    output wire [    `TG_TKEEP_W(NS)-1:0] m_axis_tkeep,
    output wire                           m_axis_tlast,
    output wire                           m_axis_tuser,
    output wire                           drop,
    output wire                           mon_valid,
    output wire [                   15:0] mon_snr_db,
    output wire [                   15:0] mon_q_db,
    output wire [                   15:0] mon_evm,
    output wire [                    7:0] pilot_bit_errors,
    output wire [                    7:0] header_bit_errors
);

  localparam NSYM = `TG_NSYM(NS);
  localparam BEAT_SYM = `TG_BEAT_SYM(NS);
  localparam TDATA_W = `TG_TDATA_W(NS);
  localparam TKEEP_W = `TG_TKEEP_W(NS);
  localparam ENTRY_W = TDATA_W + 3;
  localparam DEPTH = 32;
  localparam COUNT_W = $clog2(DEPTH) + 1;
  localparam ERR_W = 9;

  localparam [1:0] STATE_WAIT = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DROP = 2'd2;

  wire accept = in_valid && !soft_rst;

  // Pilot and header bit errors, summed per lane and per group of eight lanes, then in total a
  // cycle later. At NS = 128 the whole sum behind the input's fan-out missed the clock.
  localparam ERR_GROUP = 8;
  localparam ERR_GROUPS = (NSYM + ERR_GROUP - 1) / ERR_GROUP;
  reg [2:0] lane_errors[0:NSYM-1];
  reg [5:0] group_errors[0:ERR_GROUPS-1];
  reg [5:0] group_errors_reg[0:ERR_GROUPS-1];
  reg [ERR_W-1:0] header_errors;
  reg [2:0] pilot_errors_1_reg;
  reg pilot_block_reg;
  reg header_block_reg;
  integer lane;
  integer group;

  always @* begin
    for (lane = 0; lane < NSYM; lane = lane + 1) begin
      lane_errors[lane] = {2'd0, in_x_data[lane*`TG_CW+`TG_DW-1] ^ in_x_ref[2*lane]} +
          {2'd0, in_x_data[lane*`TG_CW+`TG_CW-1] ^ in_x_ref[2*lane+1]} +
          {2'd0, in_y_data[lane*`TG_CW+`TG_DW-1] ^ in_y_ref[2*lane]} +
          {2'd0, in_y_data[lane*`TG_CW+`TG_CW-1] ^ in_y_ref[2*lane+1]};
    end
    for (group = 0; group < ERR_GROUPS; group = group + 1) begin
      group_errors[group] = 6'd0;
      for (lane = group * ERR_GROUP; lane < group * ERR_GROUP + ERR_GROUP; lane = lane + 1) begin
        if (lane < NSYM) begin
          group_errors[group] = group_errors[group] + {3'd0, lane_errors[lane]};
        end
      end
    end
    header_errors = {ERR_W{1'b0}};
    for (group = 0; group < ERR_GROUPS; group = group + 1) begin
      header_errors = header_errors + {{(ERR_W - 6) {1'b0}}, group_errors_reg[group]};
    end
  end

  genvar g;
  generate
    for (g = 0; g < ERR_GROUPS; g = g + 1) begin : g_group_errors
      always @(posedge clk) begin
        group_errors_reg[g] <= group_errors[g];
      end
    end
  endgenerate

  always @(posedge clk) begin
    pilot_errors_1_reg <= lane_errors[0];
  end

  reg [7:0] pilot_errors_reg;
  reg [7:0] header_errors_reg;

  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      pilot_block_reg   <= 1'b0;
      header_block_reg  <= 1'b0;
      pilot_errors_reg  <= 8'd0;
      header_errors_reg <= 8'd0;
    end else begin
      pilot_block_reg   <= accept && !in_header;
      header_block_reg  <= accept && in_header;
      pilot_errors_reg  <= pilot_block_reg ? {5'd0, pilot_errors_1_reg} : 8'd0;
      header_errors_reg <= !header_block_reg ? 8'd0 : header_errors[8] ? 8'd255 : header_errors[7:0];
    end
  end

  // LLRs
  wire [TDATA_W-1:0] llr_beat;

  genvar s;
  generate
    for (s = 0; s < BEAT_SYM; s = s + 1) begin : g_symbol
      tg_demap_llr u_llr_x (
          .clk   (clk),
          .mode  (cfg_mode),
          .scale (cfg_llr_scale),
          .symbol(in_x_data[(s+1)*`TG_CW+:`TG_CW]),
          .llr   (llr_beat[s*32+:16])
      );

      tg_demap_llr u_llr_y (
          .clk   (clk),
          .mode  (cfg_mode),
          .scale (cfg_llr_scale),
          .symbol(in_y_data[(s+1)*`TG_CW+:`TG_CW]),
          .llr   (llr_beat[s*32+16+:16])
      );
    end
  endgenerate

  // Control alongside the LLR pipeline
  reg [2:0] valid_pipe_reg;
  reg [2:0] header_pipe_reg;
  reg [2:0] last_pipe_reg;
  reg [2:0] suspect_pipe_reg;
  reg [2:0] mode_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      valid_pipe_reg <= 3'd0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], accept};
    end
  end

  always @(posedge clk) begin
    header_pipe_reg  <= {header_pipe_reg[1:0], in_header};
    last_pipe_reg    <= {last_pipe_reg[1:0], in_last};
    suspect_pipe_reg <= {suspect_pipe_reg[1:0], in_suspect};
    mode_pipe_reg    <= {mode_pipe_reg[1:0], cfg_mode};
  end

  wire block_valid = valid_pipe_reg[2];
  wire block_header = block_valid && header_pipe_reg[2];
  wire block_data = block_valid && !header_pipe_reg[2];
  wire block_last = last_pipe_reg[2];

  // Format change
  // A MODE commit switches every unit at once, so the blocks already in the chain were received
  // in the old format and would be demapped in the new one. The write side stays closed for
  // FLUSH_CYCLES after a change, longer than the chain's latency at every NS, so they are dropped.
  localparam FLUSH_W = 11;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = {FLUSH_W{1'b1}};

  reg               mode_seen_reg;
  reg [FLUSH_W-1:0] flush_reg;
  reg               flush_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_seen_reg  <= cfg_mode;
      flush_reg      <= {FLUSH_W{1'b0}};
      flush_idle_reg <= 1'b1;
    end else begin
      mode_seen_reg <= cfg_mode;
      if (cfg_mode != mode_seen_reg) begin
        flush_reg      <= FLUSH_CYCLES;
        flush_idle_reg <= 1'b0;
      end else if (flush_reg != {FLUSH_W{1'b0}}) begin
        flush_reg      <= flush_reg - 1'b1;
        flush_idle_reg <= (flush_reg == {{(FLUSH_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  wire write_enable = out_enable && flush_idle_reg;

  // Superframe state
  reg [1:0] state_reg;
  reg written_reg;
  reg soft_rst_d_reg;
  reg drop_reg;

  wire [COUNT_W-1:0] used;
  wire port_open;
  wire room = (used < DEPTH - 1);

  reg [1:0] state_next;
  reg written_next;
  reg write_beat;
  reg write_close;
  reg dropping;

  always @* begin
    state_next   = state_reg;
    written_next = written_reg;
    write_beat   = 1'b0;
    write_close  = 1'b0;
    dropping     = 1'b0;
    case (state_reg)
      STATE_RUN: begin
        if (block_header) begin
          write_close  = written_reg;
          written_next = 1'b0;
          state_next   = write_enable ? STATE_RUN : STATE_WAIT;
        end else if (!write_enable) begin
          write_close  = written_reg;
          written_next = 1'b0;
          dropping     = block_data;
          state_next   = (block_data && block_last) ? STATE_WAIT : STATE_DROP;
        end else if (block_data && room) begin
          write_beat   = 1'b1;
          written_next = !block_last;
          state_next   = block_last ? STATE_WAIT : STATE_RUN;
        end else if (block_data) begin
          write_close  = written_reg;
          written_next = 1'b0;
          dropping     = 1'b1;
          state_next   = block_last ? STATE_WAIT : STATE_DROP;
        end
      end
      STATE_DROP: begin
        if (block_header) begin
          state_next = write_enable ? STATE_RUN : STATE_WAIT;
        end else if (block_data) begin
          dropping   = 1'b1;
          state_next = block_last ? STATE_WAIT : STATE_DROP;
        end
      end
      default: begin
        if (block_header && write_enable) begin
          state_next = STATE_RUN;
        end
      end
    endcase
  end

  // The FEC still has an open superframe after a soft reset if the last beat it saw had no tlast
  wire close_after_reset = soft_rst_d_reg && !soft_rst && port_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      soft_rst_d_reg <= 1'b0;
    end else begin
      soft_rst_d_reg <= soft_rst;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      state_reg   <= STATE_WAIT;
      written_reg <= 1'b0;
      drop_reg    <= 1'b0;
    end else begin
      state_reg   <= state_next;
      written_reg <= written_next;
      drop_reg    <= dropping;
    end
  end

  // FIFO entry {mode, suspect, last, tdata}
  wire any_close = write_close || close_after_reset;
  wire fifo_write = write_beat || any_close;
  wire [ENTRY_W-1:0] entry = any_close ? {cfg_mode, 1'b1, 1'b1, {TDATA_W{1'b0}}} :
      {mode_pipe_reg[2], suspect_pipe_reg[2], block_last, llr_beat};

  wire write_run = state_reg == STATE_RUN;
  wire port_valid;
  wire [ENTRY_W-1:0] port_data;
  wire port_suspect;

  tg_demap_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .lock_down   (lock_down),
      .write_run   (write_run),
      .wr_en       (fifo_write),
      .wr_data     (entry),
      .used        (used),
      .port_valid  (port_valid),
      .port_ready  (m_axis_tready),
      .port_data   (port_data),
      .port_suspect(port_suspect),
      .port_open   (port_open)
  );

  // QPSK keeps bytes 4s and 4s+2 of each symbol
  localparam [TKEEP_W-1:0] KEEP_QPSK = {BEAT_SYM{4'b0101}};

  // The FIFO's read register holds no value before its first read, so the two flags are driven
  // low between beats to leave reset with every control output known.
  assign m_axis_tvalid = port_valid;
  assign m_axis_tdata  = port_data[TDATA_W-1:0];
  assign m_axis_tlast  = port_valid && port_data[TDATA_W];
  assign m_axis_tuser  = port_valid && (port_data[TDATA_W+1] || port_suspect);
  assign m_axis_tkeep  = port_data[TDATA_W+2] ? {TKEEP_W{1'b1}} : KEEP_QPSK;
  assign drop          = drop_reg;

  // Monitor
  tg_demap_mon #(
      .NS(NS)
  ) u_mon (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (soft_rst),
      .in_valid        (accept && !in_header),
      .mode            (cfg_mode),
      .cfg_mon_win_log2(cfg_mon_win_log2),
      .in_x_data       (in_x_data),
      .in_y_data       (in_y_data),
      .mon_valid       (mon_valid),
      .mon_snr_db      (mon_snr_db),
      .mon_q_db        (mon_q_db),
      .mon_evm         (mon_evm)
  );

  assign pilot_bit_errors  = pilot_errors_reg;
  assign header_bit_errors = header_errors_reg;

endmodule
