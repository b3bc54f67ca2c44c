# Event queue proofs in four layers

[tasks]
control
source
queue
head

[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc yices

[script]
control: read_slang --no-implicit-memories -G LAYER=0 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
source: read_slang --no-implicit-memories -G LAYER=1 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
queue: read_slang --no-implicit-memories -G LAYER=2 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
head: read_slang --no-implicit-memories -G LAYER=3 --top gq_regs_evq_fv gq_pkg.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_evq_fv.sv
prep -top gq_regs_evq_fv

[files]
rtl/pkg/gq_pkg.sv
rtl/common/gq_fifo.sv
rtl/common/gq_ram_1r1w.sv
rtl/regs/gq_regs_evq.sv
formal/gq_regs_evq_fv.sv
