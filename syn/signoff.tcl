# Grassquit-PTP sign-off figures after routing

set rpt [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count signal nets without wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $rpt "nets $nets unrouted $unrouted"

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # Take the worst path of every group, then every failing endpoint
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set tns 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr failing
      }
    }
    if {$worst eq ""} {
      puts $rpt "$corner $check no paths"
    } else {
      puts $rpt [format "%s %s wns %.1f tns %.1f failing %d" $corner $check $worst $tns $failing]
    }
  }
}
close $rpt
puts "signoff: nets and slack per corner in $::env(REPORTS_DIR)/6_signoff.rpt"
