# After the clock tree: the port delays move from the ideal port clock onto the tree.
# They count from the clock's arrival at one register, which the timer finds at each corner,
# and not from a latency on port_clk, which would be one figure for both: the tree is some
# 100 to 160 ps faster at BC, so either the inputs would miss hold at WC or the outputs at BC.

# reference: the register clock pin at the median insertion delay of the slow corner
set arrivals {}
foreach pin [all_registers -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] [get_full_name $pin]]
}
set arrivals [lsort -real -index 0 $arrivals]
lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] reference_latency reference_name
set reference_pin [get_pins $reference_name]
puts [format "Port delays count from %s, %.1f ps into the tree at WC and %.1f ps at BC" \
  $reference_name $reference_latency [get_property $reference_pin arrival_min_rise]]

# Every port delay on port_clk is read back as the timer holds it and set again from the
# reference, so the figures stay in constraints.sdc alone.
set constraints [file join $::env(OBJECTS_DIR) port_delays_before_tree.sdc]
write_sdc -no_timestamp $constraints
unset_input_delay -clock port_clk [all_inputs]
unset_output_delay -clock port_clk [all_outputs]
set moved 0
set file [open $constraints]
while {[gets $file line] >= 0} {
  if {[regexp {^(set_(?:input|output)_delay) (\S+) -clock \[get_clocks \{port_clk\}\] (.*)$} $line \
      -> command delay rest]} {
    eval "$command $delay -clock clk -reference_pin \$reference_pin $rest"
    incr moved
  }
}
close $file

# a minimum and a maximum on every port but the clock
set expected [expr {2 * ([llength [all_inputs]] - 1 + [llength [all_outputs]])}]
if {$moved != $expected} {
  error "port_delays.tcl: moved $moved port delays onto the tree, expected $expected"
}
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk -scenes $corner
}
