read_sdc [file join [file dirname [info script]] ldsp_unit.sdc]

# Nets are unplaced, so a wire-load model would charge a large net tens of
# nanoseconds for wire that placement will buffer. The zero model is used and
# large nets are buffered by gain, which works without placement, so the
# figures count gates only.
set_wire_load_model -name Zero
repair_design -pre_placement -buffer_gain 4.0

# PATH GROUPS
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set flop_starts [all_registers -clock_pins]
set flop_ends [all_registers -data_pins]
set outputs [all_outputs]
set groups {}
if {[llength $inputs] && [llength $flop_ends]} {
  lappend groups input-to-flop [list -from $inputs -to $flop_ends]
}
if {[llength $flop_starts] && [llength $flop_ends]} {
  lappend groups flop-to-flop [list -from $flop_starts -to $flop_ends]
}
if {[llength $flop_starts] && [llength $outputs]} {
  lappend groups flop-to-output [list -from $flop_starts -to $outputs]
}
if {[llength $inputs] && [llength $outputs]} {
  lappend groups input-to-output [list -from $inputs -to $outputs]
}
if {[llength [get_ports -quiet rst_n]] && [llength $flop_ends]} {
  lappend groups reset [list -from [get_ports rst_n] -to $flop_ends]
}

# Start point, end point and the number of cells between them. A path from a
# flop or macro starts at its output pin, which is not counted.
# Yosys gives flops no useful names, so a flop is shown by the net on its
# output. Buffering may rename that net, and the name is then looked up behind
# the buffers.
proc anonymous {name} {
  return [regexp {^(_[0-9]+_|net[0-9]+)$} $name]
}

proc output_net_name {cell depth} {
  foreach output [get_pins -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $output]
    if {![llength $net]} {
      continue
    }
    if {![anonymous [get_full_name $net]]} {
      return [get_full_name $net]
    }
    if {$depth == 0} {
      continue
    }
    foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set next [get_cells -of_objects $load]
      if {[string match sg13g2_buf* [get_property [get_property $next liberty_cell] name]]} {
        set name [output_net_name $next [expr {$depth - 1}]]
        if {$name ne ""} {
          return $name
        }
      }
    }
  }
  return ""
}

proc pin_label {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  set cell [get_cells -of_objects $pin]
  set name [get_full_name $cell]
  if {[anonymous $name]} {
    set net_name [output_net_name $cell 3]
    if {$net_name ne ""} {
      set name $net_name
    }
  }
  return "$name:[get_property $pin lib_pin_name]"
}

proc path_summary {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  set first [lindex $pins 0]
  set start ""
  if {[get_property $first is_port] && [get_full_name $first] ne "clk"} {
    set start [get_full_name $first]
  }
  set cells {}
  foreach pin $pins {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      lappend cells $pin
    }
  }
  if {$start eq ""} {
    set start [pin_label [lindex $cells 0]]
    set cells [lrange $cells 1 end]
  }
  return [list $start [pin_label [$path_end pin]] [llength $cells]]
}

proc ns {seconds} {
  return [format %.2f [expr {$seconds * 1e9}]]
}

# REPORT
set summary [open $out/summary.txt w]
puts $summary "$module, slow corner (1.08 V, 125 C), 15.625 ns, syn/ldsp_unit.sdc"
puts $summary "No wire-load model (Zero) and no placement, so net delays are zero."
puts $summary "Large nets are buffered by gain (repair_design -pre_placement -buffer_gain 4)\
  and the buffers count in the depth."
puts $summary "Worst setup slack [format %.2f [worst_slack -max]] ns,\
  total [format %.2f [total_negative_slack -max]] ns,\
  failing endpoints [sta::endpoint_violation_count max]"
puts $summary "Cells [llength [get_cells *]], [format %.0f [expr {[rsz::design_area] * 1e12}]] um2 after buffering"
puts $summary ""
puts $summary [format "%-16s %8s %8s %6s  %s" group slack arrival depth "start -> end"]
file delete $out/paths.txt

# One line of the summary for the worst of the path ends, 0 when there is none
proc summary_line {summary name ends} {
  if {[llength $ends] == 0} {
    puts $summary [format "%-16s %8s" $name "no path"]
    return 0
  }
  set path_end [lindex $ends 0]
  lassign [path_summary $path_end] start end depth
  puts $summary [format "%-16s %8s %8s %6d  %s -> %s" $name [ns [$path_end slack]] \
    [ns [$path_end data_arrival_time]] $depth $start $end]
  return 1
}

foreach {name range} $groups {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 {*}$range]
  if {![summary_line $summary $name $ends]} {
    continue
  }
  set paths [open $out/paths.txt a]
  puts $paths "=== $name"
  close $paths
  report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 3 {*}$range >> $out/paths.txt
}

# RESET ASSERTION
# The reset asserts at an edge, and every macro input that it changes must
# settle before the next edge. The APB slave is reset from the rst_n pin
# through one gate, two edges ahead of the units it writes, so its outputs fall
# within the cycle in which rst_n falls and must reach those units by their
# input budget. Paths through the clear pins of the flops are searched for
# these lines alone, because a flop held in reset ignores its D and would only
# add false paths to the groups above.
proc reset_line {summary name delay ends_at} {
  summary_line $summary $name [find_timing_paths -path_delay $delay -group_path_count 1 \
    -endpoint_path_count 1 -from [get_ports rst_n] -to $ends_at]
}

set macro_inputs {}
foreach pattern {A_MEN A_WEN A_REN A_ADDR* A_DIN* A_BM*} {
  lappend macro_inputs {*}[get_pins -quiet -hierarchical */$pattern]
}
set ::sta_preset_clear_arcs_enabled 1
if {[llength $macro_inputs] && [llength [get_ports -quiet rst_n]]} {
  reset_line $summary reset-setup max $macro_inputs
  reset_line $summary reset-hold min $macro_inputs
}
if {[llength [get_ports -quiet psel]] && [llength [get_ports -quiet rst_n]] && [llength $outputs]} {
  reset_line $summary reset-output max $outputs
}
set ::sta_preset_clear_arcs_enabled 0
close $summary
