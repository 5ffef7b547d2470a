`include "tg_defs.vh"

// Output FIFO for the FEC stream. The beat on the port is the RAM's registered read data, so
// it stays stable until the FEC takes it, and a read is issued whenever the port is free or
// being emptied. tuser is the stored in-band flag OR any lock_down seen since the previous read
// while the write side was in RUN or a beat waited, OR lock_down in the beat's first cycle on
// the port. The soft reset empties the RAM but leaves the port alone.
module tg_demap_fifo #(
    parameter WIDTH = 99,
    parameter DEPTH = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   soft_rst,
    input  wire                   lock_down,
    input  wire                   write_run,
    input  wire                   wr_en,
    input  wire [      WIDTH-1:0] wr_data,
    output wire [$clog2(DEPTH):0] used,
    output wire                   port_valid,
    input  wire                   port_ready,
    output wire [      WIDTH-1:0] port_data,
    output wire                   port_suspect,
    output wire                   port_open
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam LAST_BIT = WIDTH - 3;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] used_reg;
  reg port_valid_reg;
  reg loaded_reg;
  reg open_reg;
  reg seen_reg;
  reg extra_reg;

  wire rd_en = (used_reg != {(ADDR_W + 1) {1'b0}}) && (!port_valid_reg || port_ready) && !soft_rst;
  wire [WIDTH-1:0] rd_data;

  tg_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(rd_data)
  );

  // Pointers
  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      used_reg   <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (wr_en) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      used_reg <= used_reg + {{ADDR_W{1'b0}}, wr_en} - {{ADDR_W{1'b0}}, rd_en};
    end
  end

  // Port
  always @(posedge clk) begin
    if (!rst_n) begin
      port_valid_reg <= 1'b0;
      loaded_reg     <= 1'b0;
      open_reg       <= 1'b0;
      seen_reg       <= 1'b0;
      extra_reg      <= 1'b0;
    end else begin
      loaded_reg <= rd_en;
      if (rd_en) begin
        port_valid_reg <= 1'b1;
      end else if (port_ready) begin
        port_valid_reg <= 1'b0;
      end
      if (loaded_reg) begin
        open_reg <= !rd_data[LAST_BIT];
      end
      // Lock losses before the superframe starts are not charged to its first beat
      if (rd_en) begin
        extra_reg <= seen_reg || lock_down;
        seen_reg  <= 1'b0;
      end else begin
        if (loaded_reg) begin
          extra_reg <= extra_reg || lock_down;
        end
        if (write_run || (used_reg != {(ADDR_W + 1) {1'b0}})) begin
          seen_reg <= seen_reg || lock_down;
        end else begin
          seen_reg <= 1'b0;
        end
      end
    end
  end

  assign used         = used_reg;
  assign port_valid   = port_valid_reg;
  assign port_data    = rd_data;
  // A lock that falls in the beat's first cycle on the port must still reach that beat, so this
  // term is combinational. It is held from the second cycle on.
  assign port_suspect = extra_reg || (loaded_reg && lock_down);
  assign port_open    = loaded_reg ? !rd_data[LAST_BIT] : open_reg;

endmodule
