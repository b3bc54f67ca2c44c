// Match store checker binding

bind gq_match gq_match_chk #(
    .ENTRIES(ENTRIES)
) u_chk (
    .rx_value(rx_req.req),
    .tx_value(tx_req.req),
    .*
);
