create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# Port delays count from the clock at a flop of the unit, not at the clock
# port, because the driving or receiving unit has a clock tree too. Counted
# from the port, every input would need a hold buffer as long as the
# insertion delay of the unit.
set clock_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Budget of the given ports, by direction
proc ldsp_ports {ports input_max input_min output_max output_min} {
  set in {}
  set out {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend in $port
    } elseif {[get_property $port direction] eq "output"} {
      lappend out $port
    }
  }
  set reference [list -clock clk -reference_pin $::clock_reference]
  if {[llength $in] > 0} {
    set_input_delay {*}$reference -max $input_max $in
    set_input_delay {*}$reference -min $input_min $in
  }
  if {[llength $out] > 0} {
    set_output_delay {*}$reference -max $output_max $out
    set_output_delay {*}$reference -min $output_min $out
  }
}

# ORDINARY PORTS
# An output to another unit must leave by 5.0 ns and an input from another unit
# is taken to arrive at 5.5 ns, which leaves 0.5 ns for the wire between units.
# An output never changes before the clock, and an input is taken to change
# 0.1 ns after it at the earliest, the clock-to-output of a flop at the fast
# corner. A receiving unit therefore repairs its own hold from 0.1 ns.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
ldsp_ports [concat $inputs [all_outputs]] 5.5 0.1 10.625 0.0

# RESET
# The core reset leaves a flop of the reset synchronizer, so the ordinary
# input budget above times its recovery and removal in every unit. The port
# reset of the AXI slave and the reset of the APB slave follow the rst_n pin
# through one gate and take the budget of the core port.
if {[llength [get_ports -quiet psel]]} {
  ldsp_ports [get_ports rst_n] 6.25 0.5 6.25 0.5
}

# CORE PORTS
# A unit port that is also a port of the core keeps the budget of the core SDC.
# The scrubber and injection units take the APB write data (apb_wdata) straight
# from pwdata.
ldsp_ports [get_ports -quiet {s_axi_* port_rst_n psel penable pwrite paddr pwdata prdata pready \
  pslverr apb_wdata}] 6.25 0.5 6.25 0.5

# LATE PATHS BETWEEN UNITS
# An output on such a path must leave by the given time and its input arrives
# 0.5 ns later. The ports are found by name and direction, so every unit on a
# path times its own share and units without these ports are not affected.
proc ldsp_path_ports {names leave} {
  ldsp_ports [get_ports -quiet $names] [expr {$leave + 0.5}] 0.1 [expr {15.625 - $leave}] 0.0
}

# The R operands start at the register indices of decode, pass through issue
# to the scalar file, and come back to issue for the bypass. The index leaves
# decode and issue from flops and wires by 1.0 ns and 2.0 ns, the file gets
# 3.0 ns for its 32-word read mux, and the bypass 1.5 ns.
ldsp_path_ports {dec_srd_idx_r} 1.0
ldsp_path_ports {srf_raddr} 2.0
ldsp_path_ports {srf_rdata srf_rce srf_rue srf_rsyn} 5.5
ldsp_path_ports {iss_sop_r} 7.5

# The taken decision in R goes on to the program TCM address. The scalar unit
# gets 2.0 ns for the compare and the taken select, fetch 1.0 ns for the
# target against sequential line select, and the program TCM 3.3 ns for its
# bank select and the macro address fan-out, because its redirect grant is a
# flop and the macro address setup is negative. A loop setup redirects fetch
# like a taken branch, so its flag and count take the same budget.
ldsp_path_ports {sc_redirect_r sc_loop_set_r sc_loop_cnt_r sc_taken_r sc_target_r sc_target_row_r} 10.0
ldsp_path_ports {fe_line_f1 fe_row_f1} 11.5

# The load-store address, bank set and overlap formed in R from the same
# operands end at the grant flops of the data TCM. The load-store unit gets
# 3.0 ns for the address adder, word span, bank set and the overlap compare
# over the store buffer, which run in parallel. The data TCM gets 3.8 ns for
# the bank priority and the whole-access grant.
ldsp_path_ports {ls_core_*_r} 11.0

# The core grant itself is registered in the hold copies of the load-store
# unit, so the decision goes back there in the same cycle. The data TCM gets
# 2.0 ns from the bank set to the decision, and the load-store unit 1.3 ns for
# the hold select and the fan-out to its six voted copies.
ldsp_path_ports {dt_core_win_r} 13.5

# Read data of the TCM macros goes to fetch and to the load-store unit in the
# cycle of the read, which only capture it or run the SECDED detection on it.
# It leaves by 9.0 ns, after a clock-to-data of about 7.5 ns and the bank select.
ldsp_path_ports {pt_line0_f2 pt_line1_f2 dt_rdata_e2} 9.0

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]
