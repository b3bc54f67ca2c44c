# Grassquit-PTP timing of the synthesized netlist

set netlist $::env(GQ_NETLIST)
set sdc $::env(GQ_SDC)
set out $::env(GQ_REPORT_DIR)
set units {tod rx tx match fup servo regs}

# Structures that the timing rules name, by capturing instances
set focus {
  tod_counter   {u_tod.u_local.* u_tod.u_master.u_counter.*}
  tod_step      {u_tod.u_master.u_step.*}
  capture       {u_rx.u_capture.* u_tx.u_event.u_capture.*}
  parse         {u_rx.u_parse.* u_tx.u_parse.*}
  match_cam     {u_match.u_cam.*}
  tx_rewrite    {u_tx.u_rewrite.*}
  tx_pipe       {u_tx.u_pipe.*}
  servo_mul     {u_servo.u_mac.u_mul.*}
}
file mkdir $out

# Read both corners
define_corners WC BC
foreach lib $::env(GQ_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(GQ_BC_LIBS) {
  read_liberty -corner BC $lib
}
puts "timing: reading $netlist"
read_verilog $netlist
link_design gq_ptp_top
read_sdc $sdc

# Group paths by the unit of the endpoint
# Mapped gates lose their hierarchy names, flops and macros keep them, so a
# path belongs to the unit that captures it. Paths into output ports form
# their own group.
foreach unit $units {
  set cells [get_cells -quiet "u_${unit}.*"]
  puts "timing: group $unit ends at [llength $cells] cells"
  group_path -name $unit -to $cells
}
group_path -name io -to [all_outputs]

# Group the flops that yosys renamed when it recoded state machines
set unnamed {}
foreach cell [all_registers -cells] {
  if {[string match _* [get_full_name $cell]]} {
    lappend unnamed $cell
  }
}
puts "timing: group unnamed ends at [llength $unnamed] cells"
if {[llength $unnamed] > 0} {
  group_path -name unnamed -to $unnamed
}
check_setup -verbose > $out/check_setup.rpt

# Report each corner
foreach corner {WC BC} {
  set tag [string tolower $corner]
  puts "timing: reporting $corner"
  report_checks -path_delay max -scenes $corner -group_path_count 1 \
    -format full -fields {fanout} -digits 1 > $out/${tag}_setup_worst.rpt
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -endpoint_path_count 1 -format end -digits 1 > $out/${tag}_setup_ends.rpt
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -endpoint_path_count 1 -format full -digits 1 > $out/${tag}_setup_paths.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 1 \
    -format full -digits 1 > $out/${tag}_hold_worst.rpt
  report_check_types -scenes $corner -violators -max_delay -min_delay \
    -format end > $out/${tag}_violators.rpt

  # Report the worst path into each named structure
  set rpt [open $out/${tag}_focus.rpt w]
  close $rpt
  foreach {name patterns} $focus {
    set cells {}
    foreach pattern $patterns {
      set cells [concat $cells [get_cells -quiet $pattern]]
    }
    set f [open $out/${tag}_focus.rpt a]
    puts $f "Focus: $name"
    close $f
    report_checks -path_delay max -scenes $corner -to $cells -group_path_count 1 \
      -format full -digits 1 >> $out/${tag}_focus.rpt
  }

  # Report the worst path out of the RAM macros
  set f [open $out/${tag}_focus.rpt a]
  puts $f "Focus: ram_read"
  close $f
  report_checks -path_delay max -scenes $corner -from [get_cells -quiet *.u_macro] \
    -group_path_count 1 -format full -digits 1 >> $out/${tag}_focus.rpt
}

# Count the endpoints of each group with less than a fifth of the period left
set margin [expr {0.2 * [get_property [get_clocks clk] period]}]
set f [open $out/wc_margin.rpt w]
foreach group [concat $units io unnamed] {
  set paths [find_timing_paths -path_delay max -scenes WC -path_group $group \
    -slack_max $margin -group_path_count 1000000 -endpoint_path_count 1]
  puts $f "$group [llength $paths]"
}
close $f

report_tns -max > $out/tns.rpt
report_worst_slack -max >> $out/tns.rpt
report_worst_slack -min >> $out/tns.rpt
puts "timing: reports in $out"
