// Register block checker binding

bind gq_regs gq_regs_chk u_chk (.*);
bind gq_regs_evq gq_regs_evq_chk #(.SOURCES(SOURCES)) u_chk (.*);
