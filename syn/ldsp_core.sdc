# One 64 MHz clock for the core, AXI and APB
create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# PORT BUDGETS
# The SoC fabric owns 40 % of the period on each side (6.25 ns). The
# minimum delays assume at least one flop-to-flop hop of 0.5 ns outside the
# core.
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 6.25 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 6.25 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# The SoC reset controller releases rst_n synchronously. Its release is timed
# into the reset synchronizer and through the port gating to the outputs, and
# as recovery and removal at the port flops that it clears at once. The core
# reset leaves a flop of ldsp_reset_sync, so recovery and removal at every
# other flop are timed from clk with no constraint of their own.
set_input_delay -clock clk -max 6.25 [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [get_ports rst_n]
set_load 0.02 [all_outputs]

# EXCEPTIONS
# The interrupt, halt and run lines are asynchronous to clk and enter only
# through the two-flop synchronizer ldsp_sync, so no path from them is timed.
set_false_path -from [get_ports {irq_i[*] halt_i run_i}]
