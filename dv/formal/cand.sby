[tasks]
buf_blocks
buf_cover

[options]
buf_blocks: mode bmc
buf_cover: mode cover
buf_cover: vcd off
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gve_fetch_cand gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_ram_sp_free.sv gve_fetch_pkg.sv gve_fetch_cand_parse.sv gve_fetch_cand_buf.sv gve_fetch_cand_port.sv gve_fetch_cand.sv gve_fetch_cand_buf_check.sv gve_fetch_cand_buf_bind.sv
prep
memory_map
opt_clean

[files]
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
dv/formal/gve_ram_sp_free.sv
rtl/fetch/gve_fetch_pkg.sv
rtl/fetch/gve_fetch_cand_parse.sv
rtl/fetch/gve_fetch_cand_buf.sv
rtl/fetch/gve_fetch_cand_port.sv
rtl/fetch/gve_fetch_cand.sv
dv/formal/gve_fetch_cand_buf_check.sv
dv/formal/gve_fetch_cand_buf_bind.sv
