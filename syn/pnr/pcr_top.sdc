# times in ps, loads in fF, as in the ASAP7 libraries

# clock, 600 MHz at both corners
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]

# port budgets, a fifth of the period outside the block at most and nothing at least
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

set data_inputs [get_ports {s_tvalid_i s_tdata_i* psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_input_delay -clock clk -max $port_delay_max [get_ports rst_ni]
set_input_delay -clock clk -min $port_delay_min [get_ports rst_ni]
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# The reset reaches every register unbuffered until placement has built its tree, so its
# recovery and removal checks are left out until then. reset_timing.tcl takes this
# exception off before clock tree synthesis, and every later stage times the reset.
set_false_path -from [get_ports rst_ni]
