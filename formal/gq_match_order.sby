# Match store request order, bounded at a reduced size

[tasks]
order

[options]
mode bmc
depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G ENTRIES=4 -G CHECK=4 --top gq_match_fv gq_pkg.sv gq_cfg_if.sv gq_mreq_if.sv gq_job_if.sv gq_meas_if.sv gq_evt_if.sv gq_match_pkg.sv gq_ram_1r1w.sv gq_fifo.sv gq_match_arb.sv gq_match_cam.sv gq_match_age.sv gq_match_out.sv gq_match.sv gq_match_fv.sv
cutpoint gq_match_fv/u_dut.u_data.rd_data
cutpoint gq_match_fv/u_dut.u_rx_load.rd_data
cutpoint gq_match_fv/u_dut.u_tx_load.rd_data
cutpoint gq_match_fv/u_dut.u_key_copy.rd_data
cutpoint gq_match_fv/w:u_dut.u_cam.*
cutpoint gq_match_fv/w:u_dut.u_age.*
hierarchy -top gq_match_fv
opt_clean

[files]
rtl/pkg/gq_pkg.sv
rtl/if/gq_cfg_if.sv
rtl/if/gq_mreq_if.sv
rtl/if/gq_job_if.sv
rtl/if/gq_meas_if.sv
rtl/if/gq_evt_if.sv
rtl/match/gq_match_pkg.sv
rtl/common/gq_ram_1r1w.sv
rtl/common/gq_fifo.sv
rtl/match/gq_match_arb.sv
rtl/match/gq_match_cam.sv
rtl/match/gq_match_age.sv
rtl/match/gq_match_out.sv
rtl/match/gq_match.sv
formal/gq_match_fv.sv
