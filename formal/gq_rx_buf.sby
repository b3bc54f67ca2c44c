# Ingress output buffer proofs

[tasks]
d4
d8

[options]
mode prove
depth 6
timeout 60

[engines]
smtbmc yices

[script]
d4: read_slang --no-implicit-memories -G DEPTH=4 --top gq_rx_buf_fv gq_ram_1r1w.sv gq_rx_buf.sv gq_rx_buf_fv.sv
d8: read_slang --no-implicit-memories -G DEPTH=8 --top gq_rx_buf_fv gq_ram_1r1w.sv gq_rx_buf.sv gq_rx_buf_fv.sv
prep -top gq_rx_buf_fv

[files]
rtl/common/gq_ram_1r1w.sv
rtl/rx/gq_rx_buf.sv
formal/gq_rx_buf_fv.sv
