`include "tg_defs.vh"

module tg_demap #(
    parameter NS = 128
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             soft_rst,
    input  wire                             in_valid,
    input  wire                             in_suspect,
    input  wire                             in_header,
    input  wire                             in_last,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_x_data,
    input  wire [ `TG_NSYM(NS)*`TG_CW-1:0] in_y_data,
    input  wire [      `TG_NSYM(NS)*2-1:0] in_x_ref,
    input  wire [      `TG_NSYM(NS)*2-1:0] in_y_ref,
    input  wire                             cfg_mode,
    input  wire [                      7:0] cfg_llr_scale,
    input  wire [                      4:0] cfg_mon_win_log2,
    input  wire                             lock_down,
    input  wire                             out_enable,
    output wire                             m_axis_tvalid,
    input  wire                             m_axis_tready,
    output wire [    `TG_TDATA_W(NS)-1:0]  m_axis_tdata,
    output wire [    `TG_TKEEP_W(NS)-1:0]  m_axis_tkeep,
    output wire                             m_axis_tlast,
    output wire                             m_axis_tuser,
    output wire                             drop,
    output wire                             mon_valid,
    output wire [                     15:0] mon_snr_db,
    output wire [                     15:0] mon_q_db,
    output wire [                     15:0] mon_evm,
    output wire [                      7:0] pilot_bit_errors,
    output wire [                      7:0] header_bit_errors
);
endmodule
