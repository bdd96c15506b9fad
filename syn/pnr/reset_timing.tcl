# Time the reset input from the clock tree on, once placement has buffered it.
unset_path_exceptions -from [get_ports rst_n]
