# Time the reset from clock tree synthesis on, as the constraints say
unset_path_exceptions -from [get_ports i_rst_n]
