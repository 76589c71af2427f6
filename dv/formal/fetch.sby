[tasks]
axi_drain
axi_bound
axi_rready

[options]
axi_drain: mode prove
axi_bound: mode prove
axi_rready: mode prove
depth 6

[engines]
smtbmc yices

[script]
axi_drain: read_slang -D FORMAL --top gve_fetch_axi gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_fetch_pkg.sv gve_fetch_axi.sv gve_fetch_axi_check.sv gve_fetch_axi_bind.sv
axi_bound: read_slang -D FORMAL -D FORMAL_ANSWERING --top gve_fetch_axi gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_fetch_pkg.sv gve_fetch_axi.sv gve_fetch_axi_check.sv gve_fetch_axi_bind.sv
axi_rready: read_slang -D FORMAL -D FORMAL_RREADY --top gve_fetch_axi gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_fetch_pkg.sv gve_fetch_axi.sv gve_fetch_axi_check.sv gve_fetch_axi_bind.sv
prep
memory_map
opt_clean

[files]
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/fetch/gve_fetch_pkg.sv
rtl/fetch/gve_fetch_axi.sv
dv/formal/gve_fetch_axi_check.sv
dv/formal/gve_fetch_axi_bind.sv
