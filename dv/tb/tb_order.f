dv/tb/gq_tb_ifs.sv
dv/tb/gq_tb_pkg.sv
dv/tb/gq_time_model.sv
dv/tb/gq_time_env.sv
dv/tb/gq_servo_model.sv
dv/tb/gq_time_tests.sv
dv/tb/gq_frame_pkg.sv
dv/tb/gq_gm_model.sv
dv/tb/gq_lock_tests.sv
dv/tb/gq_port_model.sv
dv/tb/gq_frame_scoreboard.sv
dv/tb/gq_frame_tests.sv
dv/tb/gq_top_tests.sv
dv/tb/gq_frame_top_tests.sv
dv/tb/gq_servo_top_tests.sv
dv/tb/gq_regs_top_tests.sv
