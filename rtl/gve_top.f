+incdir+rtl/pkg
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/common/gve_skid.sv
rtl/common/gve_ram_sp.sv
rtl/common/gve_ram_1r1w.sv
