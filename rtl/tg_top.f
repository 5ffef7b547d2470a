+incdir+rtl/include
+libext+.v
-y rtl/common
-y rtl/ingress
-y rtl/cdc
-y rtl/tr
-y rtl/mimo
-y rtl/srcmon
-y rtl/foe
-y rtl/cpr
-y rtl/frm
-y rtl/demap
-y rtl/seq
-y rtl/csr
rtl/common/tg_clock_gate.v
rtl/common/tg_ram_1r1w.v
rtl/common/tg_ram_sp.v
rtl/ingress/tg_ingress.v
rtl/cdc/tg_cdc.v
rtl/tr/tg_tr.v
rtl/mimo/tg_mimo.v
rtl/srcmon/tg_srcmon.v
rtl/foe/tg_foe.v
rtl/cpr/tg_cpr.v
rtl/frm/tg_frm.v
rtl/demap/tg_demap.v
rtl/seq/tg_seq.v
rtl/csr/tg_csr.v
rtl/top/tg_top.v
