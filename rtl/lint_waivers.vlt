`verilator_config
// The replay flag on the transmit beat interface is read by the retry unit's own testbench and
// proof harness; the RDI transmit unit treats replayed and new flits alike.
lint_off -rule UNUSEDSIGNAL -file "*ptm_txbeat_if.sv" -match "*replay*"
