# Counter proof on the register block

[tasks]
counters

[options]
mode prove
depth 1
timeout 60

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --blackboxed-module gq_regs_evq --top gq_regs_fv gq_pkg.sv gq_cfg_if.sv gq_tod_cmd_if.sv gq_tod_status_if.sv gq_time_if.sv gq_servo_state_if.sv gq_evt_if.sv gq_fifo.sv gq_ram_1r1w.sv gq_regs_evq.sv gq_regs_counters.sv gq_regs.sv gq_regs_fv.sv
cutpoint -blackbox
hierarchy -top gq_regs_fv
opt_clean

[files]
rtl/pkg/gq_pkg.sv
rtl/if/gq_cfg_if.sv
rtl/if/gq_tod_cmd_if.sv
rtl/if/gq_tod_status_if.sv
rtl/if/gq_time_if.sv
rtl/if/gq_servo_state_if.sv
rtl/if/gq_evt_if.sv
rtl/common/gq_fifo.sv
rtl/common/gq_ram_1r1w.sv
rtl/regs/gq_regs_evq.sv
rtl/regs/gq_regs_counters.sv
rtl/regs/gq_regs.sv
formal/gq_regs_fv.sv
