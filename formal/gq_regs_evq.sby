# Event queue proofs in four layers

[tasks]
control
source
queue
head
ram

[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
control: read_slang --no-implicit-memories -G LAYER=0 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
source: read_slang --no-implicit-memories -G LAYER=1 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
queue: read_slang --no-implicit-memories -G LAYER=2 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
head: read_slang --no-implicit-memories -G LAYER=3 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
ram: read_slang --no-implicit-memories --top gq_ram_1r1w_fv gq_pkg.sv gq_ram_1r1w.sv gq_ram_1r1w_fv.sv
~ram: cutpoint gq_regs_evq_fv/u_dut.u_ram.rd_data
~ram: hierarchy -top gq_regs_evq_fv
ram: hierarchy -top gq_ram_1r1w_fv
opt_clean

[files]
rtl/pkg/gq_pkg.sv
rtl/common/gq_fifo.sv
rtl/common/gq_ram_1r1w.sv
rtl/regs/gq_regs_evq.sv
formal/gq_regs_evq_fv.sv
formal/gq_ram_1r1w_fv.sv
