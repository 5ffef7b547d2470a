`include "tg_defs.vh"

module tg_foe #(
    parameter NS = 128
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             in_valid,
    input  wire                             in_suspect,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire                             spec_valid,
    input  wire [          `TG_SPEC_W-1:0] spec_pos,
    input  wire [          `TG_SPEC_W-1:0] spec_neg,
    input  wire                             cfg_mode,
    input  wire [                     15:0] cfg_kappa,
    input  wire [                      3:0] cfg_coarse_avg_log2,
    input  wire [                      4:0] cfg_fine_shift,
    input  wire [                     15:0] cfg_disagree_bound,
    input  wire                             pilot_valid,
    input  wire [    `TG_LANE_W(NS)-1:0]   pilot_lane_x,
    input  wire [    `TG_LANE_W(NS)-1:0]   pilot_lane_y,
    input  wire                             seq_coarse_run,
    input  wire                             seq_fine_en,
    input  wire                             seq_freq_hold,
    output wire                             out_valid,
    output wire                             out_suspect,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [ `TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                             coarse_done,
    output wire                             fine_lock,
    output wire                             disagree,
    output wire [                     31:0] foe_freq
);
endmodule
