// One-read one-write RAM wrapper with a registered read port.
// Arrays up to 4,096 bits are built from flops. Larger arrays are tiled from the platform's
// 32x46 register-file macro, so depth is rounded up to a multiple of 32 and width to 46.
module tg_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_W = 46;
  localparam MACRO_D = 32;
  localparam MACRO_A = 5;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_A : 1;
  localparam ROW_SLOTS = 1 << ROW_W;
  localparam DATA_PAD = COLS * MACRO_W - WIDTH;

  generate
    if (WIDTH * DEPTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [COLS*MACRO_W-1:0] wr_data_wide;
      wire [COLS*MACRO_W-1:0] rd_rows      [0:ROW_SLOTS-1];
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      reg  [       ROW_W-1:0] rd_row_reg;
      wire [     MACRO_A-1:0] wr_word;
      wire [     MACRO_A-1:0] rd_word;

      if (DATA_PAD > 0) begin : g_data_pad
        assign wr_data_wide = {{DATA_PAD{1'b0}}, wr_data};
      end else begin : g_data_exact
        assign wr_data_wide = wr_data;
      end

      if (ROWS > 1) begin : g_rows
        assign wr_word = wr_addr[MACRO_A-1:0];
        assign rd_word = rd_addr[MACRO_A-1:0];
        assign wr_row  = wr_addr[ADDR_W-1:MACRO_A];
        assign rd_row  = rd_addr[ADDR_W-1:MACRO_A];
      end else begin : g_one_row
        if (ADDR_W < MACRO_A) begin : g_addr_pad
          assign wr_word = {{(MACRO_A - ADDR_W) {1'b0}}, wr_addr};
          assign rd_word = {{(MACRO_A - ADDR_W) {1'b0}}, rd_addr};
        end else begin : g_addr_exact
          assign wr_word = wr_addr;
          assign rd_word = rd_addr;
        end
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (wr_en && (wr_row == row)),
              .waddr_in (wr_word),
              .wdata_in (wr_data_wide[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (rd_en && (rd_row == row)),
              .raddr_in (rd_word),
              .rdata_out(rd_rows[row][col*MACRO_W+:MACRO_W])
          );
        end
      end

      // rows past the last macro read as zero, so every row index stays inside the array
      for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_unused_row
        assign rd_rows[row] = {(COLS * MACRO_W) {1'b0}};
      end

      assign rd_data = rd_rows[rd_row_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
