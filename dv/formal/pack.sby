[tasks]
axi_drain
axi_bready

[options]
axi_drain: mode prove
axi_bready: mode prove
depth 6

[engines]
smtbmc yices

[script]
axi_drain: read_slang -D FORMAL --top gve_pack_axi gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_pack_pkg.sv gve_pack_axi.sv gve_pack_axi_check.sv gve_pack_axi_bind.sv
axi_bready: read_slang -D FORMAL -D FORMAL_BREADY --top gve_pack_axi gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_pack_pkg.sv gve_pack_axi.sv gve_pack_axi_check.sv gve_pack_axi_bind.sv
prep
memory_map
opt_clean

[files]
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/pack/gve_pack_pkg.sv
rtl/pack/gve_pack_axi.sv
dv/formal/gve_pack_axi_check.sv
dv/formal/gve_pack_axi_bind.sv
