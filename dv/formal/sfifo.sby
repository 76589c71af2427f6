[tasks]
regions

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gve_dec_sfifo gve_fakeregfile_model.sv fakeregfile_128x64.sv gve_pkg.sv gve_fifo.sv gve_ram_1r1w.sv gve_rate_pkg.sv gve_dec_pkg.sv gve_dec_sfifo.sv gve_check_pick.sv gve_dec_sfifo_check.sv gve_dec_sfifo_bind.sv
prep

[files]
rtl/macros/gve_fakeregfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/pkg/gve_pkg.sv
rtl/common/gve_fifo.sv
rtl/common/gve_ram_1r1w.sv
rtl/rate/gve_rate_pkg.sv
rtl/dec/gve_dec_pkg.sv
rtl/dec/gve_dec_sfifo.sv
dv/formal/gve_check_pick.sv
dv/formal/gve_dec_sfifo_check.sv
dv/formal/gve_dec_sfifo_bind.sv
