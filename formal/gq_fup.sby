# Template slot proof

[tasks]
slots

[options]
mode prove
depth 1
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --top gq_fup_fv gq_pkg.sv gq_cfg_if.sv gq_tpl_if.sv gq_mreq_if.sv gq_job_if.sv gq_inj_if.sv gq_evt_if.sv gq_ram_1r1w.sv gq_fifo.sv gq_fup.sv gq_fup_fv.sv
proc
cutpoint gq_fup_fv/u_dut.u_buffer.rd_data
hierarchy -top gq_fup_fv
opt_clean

[files]
rtl/pkg/gq_pkg.sv
rtl/if/gq_cfg_if.sv
rtl/if/gq_tpl_if.sv
rtl/if/gq_mreq_if.sv
rtl/if/gq_job_if.sv
rtl/if/gq_inj_if.sv
rtl/if/gq_evt_if.sv
rtl/common/gq_ram_1r1w.sv
rtl/common/gq_fifo.sv
rtl/fup/gq_fup.sv
formal/gq_fup_fv.sv
