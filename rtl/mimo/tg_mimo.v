`include "tg_defs.vh"

module tg_mimo #(
    parameter NS = 128
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  in_valid,
    input  wire                                  in_suspect,
    input  wire [                 NS*`TG_CW-1:0] in_x_data,
    input  wire [                 NS*`TG_CW-1:0] in_y_data,
    input  wire                                  cfg_mode,
    input  wire [                           4:0] cfg_mu_shift,
    input  wire [                          15:0] cfg_cma_r2,
    input  wire [                          47:0] cfg_rde_r2,
    input  wire [                           4:0] cfg_step_min,
    input  wire [                           4:0] cfg_step_max,
    input  wire [                           7:0] cfg_center_thresh,
    input  wire [                           7:0] cfg_mucma_gamma,
    input  wire [                          15:0] cfg_lock_thresh,
    input  wire                                  seq_taps_reset,
    input  wire                                  seq_hold,
    input  wire                                  seq_center_en,
    input  wire                                  seq_y_restart,
    input  wire                                  seq_mucma_en,
    input  wire [`TG_SRC_LAGS*2*16-1:0]          mucma_corr,
    output wire                                  out_valid,
    output wire                                  out_suspect,
    output wire [      `TG_NSYM(NS)*`TG_CW-1:0] out_x_data,
    output wire [      `TG_NSYM(NS)*`TG_CW-1:0] out_y_data,
    output wire                                  mimo_lock,
    output wire signed [                    7:0] mimo_centroid,
    output wire                                  tap_saturated
);
endmodule
