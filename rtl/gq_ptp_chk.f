rtl/fup/gq_fup_chk.sv
rtl/fup/gq_fup_bind.sv
rtl/regs/gq_regs_chk.sv
rtl/regs/gq_regs_evq_chk.sv
rtl/regs/gq_regs_bind.sv
rtl/tod/gq_tod_chk.sv
rtl/tod/gq_tod_master_chk.sv
rtl/tod/gq_tod_bind.sv
rtl/match/gq_match_chk.sv
rtl/match/gq_match_bind.sv
rtl/tx/gq_tx_chk.sv
rtl/tx/gq_tx_bind.sv
rtl/parse/gq_pkt_parse_chk.sv
rtl/parse/gq_pkt_parse_bind.sv
rtl/rx/gq_rx_chk.sv
rtl/rx/gq_rx_buf_chk.sv
rtl/rx/gq_rx_bind.sv
rtl/servo/gq_servo_chk.sv
rtl/servo/gq_servo_bind.sv
formal/gq_fifo_fv_chk.sv
formal/gq_rx_buf_fv_chk.sv
formal/gq_regs_evq_fv_chk.sv
formal/gq_regs_fv_chk.sv
formal/gq_fup_fv_chk.sv
formal/gq_match_arb_fv_chk.sv
formal/gq_ram_1r1w_fv_chk.sv
formal/gq_fv_bind.sv
