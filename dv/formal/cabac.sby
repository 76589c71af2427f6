[tasks]
range

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top gve_cabac_range gve_pkg.sv gve_cabac_pkg.sv gve_cabac_range.sv gve_cabac_range_check.sv gve_cabac_range_bind.sv
prep
memory_map
opt_clean

[files]
rtl/pkg/gve_pkg.sv
rtl/cabac/gve_cabac_pkg.sv
rtl/cabac/gve_cabac_range.sv
dv/formal/gve_cabac_range_check.sv
dv/formal/gve_cabac_range_bind.sv
