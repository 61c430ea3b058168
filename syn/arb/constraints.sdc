# Two-stack arbiter timing constraints, ASAP7 (time unit ps)
set clock_period 2780
set io_max 556
set io_min 50
set setup_uncertainty 60
set hold_uncertainty 20

create_clock -name clk -period $clock_period [get_ports clk]

# The stacks and the adapter run from this clock through trees of their own, so their data
# leaves, and is sampled, one insertion delay after the clock pin. The port delays count
# from a virtual clock for those blocks, ideal like clk until the clock tree is built. From
# the tree on, the layout counts them from the clock's arrival at one of the arbiter's
# registers (syn/port_delays.tcl), which gives the insertion delay at each corner.
create_clock -name port_clk -period $clock_period

# Setup keeps 60 ps for jitter and margin. Hold compares an edge with itself, so jitter
# drops out and 20 ps is left for variation of the tree within a corner.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk port_clk}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk port_clk}]

# Port environment: each input is driven by a neighbour's flop through a BUFx2, and each
# output sees about 4 fF (a neighbour's input buffer and some 20 um of wire).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 4 [all_outputs]

# data ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock port_clk $data_inputs
set_input_delay -min $io_min -clock port_clk $data_inputs
set_output_delay -max $io_max -clock port_clk [all_outputs]
set_output_delay -min $io_min -clock port_clk [all_outputs]

# The reset gets half a cycle, because it fans out to every register of the arbiter.
set_input_delay -max [expr {$clock_period / 2}] -clock port_clk [get_ports rst_n]
set_input_delay -min $io_min -clock port_clk [get_ports rst_n]

# Exception: before placement the reset is one unbuffered net to every register, so
# synthesis, the floorplan and placement time the data ports only. The layout lifts it
# before the clock tree step (syn/time_reset.tcl), once placement has buffered the net.
set_false_path -from [get_ports rst_n] -comment "reset unbuffered before placement"
