// Match store checker binding

bind gq_match gq_match_chk u_chk (.*);
