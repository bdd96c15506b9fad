# CLOCK
# ASAP7 libraries time in picoseconds.
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# The neighbouring units are clocked by the same tree, so port delays are
# given against a virtual copy of clk that the layout keeps at the latency of
# this unit's registers. Against the ideal edge every registered input would
# miss hold at the fast corner by the whole tree latency.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_ports}]

# PORT BUDGETS
# Each unit is laid out on its own, with the neighbouring units assumed to use
# 40 percent of the cycle on each side. The reset input of a unit is the
# synchronized reset, so it is timed like any other input.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min -20

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk_ports -max $input_delay_max $inputs
set_input_delay -clock clk_ports -min $input_delay_min $inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]

# RESET BEFORE PLACEMENT
# The reset reaches every register of a unit on one unbuffered net until
# placement buffers it, and timing that net earlier only drives sizing the
# wrong way. The path is cut here for the steps up to detailed placement. The
# layout's hook before the clock tree lifts the cut, and the constraints that
# the clock-tree step writes out, which every later step reads, no longer
# hold it, so recovery and removal are timed from the clock tree to the final
# report.
set_false_path -from [get_ports rst_n]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]
