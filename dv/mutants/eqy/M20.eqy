# M20: sat_wide clamps value <= -32768 instead of value < -32768
[gold]
read_verilog -sv -I rtl/include rtl/foe/tg_foe_fine.v rtl/common/tg_atan2.v
chparam -set NS 8 tg_foe_fine
prep -top tg_foe_fine
flatten
rename -top tg_foe_fine

[gate]
read_verilog -sv -I rtl/include build/eqy/M20/tg_foe_fine.v rtl/common/tg_atan2.v
chparam -set NS 8 tg_foe_fine
prep -top tg_foe_fine
flatten
rename -top tg_foe_fine

[strategy sat]
use sat
depth 5
