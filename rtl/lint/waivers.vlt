`verilator_config

// Package constants serve several units, and some are read only by the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gq_pkg.sv"

// Interface bundles carry whole records, and each consumer reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The last macro tile of a RAM is padded to 64 bits, and its read data above WIDTH is left unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gq_ram_1r1w.sv" -match "*'rd_wide'*"
