dv/sva/tg_cdc_checker.sv
dv/sva/tg_foe_checker.sv
dv/sva/tg_cpr_checker.sv
dv/sva/tg_seq_checker.sv
dv/sva/tg_frm_checker.sv
dv/sva/tg_frm_hunt_checker.sv
dv/sva/tg_demap_checker.sv
dv/sva/tg_csr_checker.sv
dv/sva/tg_mimo_checker.sv
dv/sva/tg_srcmon_checker.sv
dv/sva/tg_ingress_checker.sv
dv/sva/tg_tr_checker.sv
