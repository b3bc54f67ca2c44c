# Match request arbiter proof

[tasks]
serve

[options]
mode prove
depth 1
timeout 60

[engines]
smtbmc yices

[script]
read_slang --top gq_match_arb_fv gq_pkg.sv gq_match_pkg.sv gq_fifo.sv gq_match_arb.sv gq_match_arb_fv.sv
prep -top gq_match_arb_fv

[files]
rtl/pkg/gq_pkg.sv
rtl/match/gq_match_pkg.sv
rtl/common/gq_fifo.sv
rtl/match/gq_match_arb.sv
formal/gq_match_arb_fv.sv
