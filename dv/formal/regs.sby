[tasks]
queue
abort_bound

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
queue: read_slang -D FORMAL --top gve_regs_queue gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_regs_pkg.sv gve_regs_queue.sv gve_regs_queue_check.sv gve_regs_queue_bind.sv
abort_bound: read_slang -D FORMAL -D FORMAL_ANSWERING --top gve_regs_queue gve_pkg.sv gve_job_pkg.sv gve_fifo.sv gve_regs_pkg.sv gve_regs_queue.sv gve_regs_queue_check.sv gve_regs_queue_bind.sv
prep
memory_map
opt_clean

[files]
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/regs/gve_regs_pkg.sv
rtl/regs/gve_regs_queue.sv
dv/formal/gve_regs_queue_check.sv
dv/formal/gve_regs_queue_bind.sv
