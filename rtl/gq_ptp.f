rtl/pkg/gq_pkg.sv
rtl/if/gq_cfg_if.sv
rtl/if/gq_time_if.sv
rtl/if/gq_tod_cmd_if.sv
rtl/if/gq_tod_status_if.sv
rtl/if/gq_evt_if.sv
rtl/if/gq_mreq_if.sv
rtl/if/gq_job_if.sv
rtl/if/gq_meas_if.sv
rtl/if/gq_tpl_if.sv
rtl/if/gq_inj_if.sv
rtl/if/gq_servo_state_if.sv
rtl/common/gq_ram_1r1w.sv
rtl/common/gq_sync.sv
rtl/common/gq_fifo.sv
rtl/tod/gq_tod.sv
rtl/rx/gq_rx.sv
rtl/tx/gq_tx.sv
rtl/match/gq_match.sv
rtl/fup/gq_fup.sv
rtl/servo/gq_servo.sv
rtl/regs/gq_regs.sv
rtl/top/gq_ptp_top.sv
