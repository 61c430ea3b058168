# The stock asap7 flow run by laypnr on gatesyn's netlist; the flow's own synthesis is skipped
# by handing it the netlist and SDC as its synthesis results, marked old (-o).
# Each variable is called with a block's top, its layout settings folder and its build folder,
# as in $(call PNR_FLOW,ptm_stack_arb,syn/arb,build/arb).
PNR_NUM_CORES ?= 6
PNR_WORK = $(abspath $(3)/pnr)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(1)/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(1)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(1)/base
PNR_NETLIST = $(abspath $(3)/synth/$(1).v)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(2)/config.mk) \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_NUM_CORES) OPENROAD_EXE=$(or $(shell command -v laypnr),laypnr-is-missing) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# a fresh run: the netlist and the SDC go where the flow's synthesis would leave them
define PNR_SEED_RESULTS
rm -rf $(PNR_WORK)
mkdir -p $(PNR_RESULTS)
cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
cp $(2)/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc
endef
