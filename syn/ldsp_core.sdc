# One 64 MHz clock for the core, AXI and APB
create_clock -name clk -period 15.625 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# Port budgets: the SoC fabric owns 40 % of the period on each side
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 6.0 $inputs
set_input_delay -clock clk -min 0.5 $inputs
set_output_delay -clock clk -max 6.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]

# The reset is released synchronously by the SoC reset controller
set_input_delay -clock clk -max 6.0 [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]

# Interrupt, halt and run lines are asynchronous and enter through ldsp_sync
set_false_path -from [get_ports {irq_i[*] halt_i run_i}]
