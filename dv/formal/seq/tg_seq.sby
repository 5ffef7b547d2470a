[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . tg_defs.vh tg_seq.v tg_seq_props.sv tg_seq_formal.sv --top tg_seq_formal
prep -top tg_seq_formal

[files]
../../../rtl/include/tg_defs.vh
../../../rtl/seq/tg_seq.v
tg_seq_props.sv
tg_seq_formal.sv
