[tasks]
fifo_d3
fifo_d4
skid

[options]
mode prove

[engines]
abc pdr

[script]
fifo_d3: read_slang -D FORMAL -G WIDTH=2 -G DEPTH=3 --top gve_fifo gve_fifo.sv gve_check_pick.sv gve_order_check.sv gve_fifo_bind.sv
fifo_d4: read_slang -D FORMAL -G WIDTH=2 -G DEPTH=4 --top gve_fifo gve_fifo.sv gve_check_pick.sv gve_order_check.sv gve_fifo_bind.sv
skid: read_slang -D FORMAL -G WIDTH=2 --top gve_skid gve_skid.sv gve_check_pick.sv gve_order_check.sv gve_skid_bind.sv
prep
memory_map
opt_clean

[files]
rtl/common/gve_fifo.sv
rtl/common/gve_skid.sv
dv/formal/gve_check_pick.sv
dv/formal/gve_order_check.sv
dv/formal/gve_fifo_bind.sv
dv/formal/gve_skid_bind.sv
