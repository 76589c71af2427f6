+incdir+rtl/pkg
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/common/gve_skid.sv
rtl/common/gve_ram_sp.sv
rtl/common/gve_ram_1r1w.sv
rtl/bin/gve_bin_pkg.sv
rtl/bin/gve_bin_resid.sv
rtl/bin/gve_bin.sv
rtl/xfm/gve_xfm_coef_pkg.sv
rtl/xfm/gve_xfm_pkg.sv
rtl/xfm/gve_xfm_resid.sv
rtl/xfm/gve_xfm_line.sv
rtl/xfm/gve_xfm_mac.sv
rtl/xfm/gve_xfm_tpose.sv
rtl/xfm/gve_xfm_quant.sv
rtl/xfm/gve_xfm_scan.sv
rtl/xfm/gve_xfm.sv
