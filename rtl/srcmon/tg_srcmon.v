`include "tg_defs.vh"

module tg_srcmon #(
    parameter NS = 128
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                in_adv,
    input  wire [    `TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [    `TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire [                         3:0] cfg_win_log2,
    input  wire [                         7:0] cfg_src_thresh,
    input  wire [                         3:0] cfg_src_count,
    input  wire                                seq_restart,
    output wire                                src_ok,
    output wire                                src_loss,
    output wire [`TG_SRC_LAGS*2*16-1:0]        mucma_corr
);
endmodule
