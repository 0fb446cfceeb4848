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
# Brackets of generate blocks are escaped, because select reads them as a pattern.
set missing {}
foreach row $rows {
  lassign $row instance width
  set name [string map {[ \\[ ] \\]} $instance]
  set checks {}
  foreach copy {copy0_q copy1_q copy2_q} {
    lappend checks "-assert-count $width w:$name.$copy %ci1:+\\\[Q\\\] $flops %i"
    lappend checks "-assert-min $width w:$name.$copy %co1 $flops %d c:* %i"
  }
  lappend checks "-assert-count [expr {3 * $width}] w:$name.copy* %ci1:+\\\[Q\\\] $flops %i"
  set good 1
  foreach check $checks {
    if {[catch {select {*}$check}]} {
      set good 0
    }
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
