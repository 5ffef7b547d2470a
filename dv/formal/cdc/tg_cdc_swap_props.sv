// Bank swap properties, bound into the coefficient store
module tg_cdc_swap_props (
    input wire       clk,
    input wire       csr_rst_n,
    input wire       coef_wr_en,
    input wire       swap_req,
    input wire       read_valid,
    input wire [1:0] read_cyc,
    input wire       read_bank,
    input wire       active_reg,
    input wire       pending_reg
);
  wire boundary = read_valid && read_cyc == 2'd0;
  wire write_bank = ~active_reg;

  // bank of the block in flight
  // A block cut by the register reset is dropped by the datapath, so it is not followed.
  reg tracking_reg = 1'b0;
  reg block_bank_reg = 1'b0;
  reg past_valid_reg = 1'b0;

  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    if (!csr_rst_n) begin
      tracking_reg <= 1'b0;
    end else if (boundary) begin
      tracking_reg   <= 1'b1;
      block_bank_reg <= read_bank;
    end
  end

  always @(posedge clk) begin
    if (csr_rst_n) begin
      a_one_bank_per_block : assert (!(tracking_reg && read_valid && read_cyc != 2'd0) ||
                                      read_bank == block_bank_reg);
      a_boundary_takes_swap : assert (!boundary || read_bank == (active_reg ^ pending_reg));
      a_write_misses_active : assert (!coef_wr_en || write_bank != active_reg);
      a_write_misses_block : assert (!(coef_wr_en && read_valid) || write_bank != read_bank);
    end

    if (past_valid_reg && csr_rst_n && $past(csr_rst_n)) begin
      a_bank_moves_at_boundary : assert (active_reg == $past(active_reg) ||
                                         $past(boundary && pending_reg));
      a_pending_clears_at_boundary : assert (!($past(pending_reg) && !pending_reg) ||
                                             $past(boundary));
      a_request_sets_pending : assert (!$past(swap_req && !pending_reg) || pending_reg);
    end
  end

endmodule

bind tg_cdc_coef tg_cdc_swap_props u_tg_cdc_swap_props (
    .clk        (clk),
    .csr_rst_n  (csr_rst_n),
    .coef_wr_en (coef_wr_en),
    .swap_req   (swap_req),
    .read_valid (read_valid),
    .read_cyc   (read_cyc),
    .read_bank  (read_bank),
    .active_reg (active_reg),
    .pending_reg(pending_reg)
);
