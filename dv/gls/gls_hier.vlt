`verilator_config

// Units of the gve_top netlist
// Each unit that synthesis kept is verilated and compiled on its own, because
// the flat netlist of about a million cells needs more memory than a shared
// build machine has. The names are those of SYNTH_KEEP_MODULES.
hier_block -module "gve_regs$gve_top.u_regs"
hier_block -module "gve_fetch$gve_top.u_fetch"
hier_block -module "gve_nbr$gve_top.u_nbr"
hier_block -module "gve_intra$gve_top.u_intra"
hier_block -module "gve_xfm$gve_top.u_xfm"
hier_block -module "gve_inv$gve_top.u_inv"
hier_block -module "gve_rate$gve_top.u_rate"
hier_block -module "gve_dec$gve_top.u_dec"
hier_block -module "gve_bin$gve_top.u_bin"
hier_block -module "gve_cabac$gve_top.u_cabac"
hier_block -module "gve_pack$gve_top.u_pack"
