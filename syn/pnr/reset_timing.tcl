# Put the reset input back under timing once placement has buffered it.
unset_path_exceptions -from [get_ports rst_n]
