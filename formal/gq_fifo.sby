# FIFO proofs at every depth in use

[tasks]
d3
d4
d8
d10
d16

[options]
mode prove
depth 1
timeout 60

[engines]
smtbmc yices

[script]
d3: read_slang --no-implicit-memories -G DEPTH=3 --top gq_fifo_fv gq_fifo.sv gq_fifo_fv.sv
d4: read_slang --no-implicit-memories -G DEPTH=4 --top gq_fifo_fv gq_fifo.sv gq_fifo_fv.sv
d8: read_slang --no-implicit-memories -G DEPTH=8 --top gq_fifo_fv gq_fifo.sv gq_fifo_fv.sv
d10: read_slang --no-implicit-memories -G DEPTH=10 --top gq_fifo_fv gq_fifo.sv gq_fifo_fv.sv
d16: read_slang --no-implicit-memories -G DEPTH=16 --top gq_fifo_fv gq_fifo.sv gq_fifo_fv.sv
prep -top gq_fifo_fv

[files]
rtl/common/gq_fifo.sv
formal/gq_fifo_fv.sv
