[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . tg_defs.vh tg_cdc_coef.v tg_cdc_swap_props.sv tg_cdc_formal.sv --top tg_cdc_formal
prep -top tg_cdc_formal

[files]
../../../rtl/include/tg_defs.vh
../../../rtl/cdc/tg_cdc_coef.v
tg_cdc_swap_props.sv
tg_cdc_formal.sv
