`include "tg_defs.vh"

module tg_tr #(
    parameter NS = 128
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire                  in_suspect,
    input  wire [ NS*`TG_CW-1:0] in_x_data,
    input  wire [ NS*`TG_CW-1:0] in_y_data,
    input  wire [           4:0] cfg_kp_shift,
    input  wire [           4:0] cfg_ki_shift,
    input  wire [           7:0] cfg_centroid_weight,
    input  wire [          15:0] cfg_lock_on,
    input  wire [          15:0] cfg_lock_off,
    input  wire signed [     7:0] mimo_centroid,
    input  wire                  mimo_lock,
    input  wire                  seq_restart,
    input  wire                  seq_freewheel,
    input  wire [           1:0] seq_ted_select,
    output wire                  out_valid,
    output wire                  out_suspect,
    output wire [ NS*`TG_CW-1:0] out_x_data,
    output wire [ NS*`TG_CW-1:0] out_y_data,
    output wire                  tr_lock,
    output wire                  repack_overflow,
    output wire                  repack_underflow,
    output wire [           8:0] repack_fill,
    output wire [          31:0] tr_freq
);
endmodule
