// Formal property checker bindings

bind gq_fifo gq_fifo_fv_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .do_push  (do_push),
    .push_data(push_data),
    .do_pop   (do_pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full),
    .count    (count),
    .wr_ptr   (wr_ptr),
    .rd_ptr   (rd_ptr)
);

bind gq_rx_buf gq_rx_buf_fv_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_word  (in_word),
    .held     (held),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_word (out_word)
);

bind gq_regs_evq gq_regs_evq_fv_chk #(
    .SOURCES(SOURCES)
) u_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .src_valid (src_valid),
    .src_rec   (src_rec),
    .pop       (pop),
    .head      (head),
    .count     (count),
    .drop      (drop),
    .fifo_full (fifo_full),
    .fifo_empty(fifo_empty),
    .fifo_count(fifo_count),
    .grant     (grant),
    .write_rec (write_rec),
    .write_act (write_act),
    .pop_act   (pop_act)
);

bind gq_regs gq_regs_fv_chk #(
    .SOURCES(SOURCES),
    .DROPS  (DROPS)
) u_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .prdata    (prdata),
    .pslverr   (pslverr),
    .count_bits(count_bits),
    .evq_drop  (evq_drop),
    .counter   (counter)
);

bind gq_fup gq_fup_fv_chk u_fv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job.valid),
    .job_drop    (job.job.drop),
    .job_slot    (job.job.slot),
    .send_release(send_release),
    .send_slot   (send_slot),
    .jobs_count  (jobs_count),
    .jobs_empty  (jobs_empty),
    .inj_ready   (inj.ready)
);

bind gq_match_arb gq_match_arb_fv_chk u_fv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_empty(fifo_empty),
    .fifo_pop  (fifo_pop),
    .age_valid (age_valid),
    .age_grant (age_grant),
    .cmd_valid (cmd_b.valid)
);

bind gq_ram_1r1w gq_ram_1r1w_fv_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
