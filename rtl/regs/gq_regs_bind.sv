// Register block checker binding

bind gq_regs gq_regs_chk #(
    .SOURCES    (SOURCES),
    .COUNT_OWNED(COUNT_OWNED)
) u_chk (.*);
bind gq_regs_evq gq_regs_evq_chk #(.SOURCES(SOURCES)) u_chk (.*);
