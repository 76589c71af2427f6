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
