// Freeze, slot placement, re-packer fill and pair conservation rules of tg_tr
`include "tg_defs.vh"

module tg_tr_checker #(
    parameter NS = 128
) (
    input wire                             clk,
    input wire                             clear,
    input wire                             in_valid,
    input wire                             out_valid,
    input wire                             repack_overflow,
    input wire signed [              27:0] pos,
    input wire signed [              15:0] freq,
    input wire signed [              15:0] freq_layout,
    input wire                             live0,
    input wire                             wr_en,
    input wire        [$clog2(NS/2+2)-1:0] wr_count,
    input wire                             read,
    input wire        [               8:0] fill
);
  localparam NSYM = NS / 2;
  localparam DEPTH = 5 * NSYM / 2 + 8;
  localparam COUNT_W = 40;

  // pairs written, read and dropped since the last clear
  reg [COUNT_W-1:0] written_reg;
  reg [COUNT_W-1:0] read_reg;
  reg [COUNT_W-1:0] dropped_reg;
  wire [COUNT_W-1:0] wanted = {{(COUNT_W - 9) {1'b0}}, fill} - (read ? NSYM : 0) + (wr_en ? wr_count : 0);
  always @(posedge clk) begin
    if (clear) begin
      written_reg <= {COUNT_W{1'b0}};
      read_reg <= {COUNT_W{1'b0}};
      dropped_reg <= {COUNT_W{1'b0}};
    end else begin
      written_reg <= written_reg + (wr_en ? wr_count : 0);
      read_reg <= read_reg + (read ? NSYM : 0);
      dropped_reg <= dropped_reg + ((wanted > DEPTH) ? wanted - DEPTH : 0);
    end
  end

  // conservation: what is held is what was written and not read or dropped
  a_conservation :
  assert property (@(posedge clk) disable iff (clear)
      {{(COUNT_W - 9) {1'b0}}, fill} == written_reg - read_reg - dropped_reg);

  a_fill_depth :
  assert property (@(posedge clk) disable iff (clear) fill <= DEPTH);

  // within the supported clock range nothing is ever dropped; a test that drives the unit outside
  // that range on purpose runs with +tr_overflow_expected
  reg overflow_expected;
  initial overflow_expected = $test$plusargs("tr_overflow_expected");
  a_no_overflow :
  assert property (@(posedge clk) disable iff (clear || overflow_expected) !repack_overflow);

  a_write_count :
  assert property (@(posedge clk) wr_en |-> (wr_count >= NSYM - 1 && wr_count <= NSYM + 1));

  // the loop moves only with an input vector
  a_write_on_valid :
  assert property (@(posedge clk) wr_en |-> in_valid);
  a_freeze :
  assert property (@(posedge clk) (!in_valid && !clear) |=> ($stable(
      pos
  ) && $stable(
      freq
  ) && $stable(
      live0
  )));
  a_clear_loop :
  assert property (@(posedge clk) clear |=> (pos == 0 && freq == 0 && !live0));

  // Slot i sits at pos + i*f past sample 2i of the window, and its taps come from a window that
  // covers an integer part of -1 to 2. The offset is linear in i, so the first and last slots
  // bound it.
  localparam signed [31:0] ONE_SAMPLE = 32'sd1 <<< 24;
  wire signed [31:0] offset_first = {{4{pos[27]}}, pos};
  wire signed [31:0] offset_last = offset_first + NSYM * {{16{freq_layout[15]}}, freq_layout};

  a_pos_range :
  assert property (@(posedge clk) disable iff (clear)
      offset_first >= -(ONE_SAMPLE >>> 4) && offset_first < 2 * ONE_SAMPLE + (ONE_SAMPLE >>> 3));
  a_slot_offset :
  assert property (@(posedge clk) disable iff (clear)
      offset_first >= -ONE_SAMPLE && offset_first < 3 * ONE_SAMPLE &&
      offset_last >= -ONE_SAMPLE && offset_last < 3 * ONE_SAMPLE);

  // a read always emits a full vector in the next cycle, and nothing leaves around a clear
  a_read_emits :
  assert property (@(posedge clk) disable iff (clear) read |=> out_valid);
  a_clear_quiet :
  assert property (@(posedge clk) clear |=> !out_valid);

  // proven on the re-packer at NS = 8, with the rate held within the supported range
  localparam FILL_BOUND = 2 * NSYM + (2046 * NSYM + 9999) / 10000;

  // a half-symbol step of the NCO can bring one pair more than the clock rate alone
  a_fill_bound :
  assert property (@(posedge clk) disable iff (clear || overflow_expected) fill <= FILL_BOUND + 1);

  a_read_rule :
  assert property (@(posedge clk) disable iff (clear) read == (fill >= NSYM));

endmodule

bind tg_tr tg_tr_checker #(
    .NS(NS)
) u_tr_checker (
    .clk            (clk),
    .clear          (clear),
    .in_valid       (in_valid),
    .out_valid      (out_valid),
    .repack_overflow(repack_overflow),
    .pos            (pos_reg),
    .freq           (freq_reg),
    .freq_layout    (freq_lay_reg),
    .live0          (live0_reg),
    .wr_en          (u_repack.wr_en),
    .wr_count       (u_repack.wr_count),
    .read           (u_repack.read),
    .fill           (u_repack.fill_out_reg)
);
