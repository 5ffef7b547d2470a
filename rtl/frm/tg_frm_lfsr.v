`include "tg_defs.vh"

// Known header and pilot symbols of one polarization as constants, {b1, b0} per symbol
module tg_frm_lfsr #(
    parameter NS   = 128,
    parameter SEED = 15'h02E3
) (
    output wire [  `TG_NSYM(NS)*2-1:0] header_bits,
    output wire [(`TG_BLOCKS-1)*2-1:0] pilot_bits
);

  localparam NSYM = `TG_NSYM(NS);
  localparam PILOT_W = (`TG_BLOCKS - 1) * 2;
  localparam SEQ_W = NSYM * 2 + PILOT_W;

  function [SEQ_W-1:0] lfsr_sequence;
    input [`TG_LFSR_W-1:0] seed;
    reg [`TG_LFSR_W-1:0] state;
    reg bit_out;
    integer i;
    begin
      state = seed;
      lfsr_sequence = {SEQ_W{1'b0}};
      for (i = 0; i < SEQ_W; i = i + 1) begin
        bit_out = state[14] ^ state[13];
        state = {state[13:0], bit_out};
        lfsr_sequence[i] = bit_out;
      end
    end
  endfunction

  localparam [SEQ_W-1:0] SEQUENCE = lfsr_sequence(SEED);

  assign header_bits = SEQUENCE[NSYM*2-1:0];
  assign pilot_bits  = SEQUENCE[SEQ_W-1:NSYM*2];

endmodule
