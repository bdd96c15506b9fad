# CLOCK
# ASAP7 libraries time in picoseconds.
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT BUDGETS
# Neighbouring logic is assumed to use 40 percent of the cycle on each side.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min -20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# The reset input only feeds the asynchronous clear of the reset synchronizer,
# so it has no timing relation to clk at the port.
set_input_delay -clock clk -max $input_delay_max [get_ports rst_n]
set_input_delay -clock clk -min $input_delay_min [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
