# Layout of the whole adapter in the stock flow for asap7, from the synthesized netlist
export PLATFORM = asap7
export DESIGN_NAME = ptm_adapter
export DESIGN_NICKNAME = ptm_adapter
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# the retry banks: eight 64 x 256 macros, timed at both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The platform's list less the hold cells HB1xp67 to HB4xp67, which hold repair may then
# choose from, because the data inputs need hundreds of ps of padding (hold_repair.tcl)
export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* O*xp*_ASAP7* INVxp*_ASAP7* HAxp*_ASAP7* \
  MAJIxp*_ASAP7* NAND*xp*_ASAP7* NOR*xp*_ASAP7* XNOR*xp*_ASAP7* XOR*xp*_ASAP7* SDF* ICG*

# room for the hold buffers near the ports: at 45 % and 0.60 global routing failed
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# hold repair aims 10 ps past zero, which the wires after detailed routing take back in part
export HOLD_SLACK_MARGIN = 10

# the reset is timed from the clock tree on (constraints.sdc says why); hold repair has room
export PRE_CTS_TCL = $(DESIGN_DIR)/time_reset.tcl
export POST_CTS_TCL = $(DESIGN_DIR)/hold_repair.tcl

# per-corner paths and the routing state for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff_report.tcl
