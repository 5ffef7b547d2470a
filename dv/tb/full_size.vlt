`verilator_config
// Hierarchical blocks for the full-size build. Each is verilated and compiled on its own, once
// for all of its identical places. tg_demap stays inline, because the top-level checker reads
// its internal signals.

// units
hier_block -module "tg_ingress"
hier_block -module "tg_cdc"
hier_block -module "tg_tr"
hier_block -module "tg_mimo"
hier_block -module "tg_srcmon"
hier_block -module "tg_foe"
hier_block -module "tg_cpr"
hier_block -module "tg_frm"

// polarization slices
hier_block -module "tg_cdc_pol"
hier_block -module "tg_cpr_vv"
hier_block -module "tg_cpr_bps"
