// Single-port RAM wrapper with a registered read.
// Arrays up to 4,096 bits are built from flops. Larger arrays are tiled from the platform's
// 256x32 single-port macro, which has no write mask, so a write always covers a whole word.
module tg_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wr_data,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_W = 32;
  localparam MACRO_D = 256;
  localparam MACRO_A = 8;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_A : 1;
  localparam DATA_PAD = COLS * MACRO_W - WIDTH;

  generate
    if (WIDTH * DEPTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en) begin
          if (wr_en) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data_reg <= mem[addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [COLS*MACRO_W-1:0] wr_data_wide;
      wire [COLS*MACRO_W-1:0] rd_rows      [0:ROWS-1];
      wire [       ROW_W-1:0] row_sel;
      reg  [       ROW_W-1:0] row_sel_reg;
      wire [     MACRO_A-1:0] word;

      if (DATA_PAD > 0) begin : g_data_pad
        assign wr_data_wide = {{DATA_PAD{1'b0}}, wr_data};
      end else begin : g_data_exact
        assign wr_data_wide = wr_data;
      end

      if (ROWS > 1) begin : g_rows
        assign word    = addr[MACRO_A-1:0];
        assign row_sel = addr[ADDR_W-1:MACRO_A];
      end else begin : g_one_row
        if (ADDR_W < MACRO_A) begin : g_addr_pad
          assign word = {{(MACRO_A - ADDR_W) {1'b0}}, addr};
        end else begin : g_addr_exact
          assign word = addr;
        end
        assign row_sel = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !wr_en) begin
          row_sel_reg <= row_sel;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (en && (row_sel == row)),
              .we_in  (wr_en),
              .addr_in(word),
              .wd_in  (wr_data_wide[col*MACRO_W+:MACRO_W]),
              .rd_out (rd_rows[row][col*MACRO_W+:MACRO_W])
          );
        end
      end

      assign rd_data = rd_rows[row_sel_reg][WIDTH-1:0];
    end
  endgenerate

endmodule
