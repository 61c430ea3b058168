`verilator_config
// The replay flag on the transmit beat interface is read by the retry unit's own testbench and
// proof harness; the RDI transmit unit treats replayed and new flits alike.
lint_off -rule UNUSEDSIGNAL -file "*ptm_txbeat_if.sv" -match "*replay*"
// The arbiter takes only the link states, BEAT_W and CNT_W from the adapter's package, and its
// register field positions in ptm_arb_pkg are for software and the testbench; the units use the
// row struct.
lint_off -rule UNUSEDPARAM -file "*ptm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*ptm_arb_pkg.sv" -match "*MAP_*"
