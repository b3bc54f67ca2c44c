dv/tb/gq_cover.sv
