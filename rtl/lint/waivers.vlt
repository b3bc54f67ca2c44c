`verilator_config

// Package constants serve several units, and some are read only by the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gq_pkg.sv"

// Interface bundles carry whole records, and each consumer reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
