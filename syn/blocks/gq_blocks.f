syn/blocks/gq_tod_blk.sv
syn/blocks/gq_rx_blk.sv
syn/blocks/gq_tx_blk.sv
syn/blocks/gq_match_blk.sv
syn/blocks/gq_fup_blk.sv
syn/blocks/gq_servo_blk.sv
syn/blocks/gq_regs_blk.sv
