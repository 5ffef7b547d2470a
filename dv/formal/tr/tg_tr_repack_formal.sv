// Pair conservation through the re-packer at NS = 8, with sequence-numbered pairs
`include "tg_defs.vh"

module tg_tr_repack_formal (
    input wire                          clk,
    input wire                          clear,
    input wire                          wr_en,
    input wire [$clog2(8/2+2)-1:0]     wr_count,
    input wire [(8/2+1)*4*`TG_CW-1:0] wr_free,
    input wire                          wr_suspect
);
  localparam NS = 8;
  localparam NSYM = NS / 2;
  localparam SLOTS = NSYM + 1;
  localparam CW = `TG_CW;
  localparam PAIR_W = 4 * CW;
  localparam DEPTH = 5 * NSYM / 2 + 8;
  localparam TAG_W = 8;
  localparam FILL_BOUND = 9;

  // Rate contract: in any window, the pairs written exceed NSYM per cycle by at most SURPLUS.
  // At +200 ppm with one idle cycle in 1,024, the NCO brings at most 0.82 pairs of surplus per
  // window at NS = 8, plus one pair of rounding, so 2 covers the supported range.
  localparam SURPLUS = 2;
  localparam BUCKET_W = 4;

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) assume (clear);
    if (clear) assume (!wr_en);
    if (wr_en) assume (wr_count >= NSYM - 1 && wr_count <= NSYM + 1);
  end

  reg [BUCKET_W-1:0] bucket_reg;
  wire [BUCKET_W:0] bucket_sum = {1'b0, bucket_reg} + (wr_en ? wr_count : 1'b0);
  wire [BUCKET_W-1:0] bucket_next = (bucket_sum > NSYM) ? bucket_sum - NSYM : {BUCKET_W{1'b0}};

  always @(posedge clk) begin
    if (clear) bucket_reg <= {BUCKET_W{1'b0}};
    else bucket_reg <= bucket_next;
  end

  always @(*) begin
    assume (bucket_next <= SURPLUS);
  end

  // Pairs carry their write sequence number. The re-packer never looks at pair data, so any
  // fault of loss, duplication or order shows up on these words as on any other.
  reg [TAG_W-1:0] written_reg;
  reg [TAG_W-1:0] taken_reg;
  reg [TAG_W-1:0] emitted_reg;
  reg [SLOTS*PAIR_W-1:0] wr_pairs;
  integer slot;

  always @(*) begin
    wr_pairs = wr_free;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < wr_count) wr_pairs[slot*PAIR_W+:PAIR_W] = PAIR_W'(TAG_W'(written_reg + slot));
    end
  end

  wire out_valid;
  wire [NS*CW-1:0] out_x_data;
  wire [NS*CW-1:0] out_y_data;
  wire overflow;
  wire [8:0] fill;

  tg_tr_repack #(
      .NS(NS)
  ) u_repack (
      .clk        (clk),
      .clear      (clear),
      .wr_en      (wr_en),
      .wr_count   (wr_count),
      .wr_pairs   (wr_pairs),
      .wr_suspect (wr_suspect),
      .out_valid  (out_valid),
      .out_suspect(),
      .out_x_data (out_x_data),
      .out_y_data (out_y_data),
      .overflow   (overflow),
      .underflow  (),
      .fill       (fill)
  );

  wire read = u_repack.read_reg;

  // The storage holds the state of the cycle before, so it is checked against the counts of that
  // cycle, and the registered operation against the inputs of that cycle
  reg [TAG_W-1:0] written_before_reg;
  reg [TAG_W-1:0] taken_before_reg;
  reg [8:0] fill_before_reg;
  reg [8:0] base_before_reg;
  reg read_before_reg;
  reg wr_en_before_reg;
  reg [$clog2(NSYM+2)-1:0] count_before_reg;

  always @(posedge clk) begin
    if (clear) begin
      written_before_reg <= {TAG_W{1'b0}};
      taken_before_reg <= {TAG_W{1'b0}};
      fill_before_reg <= 9'd0;
      base_before_reg <= 9'd0;
      read_before_reg <= 1'b0;
      wr_en_before_reg <= 1'b0;
    end else begin
      written_before_reg <= written_reg;
      taken_before_reg <= taken_reg;
      fill_before_reg <= fill;
      base_before_reg <= u_repack.base_reg;
      read_before_reg <= read;
      wr_en_before_reg <= wr_en;
    end
    count_before_reg <= wr_count;
  end

  always @(posedge clk) begin
    if (clear) begin
      written_reg <= {TAG_W{1'b0}};
      taken_reg   <= {TAG_W{1'b0}};
      emitted_reg <= {TAG_W{1'b0}};
    end else begin
      if (wr_en) written_reg <= written_reg + wr_count;
      if (read) taken_reg <= taken_reg + NSYM;
      if (out_valid) emitted_reg <= emitted_reg + NSYM;
    end
  end

  // Registered operation
  integer position;
  integer lane_in;
  reg stage_ok;

  always @(*) begin
    stage_ok = !wr_en_before_reg || u_repack.turn_reg == base_before_reg[$clog2(NS)-1:0];
    for (position = 0; position < DEPTH; position = position + 1) begin
      if (u_repack.move_reg[position] != (read_before_reg && position < base_before_reg))
        stage_ok = 1'b0;
      if (u_repack.append_reg[position] != (wr_en_before_reg && position >= base_before_reg &&
                                            position < base_before_reg + count_before_reg))
        stage_ok = 1'b0;
    end
    for (lane_in = 0; lane_in < SLOTS; lane_in = lane_in + 1) begin
      if (wr_en_before_reg && lane_in < count_before_reg &&
          u_repack.pairs_reg[lane_in*PAIR_W+:PAIR_W] !=
          PAIR_W'(TAG_W'(written_before_reg + lane_in)))
        stage_ok = 1'b0;
    end
  end

  // Emitted vectors
  integer lane;
  reg order_ok;

  always @(*) begin
    order_ok = 1'b1;
    for (lane = 0; lane < NSYM; lane = lane + 1) begin
      if ({out_y_data[(2*lane+1)*CW+:CW], out_y_data[(2*lane)*CW+:CW],
           out_x_data[(2*lane+1)*CW+:CW], out_x_data[(2*lane)*CW+:CW]} !=
          PAIR_W'(TAG_W'(emitted_reg + lane)))
        order_ok = 1'b0;
    end
  end

  // Held pairs of the cycle before, oldest at entry 0
  integer index;
  reg held_ok;

  always @(*) begin
    held_ok = 1'b1;
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (index < fill_before_reg && u_repack.entry_reg[index][PAIR_W-1:0] !=
          PAIR_W'(TAG_W'(taken_before_reg + index)))
        held_ok = 1'b0;
    end
  end

  always @(*) begin
    if (!init_reg && !clear) begin
      a_in_order : assert (!out_valid || order_ok);
      a_held_in_order : assert (held_ok);
      a_count : assert (fill == TAG_W'(written_reg - taken_reg));
      a_emitted : assert (taken_reg == TAG_W'(emitted_reg + (out_valid ? NSYM : 0)));
      a_stage : assert (stage_ok);
      a_fill_bound : assert (fill <= FILL_BOUND);
      a_fill_rate : assert (fill <= 2 * NSYM - 1 + bucket_reg);
      a_read_rule : assert (read == (fill >= NSYM));
      a_base : assert (u_repack.base_reg == (read ? fill - NSYM : fill));
      a_no_overflow : assert (!overflow);
    end
  end

endmodule
