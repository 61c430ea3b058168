# Patmos-D2D build: lint, tests, synthesis lint, protocol models, proofs, synthesis, mutants,
# for the adapter, the two-stack arbiter and the PCIe-to-AXI bridge
SHELL := /bin/bash
include tools/flow.mk

BUILD ?= build
TEST ?=
SEED ?= 1
BER ?=
RTT ?=
JOBS ?= $(shell nproc)
export BUILD TEST SEED BER RTT JOBS

RTL_F := rtl/ptm_adapter.f
RTL_MACRO_F := rtl/ptm_adapter_macro.f
CHECK_F := rtl/ptm_checkers.f
ARB_F := rtl/ptm_stack_arb.f
AXB_F := rtl/ptm_axi_bridge.f
AXB_MACRO_F := rtl/ptm_axi_bridge_macro.f
REF_LIB := $(BUILD)/ptm_ref.so
REF_SRC := $(wildcard dv/model/*.c)
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test elab coverage model formal synth pnr equiv gls mutants clean

all: lint test elab

$(REF_LIB): $(REF_SRC) $(wildcard dv/model/*.h) $(wildcard sw/*.h)
	@mkdir -p $(BUILD)
	gcc -O2 -fPIC -shared -Isw -Idv/model $(REF_SRC) -o $@ -lz

lint:
	@set -e; for width in 16 32; do \
	  echo "lint DLLP_W=$$width"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module ptm_adapter -GDLLP_W=$$width -f $(RTL_F); \
	  slang --quiet --top ptm_adapter -G DLLP_W=$$width -f $(RTL_F); \
	done
	@echo "lint SRAM macro build"
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module ptm_adapter -f $(RTL_MACRO_F)
	slang --quiet --top ptm_adapter -f $(RTL_MACRO_F)
	@set -e; for width in 16 32; do \
	  echo "lint ptm_stack_arb DLLP_W=$$width"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module ptm_stack_arb -GDLLP_W=$$width -f $(ARB_F); \
	  slang --quiet --top ptm_stack_arb -G DLLP_W=$$width -f $(ARB_F); \
	done
	@echo "lint ptm_axi_bridge, behavioural and macro buffers"
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module ptm_axi_bridge -f $(AXB_F)
	slang --quiet --top ptm_axi_bridge -f $(AXB_F)
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module ptm_axi_bridge -f $(AXB_MACRO_F)
	slang --quiet --top ptm_axi_bridge -f $(AXB_MACRO_F)

test: $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/run_tests.sh

elab:
	@set -e; for width in 16 32; do \
	  echo "elab DLLP_W=$$width"; \
	  $(ELAB_RUN) ptm_adapter $(RTL_F) DLLP_W=$$width; \
	  echo "elab ptm_stack_arb DLLP_W=$$width"; \
	  $(ELAB_RUN) ptm_stack_arb $(ARB_F) DLLP_W=$$width; \
	done
	@echo "elab ptm_axi_bridge"
	$(ELAB_RUN) ptm_axi_bridge $(AXB_F)

coverage:
	dv/coverage/run.sh

model:
	model/run.sh

# Proofs of the retry unit's replay order, the arbiter's flit and DLLP paths and the bridge's
# ordering, tags and buffer space. They run side by side, each into its own log, and any run
# that does not pass fails the target.
FORMAL_RUNS := retry:formal/retry/retry.sby arb_flit:formal/arb/flit.sby arb_dllp:formal/arb/dllp.sby
# the bridge's transmit order and its two inbound ordering gates
FORMAL_RUNS += axb_tx_arb:formal/axb/tx_arb.sby axb_ib_write:formal/axb/ib_write.sby axb_ib_read:formal/axb/ib_read.sby
# the bridge's outbound read tags, AR lines and completion buffer space
FORMAL_RUNS += axb_tags:formal/axb/tags.sby axb_ar_lines:formal/axb/ar_lines.sby axb_space:formal/axb/space.sby

formal:
	@mkdir -p $(BUILD)/formal
	@set -u; pids=(); names=(); \
	for run in $(FORMAL_RUNS); do \
	  name=$${run%%:*}; \
	  sby -f --prefix $(BUILD)/formal/$$name $${run#*:} >$(BUILD)/formal/$$name.log 2>&1 & \
	  pids+=($$!); names+=($$name); \
	done; \
	failed=0; \
	for i in $${!pids[@]}; do \
	  if wait $${pids[$$i]}; then status=PASS; else status=FAIL; failed=1; fi; \
	  grep -h 'DONE' $(BUILD)/formal/$${names[$$i]}_*/logfile.txt 2>/dev/null; \
	  echo "$$status formal $${names[$$i]} ($(BUILD)/formal/$${names[$$i]}.log)"; \
	done; \
	exit $$failed

# Sign-off blocks, each synthesized and laid out whole: top, file list, synthesis options,
# layout settings folder and build folder. BLOCK=adapter, BLOCK=arb or BLOCK=axb takes one.
BLOCKS := adapter arb axb
BLOCK ?= $(BLOCKS)
adapter_TOP := ptm_adapter
adapter_FILES := $(RTL_F)
adapter_OPTIONS := --define PTM_SRAM_MACRO --macro fakeram7_64x256
adapter_SYN := syn
adapter_OUT := $(BUILD)
arb_TOP := ptm_stack_arb
arb_FILES := $(ARB_F)
arb_OPTIONS :=
arb_SYN := syn/arb
arb_OUT := $(BUILD)/arb
axb_TOP := ptm_axi_bridge
axb_FILES := $(AXB_F)
axb_OPTIONS := --define PTM_SRAM_MACRO --macro fakeram7_64x256
axb_SYN := syn/axb
axb_OUT := $(BUILD)/axb

synth: $(addprefix synth-,$(BLOCK))

# layout of each synthesized netlist to GDS at both corners, then its figures (outside CI);
# the layouts run one after the other
pnr: $(addprefix pnr-,$(BLOCK))
.NOTPARALLEL: pnr

# the routed netlist of the last make pnr of each block proved equal to its RTL (outside CI)
equiv: $(addprefix equiv-,$(BLOCK))

# gate-level runs of the synthesized netlists from X (outside CI)
gls: $(addprefix synth-,$(BLOCK)) $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/gls/run.sh $(BLOCK)

.PHONY: $(foreach step,synth pnr equiv,$(addprefix $(step)-,$(BLOCKS)))

$(addprefix synth-,$(BLOCKS)): synth-%:
	$(SYNTH_RUN) --top $($*_TOP) -f $($*_FILES) --sdc $($*_SYN)/constraints.sdc $($*_OPTIONS) $($*_OUT)/synth

$(addprefix pnr-,$(BLOCKS)): pnr-%: synth-%
	$(call PNR_SEED_RESULTS,$($*_TOP),$($*_SYN),$($*_OUT))
	$(call PNR_FLOW,$($*_TOP),$($*_SYN),$($*_OUT)) finish
	syn/pnr_report.py $(call PNR_LOGS,$($*_TOP),$($*_SYN),$($*_OUT)) $(call PNR_REPORTS,$($*_TOP),$($*_SYN),$($*_OUT))

$(addprefix equiv-,$(BLOCKS)): equiv-%:
	$(EQ_RUN) --top $($*_TOP) -f $($*_FILES) $($*_OPTIONS) $(call PNR_RESULTS,$($*_TOP),$($*_SYN),$($*_OUT))/6_final.v \
	  $($*_OUT)/synth/stages $($*_OUT)/equiv

mutants: $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
