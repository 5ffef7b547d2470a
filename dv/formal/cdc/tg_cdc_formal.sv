// Bank swap of the CD coefficient store at NS = 8, with the block sequencer modeled around it
`include "tg_defs.vh"

module tg_cdc_formal (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      csr_rst_n,
    input wire                      block_start,
    input wire [`TG_CIDX_W(8)-1:0] coef_addr,
    input wire                      coef_wr_en,
    input wire [    `TG_COEF_W-1:0] coef_wr_data,
    input wire                      swap_req,
    input wire [`TG_CIDX_W(8)-1:0] watch_index
);
  localparam NS = 8;

  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  // start in both resets
  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
      assume (!csr_rst_n);
    end
  end

  // Blocks take four consecutive cycles and start at most once per four cycles, as the
  // unit's sequencer issues them. Gaps between blocks are free.
  reg       issue_valid_reg;
  reg [1:0] issue_cyc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_cyc_reg   <= 2'd0;
    end else if (block_start && (!issue_valid_reg || issue_cyc_reg == 2'd3)) begin
      issue_valid_reg <= 1'b1;
      issue_cyc_reg   <= 2'd0;
    end else if (issue_valid_reg) begin
      issue_valid_reg <= issue_cyc_reg != 2'd3;
      issue_cyc_reg   <= issue_cyc_reg + 2'd1;
    end
  end

  // register block refuses coefficient writes while a swap is pending
  wire swap_pending;

  always @(*) begin
    assume (!(coef_wr_en && swap_pending));
  end

  tg_cdc_coef #(
      .NS(NS)
  ) u_coef (
      .clk         (clk),
      .csr_rst_n   (csr_rst_n),
      .coef_addr   (coef_addr),
      .coef_wr_en  (coef_wr_en),
      .coef_wr_data(coef_wr_data),
      .coef_rd_data(),
      .swap_req    (swap_req),
      .swap_pending(swap_pending),
      .active_bank (),
      .read_valid  (issue_valid_reg),
      .read_cyc    (issue_cyc_reg),
      .read_next   (),
      .read_error  ()
  );

  // An arbitrary entry of the active bank holds its value while that bank stays active.
  reg past_valid_reg = 1'b0;
  wire [`TG_COEF_W:0] watch_entry = u_coef.active_reg ? u_coef.bank1_reg[watch_index] :
      u_coef.bank0_reg[watch_index];

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (past_valid_reg) assume (watch_index == $past(watch_index));
    if (past_valid_reg && csr_rst_n && u_coef.active_reg == $past(u_coef.active_reg)) begin
      a_active_entry_stable : assert (watch_entry == $past(watch_entry));
    end
  end

endmodule
