`include "tg_defs.vh"

module tg_frm #(
    parameter NS = 128
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_suspect,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire                             cfg_mode,
    input  wire [                      7:0] cfg_hunt_thresh,
    input  wire [                      3:0] cfg_lock_hits,
    input  wire [                      3:0] cfg_loss_misses,
    input  wire                             seq_hunt_en,
    output wire                             out_valid,
    output wire                             out_suspect,
    output wire                             out_header,
    output wire                             out_last,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire [      `TG_NSYM(NS)*2-1:0] out_x_ref,
    output wire [      `TG_NSYM(NS)*2-1:0] out_y_ref,
    output wire                             frm_lock,
    output wire                             slip,
    output wire [                      1:0] frm_hypothesis,
    output wire                             pilot_valid,
    output wire [    `TG_LANE_W(NS)-1:0]   pilot_lane_x,
    output wire [    `TG_LANE_W(NS)-1:0]   pilot_lane_y
);
endmodule
