# Patmos-D2D timing constraints, ASAP7 (time unit ps)
set clock_period 2780
set io_max 556
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# every data port carries separate maximum and minimum delays
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset gets half a cycle, because it reaches every register.
set_input_delay -max [expr {$clock_period / 2}] -clock clk [get_ports rst_n]
set_input_delay -min $io_min -clock clk [get_ports rst_n]

# Exception: before placement the reset is one unbuffered net to all 25,000 registers, so
# synthesis, the floorplan and placement time the data ports only. The layout flow lifts
# this exception before the clock tree step (syn/time_reset.tcl), once the net is buffered.
set_false_path -from [get_ports rst_n] -comment "reset unbuffered before placement"
