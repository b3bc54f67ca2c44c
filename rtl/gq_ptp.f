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
rtl/tod/gq_tod_counter.sv
rtl/tod/gq_tod_step.sv
rtl/tod/gq_tod_master.sv
rtl/tod/gq_tod_pps.sv
rtl/tod/gq_tod.sv
rtl/rx/gq_rx.sv
rtl/tx/gq_tx_pkg.sv
rtl/tx/gq_tx.sv
rtl/match/gq_match_pkg.sv
rtl/match/gq_match.sv
rtl/fup/gq_fup.sv
rtl/servo/gq_servo_pkg.sv
rtl/servo/gq_servo_mul.sv
rtl/servo/gq_servo_mac.sv
rtl/servo/gq_servo_front.sv
rtl/servo/gq_servo_prog.sv
rtl/servo/gq_servo_seq.sv
rtl/servo/gq_servo.sv
rtl/regs/gq_regs.sv
rtl/common/gq_capture.sv
rtl/parse/gq_pkt_parse.sv
rtl/rx/gq_rx_buf.sv
rtl/tx/gq_tx_merge.sv
rtl/tx/gq_tx_csa.sv
rtl/tx/gq_tx_csum.sv
rtl/tx/gq_tx_rewrite.sv
rtl/tx/gq_tx_patch.sv
rtl/tx/gq_tx_hfifo.sv
rtl/tx/gq_tx_pipe.sv
rtl/tx/gq_tx_tpl.sv
rtl/tx/gq_tx_event.sv
rtl/match/gq_match_arb.sv
rtl/match/gq_match_cam.sv
rtl/match/gq_match_age.sv
rtl/match/gq_match_out.sv
rtl/top/gq_ptp_top.sv
rtl/regs/gq_regs_evq.sv
rtl/regs/gq_regs_counters.sv
