# times in ps, loads in fF, as in the ASAP7 libraries

# the preamble unit alone, with the port budgets of the top level on its own ports
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]

set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

# the reset release is timed as at the top level
set inputs [get_ports {rst_ni valid_i polar_i* dphi_i* sb_i* cut_i}]
set_input_delay -clock clk -max $port_delay_max $inputs
set_input_delay -clock clk -min $port_delay_min $inputs

set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
