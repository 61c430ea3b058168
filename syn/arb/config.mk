# Layout of the whole two-stack arbiter in the stock flow for asap7, from the synthesized netlist
export PLATFORM = asap7
export DESIGN_NAME = ptm_stack_arb
export DESIGN_NICKNAME = ptm_stack_arb
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# both corners timed, standard cells only
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# The core is sized so that it is at most 75 % full after repair and an engineering change
# still finds room in the rows (make pnr BLOCK=arb reports the figure). Repair adds about a
# tenth to the arbiter's cell area, so the setting is lower than the adapter's.
export CORE_UTILIZATION = 65

# The arbiter has 6,358 pins, six 1,024-bit buses among them. At every second track, as the
# flow places them by default, a die of this utilization has room for about 4,500, so the
# pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The ports are timed from the tree once it is built, as in the adapter's layout. The flow's
# repair after the tree runs ahead of that hook, so it is left out, and the repair after
# global routing does its work.
export PRE_CTS_TCL = $(DESIGN_DIR)/../time_reset.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/../port_delays.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# per-corner paths and the routing state for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/../signoff_report.tcl
