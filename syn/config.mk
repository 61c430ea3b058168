# Layout of the whole adapter in the stock flow for asap7, from the synthesized netlist
export PLATFORM = asap7
export DESIGN_NAME = ptm_adapter
export DESIGN_NICKNAME = ptm_adapter
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# the retry banks: eight 64 x 256 macros. The platform gives the macro one typical view
# (tt_1.0_25.0, fixed 50 ps setup and hold), so both corners time it with that view.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The core is sized so that it is at most 75 % full after repair and an engineering change
# still finds room in the rows (make pnr reports the figure).
export CORE_UTILIZATION = 70

# Hold repair aims 15 ps past zero, because the wires after detailed routing take back a few
# picoseconds, and the register-to-macro paths have least to give: the macro's one view
# holds its inputs for a fixed 50 ps at BC as well.
export HOLD_SLACK_MARGIN = 15

# The ports are timed from the tree once it is built (port_delays.tcl). The flow's repair
# after the tree runs ahead of that hook and would pad every input against an ideal
# neighbour, so it is left out, and the repair after global routing does its work.
export PRE_CTS_TCL = $(DESIGN_DIR)/time_reset.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/port_delays.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# per-corner paths and the routing state for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff_report.tcl
