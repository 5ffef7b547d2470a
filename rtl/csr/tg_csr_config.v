`include "tg_defs.vh"

// Shadowed configuration registers and their active copies
module tg_csr_config #(
    parameter NS = 128
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         write_en,
    input  wire [                 15:0] addr,
    input  wire [                 31:0] write_data,
    input  wire [                 31:0] byte_mask,
    input  wire                         commit,
    output reg                          hit,
    output reg  [                 31:0] read_value,
    output wire                         cfg_mode,
    output wire [`TG_SEQ_STATES*16-1:0] seq_cfg_timeouts,
    output wire [                  3:0] seq_cfg_fallback_limit,
    output wire [                 15:0] ingress_cfg_deskew,
    output wire [                  3:0] ingress_cfg_dc_shift,
    output wire                         ingress_cfg_gsop_en,
    output wire [                  3:0] ingress_cfg_gsop_period,
    output wire                         ingress_cfg_conj,
    output wire                         ingress_cfg_swap,
    output wire [                 15:0] ingress_cfg_los_threshold,
    output wire [                  4:0] ingress_cfg_los_window,
    output wire [   `TG_CIDX_W(NS)-1:0] cdc_cfg_spec_lo,
    output wire [   `TG_CIDX_W(NS)-1:0] cdc_cfg_spec_hi,
    output wire [                  4:0] tr_cfg_kp_shift,
    output wire [                  4:0] tr_cfg_ki_shift,
    output wire [                  7:0] tr_cfg_centroid_weight,
    output wire [                 15:0] tr_cfg_lock_on,
    output wire [                 15:0] tr_cfg_lock_off,
    output wire [                  4:0] mimo_cfg_mu_shift,
    output wire [                 15:0] mimo_cfg_cma_r2,
    output wire [                 47:0] mimo_cfg_rde_r2,
    output wire [                  4:0] mimo_cfg_step_min,
    output wire [                  4:0] mimo_cfg_step_max,
    output wire [                  7:0] mimo_cfg_center_thresh,
    output wire [                  7:0] mimo_cfg_mucma_gamma,
    output wire [                 15:0] mimo_cfg_lock_thresh,
    output wire [                  3:0] srcmon_cfg_win_log2,
    output wire [                  7:0] srcmon_cfg_src_thresh,
    output wire [                  3:0] srcmon_cfg_src_count,
    output wire [                 15:0] foe_cfg_kappa,
    output wire [                  3:0] foe_cfg_coarse_avg_log2,
    output wire [                  4:0] foe_cfg_fine_shift,
    output wire [                 15:0] foe_cfg_disagree_bound,
    output wire [                  3:0] cpr_cfg_window,
    output wire [                 15:0] cpr_cfg_lock_thresh,
    output wire [                  7:0] frm_cfg_hunt_thresh,
    output wire [                  3:0] frm_cfg_lock_hits,
    output wire [                  3:0] frm_cfg_loss_misses,
    output wire [                  7:0] demap_cfg_llr_scale,
    output wire [                  4:0] demap_cfg_mon_win_log2
);

  localparam CIDX_W = `TG_CIDX_W(NS);
  localparam NSYM = `TG_NSYM(NS);
  localparam DATA_W = 32;

  // Shadowed registers
  localparam SHADOWS = 28;
  localparam SH_MODE = 0;
  localparam SH_SEQ_CFG = 1;
  localparam SH_TIMEOUT = 2;
  localparam SH_ING_DESKEW = 10;
  localparam SH_ING_CFG = 11;
  localparam SH_ING_LOS = 12;
  localparam SH_CD_SPEC = 13;
  localparam SH_TR_LOOP = 14;
  localparam SH_TR_LOCK = 15;
  localparam SH_MIMO_STEP = 16;
  localparam SH_MIMO_CMA = 17;
  localparam SH_MIMO_RDE01 = 18;
  localparam SH_MIMO_RDE2 = 19;
  localparam SH_MIMO_CTRL = 20;
  localparam SH_SRC_CFG = 21;
  localparam SH_FOE_KAPPA = 22;
  localparam SH_FOE_CFG = 23;
  localparam SH_FOE_DISAGREE = 24;
  localparam SH_CPR_CFG = 25;
  localparam SH_FRM_CFG = 26;
  localparam SH_DEMAP_CFG = 27;

  localparam [31:0] CIDX_MASK = (32'd1 << CIDX_W) - 1;
  // Spectrum sums from 4.3 to 25.6 GHz, past the band edge at the largest offset
  localparam [31:0] SPEC_RESET = ((3 * NS) << 16) | (NS / 2);

  // At NS = 8 the X header matches one symbol off on three of its four differences, so a hit
  // there needs all four
  localparam [31:0] HUNT_RESET = NSYM - NSYM / 8;

  // Timing loop integrator gain, 3 at NS = 8 and one step weaker per factor of 4 in NS
  localparam [31:0] KI_RESET = 3 + $clog2(NS / 8) / 2;
  localparam [31:0] TR_LOOP_RESET = 32'h0010_0006 | (KI_RESET << 8);

  // Equalizer step exponents. The block sums grow with the NSYM/4 gradient lanes, so every
  // exponent grows by log2(NSYM/4) to keep the per-vector step of NS = 8. With the NS = 8 values
  // at NS = 128 the per-tap steps reach 16 times that step and the update loop oscillates.
  localparam [31:0] STEP_LOG = $clog2(NSYM / 4);
  localparam [31:0] MIMO_STEP_RESET = ((12 + STEP_LOG) << 16) | ((2 + STEP_LOG) << 8) | (12 + STEP_LOG);

  function [15:0] shadow_addr;
    input integer index;
    begin
      case (index)
        SH_MODE:         shadow_addr = 16'h0020;
        SH_SEQ_CFG:      shadow_addr = 16'h0024;
        SH_TIMEOUT + 0:  shadow_addr = 16'h0040;
        SH_TIMEOUT + 1:  shadow_addr = 16'h0044;
        SH_TIMEOUT + 2:  shadow_addr = 16'h0048;
        SH_TIMEOUT + 3:  shadow_addr = 16'h004C;
        SH_TIMEOUT + 4:  shadow_addr = 16'h0050;
        SH_TIMEOUT + 5:  shadow_addr = 16'h0054;
        SH_TIMEOUT + 6:  shadow_addr = 16'h0058;
        SH_TIMEOUT + 7:  shadow_addr = 16'h005C;
        SH_ING_DESKEW:   shadow_addr = 16'h0100;
        SH_ING_CFG:      shadow_addr = 16'h0104;
        SH_ING_LOS:      shadow_addr = 16'h0108;
        SH_CD_SPEC:      shadow_addr = 16'h0110;
        SH_TR_LOOP:      shadow_addr = 16'h0120;
        SH_TR_LOCK:      shadow_addr = 16'h0124;
        SH_MIMO_STEP:    shadow_addr = 16'h0130;
        SH_MIMO_CMA:     shadow_addr = 16'h0134;
        SH_MIMO_RDE01:   shadow_addr = 16'h0138;
        SH_MIMO_RDE2:    shadow_addr = 16'h013C;
        SH_MIMO_CTRL:    shadow_addr = 16'h0140;
        SH_SRC_CFG:      shadow_addr = 16'h0150;
        SH_FOE_KAPPA:    shadow_addr = 16'h0160;
        SH_FOE_CFG:      shadow_addr = 16'h0164;
        SH_FOE_DISAGREE: shadow_addr = 16'h0168;
        SH_CPR_CFG:      shadow_addr = 16'h0170;
        SH_FRM_CFG:      shadow_addr = 16'h0180;
        default:         shadow_addr = 16'h0190;
      endcase
    end
  endfunction

  // Mask and reset tables are only evaluated while elaborating, so they carry no coverage points
  /* verilator coverage_off */
  function [31:0] shadow_mask;
    input integer index;
    begin
      case (index)
        SH_MODE:                       shadow_mask = 32'h0000_0007;
        SH_SEQ_CFG:                    shadow_mask = 32'h0000_000F;
        SH_TIMEOUT + 7:                shadow_mask = 32'h0000_FFFF;
        SH_ING_DESKEW:                 shadow_mask = 32'h0000_FFFF;
        SH_ING_CFG:                    shadow_mask = 32'h0000_0F1F;
        SH_ING_LOS:                    shadow_mask = 32'h001F_FFFF;
        SH_CD_SPEC:                    shadow_mask = (CIDX_MASK << 16) | CIDX_MASK;
        SH_TR_LOOP:                    shadow_mask = 32'h00FF_1F1F;
        SH_MIMO_STEP:                  shadow_mask = 32'h001F_1F1F;
        SH_MIMO_CMA, SH_MIMO_RDE2:     shadow_mask = 32'h0000_FFFF;
        SH_SRC_CFG:                    shadow_mask = 32'h000F_FF0F;
        SH_FOE_KAPPA, SH_FOE_DISAGREE: shadow_mask = 32'h0000_FFFF;
        SH_FOE_CFG:                    shadow_mask = 32'h0000_1F0F;
        SH_CPR_CFG:                    shadow_mask = 32'hFFFF_000F;
        SH_FRM_CFG:                    shadow_mask = 32'h0000_FFFF;
        SH_DEMAP_CFG:                  shadow_mask = 32'h0000_1FFF;
        default:                       shadow_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  function [31:0] shadow_reset;
    input integer index;
    begin
      case (index)
        SH_MODE:         shadow_reset = 32'h0000_0000;
        SH_SEQ_CFG:      shadow_reset = 32'h0000_0003;
        SH_TIMEOUT + 0:  shadow_reset = 32'h0001_0001;
        SH_TIMEOUT + 1:  shadow_reset = 32'h0100_0100;
        SH_TIMEOUT + 2:  shadow_reset = 32'h0020_0200;
        SH_TIMEOUT + 3:  shadow_reset = 32'h0100_0040;
        SH_TIMEOUT + 4:  shadow_reset = 32'h0040_0040;
        SH_TIMEOUT + 5:  shadow_reset = 32'h0020_0100;
        SH_TIMEOUT + 6:  shadow_reset = 32'h0100_0400;
        SH_TIMEOUT + 7:  shadow_reset = 32'h0000_0040;
        SH_ING_DESKEW:   shadow_reset = 32'h0000_0000;
        SH_ING_CFG:      shadow_reset = 32'h0000_041A;
        SH_ING_LOS:      shadow_reset = 32'h0010_1000;
        SH_CD_SPEC:      shadow_reset = SPEC_RESET;
        SH_TR_LOOP:      shadow_reset = TR_LOOP_RESET;
        SH_TR_LOCK:      shadow_reset = 32'h4000_8000;
        SH_MIMO_STEP:    shadow_reset = MIMO_STEP_RESET;
        SH_MIMO_CMA:     shadow_reset = 32'h0000_8000;
        SH_MIMO_RDE01:   shadow_reset = 32'h8008_199B;
        SH_MIMO_RDE2:    shadow_reset = 32'h0000_E674;
        SH_MIMO_CTRL:    shadow_reset = 32'h0C00_4018;
        SH_SRC_CFG:      shadow_reset = 32'h0004_8008;
        SH_FOE_KAPPA:    shadow_reset = 32'h0000_417B;
        SH_FOE_CFG:      shadow_reset = 32'h0000_0806;
        SH_FOE_DISAGREE: shadow_reset = 32'h0000_1000;
        SH_CPR_CFG:      shadow_reset = 32'h34B3_0008;
        SH_FRM_CFG:      shadow_reset = 32'h0000_4300 | HUNT_RESET;
        default:         shadow_reset = 32'h0000_0820;
      endcase
    end
  endfunction
  /* verilator coverage_on */

  // Shadow and active copies
  reg [SHADOWS*DATA_W-1:0] shadow_reg;
  reg [SHADOWS*DATA_W-1:0] active_reg;

  genvar g;
  generate
    for (g = 0; g < SHADOWS; g = g + 1) begin : g_shadow
      localparam [15:0] SH_ADDR = shadow_addr(g);
      localparam [31:0] SH_MASK = shadow_mask(g);
      localparam [31:0] SH_RESET = shadow_reset(g) & SH_MASK;
      wire [31:0] write_mask = byte_mask & SH_MASK;

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg[g*DATA_W+:DATA_W] <= SH_RESET;
          active_reg[g*DATA_W+:DATA_W] <= SH_RESET;
        end else begin
          if (write_en && (addr == SH_ADDR)) begin
            shadow_reg[g*DATA_W+:DATA_W] <= (shadow_reg[g*DATA_W+:DATA_W] & ~write_mask) |
                (write_data & write_mask);
          end
          if (commit) begin
            active_reg[g*DATA_W+:DATA_W] <= shadow_reg[g*DATA_W+:DATA_W];
          end
        end
      end
    end
  endgenerate

  function [31:0] active_word;
    input [SHADOWS*DATA_W-1:0] copies;
    input integer index;
    begin
      active_word = copies[index*DATA_W+:DATA_W];
    end
  endfunction

  // Reserved bits of the active copies are constant zero and left unconnected
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] act_mode = active_word(active_reg, SH_MODE);
  wire [31:0] act_seq_cfg = active_word(active_reg, SH_SEQ_CFG);
  wire [31:0] act_ing_cfg = active_word(active_reg, SH_ING_CFG);
  wire [31:0] act_ing_los = active_word(active_reg, SH_ING_LOS);
  wire [31:0] act_cd_spec = active_word(active_reg, SH_CD_SPEC);
  wire [31:0] act_tr_loop = active_word(active_reg, SH_TR_LOOP);
  wire [31:0] act_tr_lock = active_word(active_reg, SH_TR_LOCK);
  wire [31:0] act_mimo_step = active_word(active_reg, SH_MIMO_STEP);
  wire [31:0] act_mimo_ctrl = active_word(active_reg, SH_MIMO_CTRL);
  wire [31:0] act_src_cfg = active_word(active_reg, SH_SRC_CFG);
  wire [31:0] act_foe_cfg = active_word(active_reg, SH_FOE_CFG);
  wire [31:0] act_cpr_cfg = active_word(active_reg, SH_CPR_CFG);
  wire [31:0] act_frm_cfg = active_word(active_reg, SH_FRM_CFG);
  wire [31:0] act_demap_cfg = active_word(active_reg, SH_DEMAP_CFG);
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_mode                  = act_mode[0];
  assign ingress_cfg_conj          = act_mode[1];
  assign ingress_cfg_swap          = act_mode[2];
  assign seq_cfg_fallback_limit    = act_seq_cfg[3:0];
  assign seq_cfg_timeouts          = active_reg[SH_TIMEOUT*DATA_W+:`TG_SEQ_STATES*16];
  assign ingress_cfg_deskew        = active_reg[SH_ING_DESKEW*DATA_W+:16];
  assign ingress_cfg_dc_shift      = act_ing_cfg[3:0];
  assign ingress_cfg_gsop_en       = act_ing_cfg[4];
  assign ingress_cfg_gsop_period   = act_ing_cfg[11:8];
  assign ingress_cfg_los_threshold = act_ing_los[15:0];
  assign ingress_cfg_los_window    = act_ing_los[20:16];
  assign cdc_cfg_spec_lo           = act_cd_spec[CIDX_W-1:0];
  assign cdc_cfg_spec_hi           = act_cd_spec[16+:CIDX_W];
  assign tr_cfg_kp_shift           = act_tr_loop[4:0];
  assign tr_cfg_ki_shift           = act_tr_loop[12:8];
  assign tr_cfg_centroid_weight    = act_tr_loop[23:16];
  assign tr_cfg_lock_on            = act_tr_lock[15:0];
  assign tr_cfg_lock_off           = act_tr_lock[31:16];
  assign mimo_cfg_mu_shift         = act_mimo_step[4:0];
  assign mimo_cfg_step_min         = act_mimo_step[12:8];
  assign mimo_cfg_step_max         = act_mimo_step[20:16];
  assign mimo_cfg_cma_r2           = active_reg[SH_MIMO_CMA*DATA_W+:16];
  assign mimo_cfg_rde_r2           = active_reg[SH_MIMO_RDE01*DATA_W+:48];
  assign mimo_cfg_center_thresh    = act_mimo_ctrl[7:0];
  assign mimo_cfg_mucma_gamma      = act_mimo_ctrl[15:8];
  assign mimo_cfg_lock_thresh      = act_mimo_ctrl[31:16];
  assign srcmon_cfg_win_log2       = act_src_cfg[3:0];
  assign srcmon_cfg_src_thresh     = act_src_cfg[15:8];
  assign srcmon_cfg_src_count      = act_src_cfg[19:16];
  assign foe_cfg_kappa             = active_reg[SH_FOE_KAPPA*DATA_W+:16];
  assign foe_cfg_coarse_avg_log2   = act_foe_cfg[3:0];
  assign foe_cfg_fine_shift        = act_foe_cfg[12:8];
  assign foe_cfg_disagree_bound    = active_reg[SH_FOE_DISAGREE*DATA_W+:16];
  assign cpr_cfg_window            = act_cpr_cfg[3:0];
  assign cpr_cfg_lock_thresh       = act_cpr_cfg[31:16];
  assign frm_cfg_hunt_thresh       = act_frm_cfg[7:0];
  assign frm_cfg_lock_hits         = act_frm_cfg[11:8];
  assign frm_cfg_loss_misses       = act_frm_cfg[15:12];
  assign demap_cfg_llr_scale       = act_demap_cfg[7:0];
  assign demap_cfg_mon_win_log2    = act_demap_cfg[12:8];

  // Read lookup
  integer i;

  always @(*) begin
    hit        = 1'b0;
    read_value = {DATA_W{1'b0}};
    for (i = 0; i < SHADOWS; i = i + 1) begin
      if (addr == shadow_addr(i)) begin
        hit        = 1'b1;
        read_value = shadow_reg[i*DATA_W+:DATA_W];
      end
    end
  end

endmodule
