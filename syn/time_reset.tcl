# Before the clock tree: the reset net is buffered now, so its half cycle is timed from here on
# (constraints.sdc says why it waited), and repairs choose among all buffers
unset_path_exceptions -from [get_ports rst_n]
set_opt_config -disable_buffer_pruning 1
