`include "tg_defs.vh"

module tg_ingress #(
    parameter NS = 128
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_adc_valid,
    input  wire [      NS*`TG_ADC_W-1:0] s_adc_xi_data,
    input  wire [      NS*`TG_ADC_W-1:0] s_adc_xq_data,
    input  wire [      NS*`TG_ADC_W-1:0] s_adc_yi_data,
    input  wire [      NS*`TG_ADC_W-1:0] s_adc_yq_data,
    input  wire [                  15:0] cfg_deskew,
    input  wire [                   3:0] cfg_dc_shift,
    input  wire                          cfg_gsop_en,
    input  wire [                   3:0] cfg_gsop_period,
    input  wire                          cfg_conj,
    input  wire                          cfg_swap,
    input  wire [                  15:0] cfg_los_threshold,
    input  wire [                   4:0] cfg_los_window,
    input  wire                          seq_conj,
    input  wire                          seq_swap,
    output wire                          out_valid,
    output wire                          out_suspect,
    output wire [         NS*`TG_CW-1:0] out_x_data,
    output wire [         NS*`TG_CW-1:0] out_y_data,
    output wire                          los,
    output wire                          gsop_settled,
    output wire [$clog2(4*NS+1)-1:0]     clip_samples
);
endmodule
