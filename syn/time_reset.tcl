# Before the clock tree: the reset net is buffered now, so its half cycle is timed from here on
# (constraints.sdc says why it waited)
unset_path_exceptions -from [get_ports rst_n]
