# Grassquit-PTP timing constraints (ASAP7, ps)

current_design gq_ptp_top

# Clock
set clk_period 1667
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set in_max [expr {0.3 * $clk_period}]
set in_min 20
set out_max [expr {0.3 * $clk_period}]
set out_min -10

# Inputs and outputs
# The neighbours (MAC, switch, chip time bus, APB master) launch from and
# capture into their own flops on clk. Each side gets 30 % of the period for
# its clock-to-output and wire, 20 ps at least on the way in, and an external
# hold time of 10 ps on the way out.
set_input_delay -max $in_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $in_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# Reset
# rst_n is a synchronous reset that reaches every control flop. Before
# placement it is one unbuffered net, so its delay means nothing, and only data
# pins are timed. Time it after placement, once the reset has a buffer tree.
set_false_path -from [get_ports rst_n]

# 1PPS input
# pps_in is asynchronous and enters through the two-flop synchronizer, so no
# path from it has a defined arrival.
set_false_path -from [get_ports pps_in]
