`include "tg_defs.vh"

module tg_cdc #(
    parameter NS = 128
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        csr_rst_n,
    input  wire                        in_valid,
    input  wire                        in_suspect,
    input  wire [       NS*`TG_CW-1:0] in_x_data,
    input  wire [       NS*`TG_CW-1:0] in_y_data,
    input  wire [`TG_CIDX_W(NS)-1:0]   coef_addr,
    input  wire                        coef_wr_en,
    input  wire [     `TG_COEF_W-1:0]  coef_wr_data,
    output wire [     `TG_COEF_W-1:0]  coef_rd_data,
    input  wire                        swap_req,
    output wire                        swap_pending,
    output wire                        active_bank,
    input  wire [`TG_CIDX_W(NS)-1:0]   cfg_spec_lo,
    input  wire [`TG_CIDX_W(NS)-1:0]   cfg_spec_hi,
    output wire                        out_valid,
    output wire                        out_suspect,
    output wire [       NS*`TG_CW-1:0] out_x_data,
    output wire [       NS*`TG_CW-1:0] out_y_data,
    output wire                        spec_valid,
    output wire [     `TG_SPEC_W-1:0]  spec_pos,
    output wire [     `TG_SPEC_W-1:0]  spec_neg,
    output wire                        parity_err,
    output wire [`TG_CIDX_W(NS)-1:0]   parity_index
);
endmodule
