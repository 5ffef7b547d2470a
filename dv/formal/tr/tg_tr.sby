[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . tg_defs.vh tg_tr_repack.v tg_tr_repack_formal.sv --top tg_tr_repack_formal
prep -top tg_tr_repack_formal

[files]
../../../rtl/include/tg_defs.vh
../../../rtl/tr/tg_tr_repack.v
tg_tr_repack_formal.sv
