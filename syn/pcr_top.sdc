# times in ps, loads in fF, as in the ASAP7 libraries

# clock, 600 MHz
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]

# port budgets, a fifth of the period outside the block
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

# data and APB inputs
set data_inputs [get_ports {s_tvalid_i s_tdata_i* psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs

# The reset is released synchronously by the integrator, so its release is timed
# as a recovery check with the same budget as the data inputs.
set_input_delay -clock clk -max $port_delay_max [get_ports rst_ni]
set_input_delay -clock clk -min $port_delay_min [get_ports rst_ni]

# outputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# drive and load at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports {s_tvalid_i s_tdata_i* psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i* rst_ni}]
set_load 2.0 [all_outputs]
