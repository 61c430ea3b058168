`verilator_config
// The replay flag on the transmit beat interface is read by the retry unit's own testbench and
// proof harness; the RDI transmit unit treats replayed and new flits alike.
lint_off -rule UNUSEDSIGNAL -file "*ptm_txbeat_if.sv" -match "*replay*"
// The arbiter takes only the link states, BEAT_W and CNT_W from the adapter's package, and its
// register field positions in ptm_arb_pkg are for software and the testbench; the units use the
// row struct.
lint_off -rule UNUSEDPARAM -file "*ptm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*ptm_arb_pkg.sv" -match "*MAP_*"
// Outbound reads treat an exclusive AR as an ordinary read, so arlock is never looked at.
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ob_read.sv" -match "*s_axi_arlock*"
// Inbound reads use one AXI ID and count R beats from arlen, so rid and rlast are not looked at.
// The NP queue and the reader FIFO are bounded by NPH credits and jobs, and the Cpl queue by its
// full flag, so their other fill outputs are left open.
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_read.sv" -match "*m_axi_rid*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_read.sv" -match "*m_axi_rlast*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_read.sv" -match "*_full'*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_read.sv" -match "*_level'*"
// The NP queues decide their ordering inside the wait FIFO, so the head entry's own count is read
// only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ob_read.sv" -match "*np_p_count*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_read.sv" -match "*np_head_seq*"
// Completion receive bounds its AR queue by the full flag alone, and its R walk finds lines from
// the beat addresses, so the descriptor's line count is not read there. The R issue and the fill
// starting point are read only by its bound checker.
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_cpl_rd.sv" -match "*queue_level*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_cpl_rd.sv" -match "*queue_head*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_cpl_rx.sv" -match "*'issue*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_cpl_rx.sv" -match "*fill_accepted*"
// Inbound writes use one AXI ID and count SLVERR and DECERR alike, so bid and bresp bit 0 are not
// looked at. Credits bound the record queue, and the job and W beat queues are bounded by their
// full flag and by the room check, so their other fill outputs are read only by the checker.
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*m_axi_bid*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*m_axi_bresp*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*record_full*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*record_level*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*job_level*"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_ib_write.sv" -match "*w_full*"
// The bridge's package holds the header, response and register codes for software and the
// testbench as well as for the units, and its field accessors take whole headers.
lint_off -rule UNUSEDPARAM -file "*ptm_axb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*ptm_axb_pkg.sv" -match "*hdr*"
// abort is a plain signal name here, not a call into the C++ library.
lint_off -rule SYMRSVDWORD -file "*ptm_axb_rxw_if.sv" -match "*abort*"
