create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# ORDINARY PORTS
# An output to another unit must leave by 5.0 ns and an input from another unit
# is taken to arrive at 5.5 ns, which leaves 0.5 ns for the wire between units.
# Any boundary signal may change from 0.2 ns after the clock, so a receiving
# unit keeps its own hold margin from there and a driver never changes earlier.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 5.5 $inputs
set_input_delay -clock clk -min 0.2 $inputs
set_output_delay -clock clk -max 10.625 [all_outputs]
set_output_delay -clock clk -min -0.2 [all_outputs]

# Budget of the listed ports that this unit has
proc ldsp_ports {names input_max input_min output_max output_min} {
  set in [get_ports -quiet -filter "direction == input" $names]
  set out [get_ports -quiet -filter "direction == output" $names]
  if {[llength $in] > 0} {
    set_input_delay -clock clk -max $input_max $in
    set_input_delay -clock clk -min $input_min $in
  }
  if {[llength $out] > 0} {
    set_output_delay -clock clk -max $output_max $out
    set_output_delay -clock clk -min $output_min $out
  }
}

# CORE PORTS
# A unit port that is also a port of the core keeps the budget of the core SDC.
ldsp_ports {s_axi_* psel penable pwrite paddr pwdata prdata pready pslverr} 6.0 0.5 6.0 0.5

# LATE PATHS BETWEEN UNITS
# A late output must leave by the given time and its input arrives 0.5 ns
# later. The ports are found by name and direction, so every unit on a path
# times its own share and units without these ports are not affected.
proc ldsp_late_ports {names leave} {
  ldsp_ports $names [expr {$leave + 0.5}] 0.2 [expr {15.625 - $leave}] -0.2
}

# The taken decision in R crosses scalar, fetch and the program TCM. The scalar
# unit gets 9.5 ns for register read, bypass and compare. Fetch gets 1.5 ns
# for the target against sequential line select. The program TCM gets 3.3 ns
# for its bank select and the macro address fan-out, because its redirect
# grant is a flop and the macro address setup is negative.
ldsp_late_ports {sc_redirect_r sc_taken_r sc_target_r sc_target_row_r} 9.5
ldsp_late_ports {fe_line_f1 fe_row_f1} 11.5

# The load-store address, bank set and overlap formed in R end at the grant
# flops of the data TCM. The load-store unit gets 10.5 ns for the address
# adder, word span, bank set and the overlap compare over the store buffer,
# which run in parallel. The data TCM gets 4.1 ns for the bank priority and
# the whole-access grant.
ldsp_late_ports {ls_core_*_r} 10.5

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]
