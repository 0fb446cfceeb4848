# Routed nets and setup and hold of every corner, on the extracted final design
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set sta_recovery_removal_checks_enabled 1

# ROUTING
set signal 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "signal nets $signal"
puts $report "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "  unrouted $name"
}

# TIMING PER CORNER
# Slacks come in seconds. Recovery and removal count as setup and hold. The
# path ends of one search are gone after the next, so each is read at once.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set total 0.0
    set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
    set failing [llength $ends]
    foreach path_end $ends {
      set total [expr {$total + [$path_end slack] * 1e9}]
    }
    if {$failing == 0} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
        -endpoint_path_count 1 -sort_by_slack]
    }
    if {[llength $ends] == 0} {
      puts $report "$corner $check no path"
      continue
    }
    set worst [lindex $ends 0]
    puts $report [format "%s %s worst %.3f total %.3f failing %d end %s" $corner $check \
      [expr {[$worst slack] * 1e9}] $total $failing [get_full_name [$worst pin]]]
  }
}

# RESET ASSERTION AT THE MACROS
# The core reset asserts at a clock edge, and every macro input that it
# changes must settle before the next edge. Paths through the clear pins are
# searched for these lines alone, because a flop held in reset ignores its D.
set macro_inputs {}
foreach pattern {A_MEN A_WEN A_REN A_ADDR* A_DIN* A_BM*} {
  lappend macro_inputs {*}[get_pins -quiet -hierarchical */$pattern]
}
set ::sta_preset_clear_arcs_enabled 1
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends {}
    if {[llength $macro_inputs]} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
        -endpoint_path_count 1 -through [get_pins -hierarchical */RESET_B] -to $macro_inputs]
    }
    if {[llength $ends] == 0} {
      puts $report "$corner reset $check no path"
      continue
    }
    set worst [lindex $ends 0]
    puts $report [format "%s reset %s worst %.3f end %s" $corner $check \
      [expr {[$worst slack] * 1e9}] [get_full_name [$worst pin]]]
  }
}
set ::sta_preset_clear_arcs_enabled 0
close $report
