`include "tg_defs.vh"

module tg_cpr #(
    parameter NS = 128
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_suspect,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire                             cfg_mode,
    input  wire [                      3:0] cfg_cpr_window,
    input  wire [                     15:0] cfg_lock_thresh,
    input  wire                             seq_restart,
    output wire                             out_valid,
    output wire                             out_suspect,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                             cpr_lock
);
endmodule
