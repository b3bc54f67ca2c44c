# Grassquit-PTP timing constraints (ASAP7, ps)

# Clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set in_max [expr {0.3 * $clk_period}]
set in_min 20
set out_max [expr {0.3 * $clk_period}]
set out_min -10

# Inputs and outputs
# The neighbours (MAC, switch, chip time bus, APB master, and for a unit block
# the other units) launch from and capture into their own flops on clk. Each
# side gets 30 % of the period for its clock-to-output and wire, 20 ps at
# least on the way in, and an external hold time of 10 ps on the way out.
# Those flops hang on the same clock tree, so every port delay is referred to
# the clock pin of one of the block's own flops. The pin has no latency while
# the clock is ideal, and after clock tree synthesis the port delays move with
# the tree instead of charging its whole insertion delay to hold on the inputs
# and to setup on the outputs.
set reference [lindex [get_pins -of_objects [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0] \
                         -filter "name == CLK"] 0]
set inputs [all_inputs -no_clocks]
set_input_delay -max $in_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $in_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $out_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $out_min -clock clk -reference_pin $reference [all_outputs]

# Reset
# rst_n is a synchronous reset that reaches every control flop. In the
# synthesized netlist it is one unbuffered net, so make synth sets
# GQ_RESET_UNBUFFERED and times data pins only. The layout flow times rst_n
# like any other input, because placement builds its buffer tree.
if {[info exists ::env(GQ_RESET_UNBUFFERED)]} {
  set_false_path -from [get_ports rst_n]
}

# 1PPS input
# pps_in is asynchronous and enters through the two-flop synchronizer, so no
# path from it has a defined arrival. Only the top and the time counter block
# have this port.
set pps_port [get_ports -quiet pps_in]
if {[llength $pps_port] > 0} {
  set_false_path -from $pps_port
}
