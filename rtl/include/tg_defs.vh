// Tongatapu-DSP shared widths, encodings and framing constants
`ifndef TG_DEFS_VH
`define TG_DEFS_VH

// Sample and coefficient formats
`define TG_ADC_W 8
`define TG_DW 12
`define TG_CW 24
`define TG_TW 14
`define TG_COEF_W 28
`define TG_LLR_W 4
`define TG_PHASE_W 16
`define TG_SPEC_W 32
`define TG_STAT_W 32

// Nominal levels after GSOP and after the equalizer
`define TG_RMS_LEVEL 512
`define TG_QPSK_LEVEL 512
`define TG_QAM16_LEVEL 229

// Derived sizes for a given samples-per-cycle NS
`define TG_NSYM(ns) ((ns) / 2)
`define TG_FFT_N(ns) ((ns) * 8)
`define TG_FFT_PAR(ns) ((ns) * 2)
`define TG_OVERLAP(ns) ((ns) * 2)
`define TG_CIDX_W(ns) ($clog2((ns) * 8))
`define TG_LANE_W(ns) ($clog2((ns) / 2))
`define TG_BEAT_SYM(ns) ((ns) / 2 - 1)
`define TG_TDATA_W(ns) (((ns) / 2 - 1) * 32)
`define TG_TKEEP_W(ns) (((ns) / 2 - 1) * 4)

// Equalizer
`define TG_NTAP 15
`define TG_CENTER_TAP 7
`define TG_SRC_LAGS 7
// Tap update per accumulator component, clamped to +-2^24 (any larger one saturates alike)
`define TG_UPDATE_W 26

// Framing
`define TG_BLOCKS 64
`define TG_LFSR_W 15
`define TG_LFSR_SEED_X 15'h0001
`define TG_LFSR_SEED_Y 15'h7ACE

// Modulation
`define TG_MODE_QPSK 1'b0
`define TG_MODE_16QAM 1'b1

// Sequencer states
`define TG_SEQ_W 4
`define TG_SEQ_IDLE 4'd0
`define TG_SEQ_COLD 4'd1
`define TG_SEQ_SETTLE 4'd2
`define TG_SEQ_TIMING 4'd3
`define TG_SEQ_EQUALIZE 4'd4
`define TG_SEQ_SOURCE 4'd5
`define TG_SEQ_COARSE 4'd6
`define TG_SEQ_FINE 4'd7
`define TG_SEQ_PHASE 4'd8
`define TG_SEQ_HUNT 4'd9
`define TG_SEQ_TRACK 4'd10
`define TG_SEQ_HOLDOVER 4'd11
`define TG_SEQ_LOS_HOLD 4'd12
`define TG_SEQ_Y_RESTART 4'd13
`define TG_SEQ_REHUNT 4'd14
`define TG_SEQ_STATES 15

// Event codes
`define TG_EV_W 8
`define TG_EV_STATE 8'h01
`define TG_EV_LOS_ON 8'h02
`define TG_EV_LOS_OFF 8'h03
`define TG_EV_TIMING_LOSS 8'h04
`define TG_EV_SOURCE_LOSS 8'h05
`define TG_EV_DISAGREE 8'h06
`define TG_EV_FRAME_LOCK 8'h07
`define TG_EV_FRAME_LOSS 8'h08
`define TG_EV_SLIP 8'h09
`define TG_EV_PARITY 8'h0A
`define TG_EV_REPACK_ERR 8'h0B
`define TG_EV_DROP 8'h0C
`define TG_EV_TIMEOUT 8'h0D
`define TG_EV_BANK_SWAP 8'h0E

`endif
