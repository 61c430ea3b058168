# Layout of the whole PCIe-to-AXI bridge in the stock flow for asap7, from the synthesized netlist
export PLATFORM = asap7
export DESIGN_NAME = ptm_axi_bridge
export DESIGN_NICKNAME = ptm_axi_bridge
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# the four buffers: ten 64 x 256 macros. The platform gives the macro one typical view
# (tt_1.0_25.0, fixed 50 ps setup and hold), so both corners time it with that view.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 60
export HOLD_SLACK_MARGIN = 5

# ports timed from the clock tree, as in the adapter's layout
export PRE_CTS_TCL = $(DESIGN_DIR)/../time_reset.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/../port_delays.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# per-corner paths and the routing state for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/../signoff_report.tcl
