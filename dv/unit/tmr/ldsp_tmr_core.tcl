yosys -import

# CORE NETLIST
read_liberty -lib $::env(STDCELL_LIB)
read_verilog -lib $::env(ROOT)/syn/ldsp_macros_bb.v
read_verilog $::env(NETLIST)
hierarchy -top ldsp_core
flatten
set flops {t:sg13g2_*df*}

# TABLE
set rows {}
set table [open $::env(TABLE)]
foreach line [split [read $table] "\n"] {
  set line [string trim [regsub {#.*} $line {}]]
  if {$line ne ""} {
    lappend rows $line
  }
}
close $table
if {[llength $rows] == 0} {
  error "no registers in $::env(TABLE)"
}

# THREE FLOPS PER BIT AND A VOTER
# Selections are counted rather than asserted, so every row is reported before
# the check fails. Brackets of generate blocks are escaped, because select
# reads them as a pattern.
proc count {args} {
  return [lindex [tee -q -s result.string select -count {*}$args] 0]
}

set missing {}
foreach row $rows {
  lassign $row instance width
  set name [string map {[ \\[ ] \\]} $instance]
  set good 1
  foreach copy {copy0_q copy1_q copy2_q} {
    if {[count w:$name.$copy %ci1:+\[Q\] {*}$flops %i] != $width} {
      set good 0
    }
    if {[count w:$name.$copy %co1 {*}$flops %d c:* %i] < $width} {
      set good 0
    }
  }
  if {[count w:$name.copy* %ci1:+\[Q\] {*}$flops %i] != 3 * $width} {
    set good 0
  }
  if {$good} {
    yosys log "voted $instance $width"
  } else {
    yosys log "missing or merged $instance $width"
    lappend missing $instance
  }
}
if {[llength $missing]} {
  error "[llength $missing] of [llength $rows] registers fail: $missing"
}
