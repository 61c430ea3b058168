# Patmos-D2D build: lint, tests, synthesis lint, protocol models, proofs, synthesis, mutants,
# for the adapter and the two-stack arbiter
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
REF_LIB := $(BUILD)/ptm_ref.so
REF_SRC := $(wildcard dv/model/*.c)
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test elab coverage model formal synth pnr equiv gls mutants clean

all: lint test elab

$(REF_LIB): $(REF_SRC) $(wildcard dv/model/*.h) sw/ptm_regs.h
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

test: $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/run_tests.sh

elab:
	@set -e; for width in 16 32; do \
	  echo "elab DLLP_W=$$width"; \
	  $(ELAB_RUN) ptm_adapter $(RTL_F) DLLP_W=$$width; \
	  echo "elab ptm_stack_arb DLLP_W=$$width"; \
	  $(ELAB_RUN) ptm_stack_arb $(ARB_F) DLLP_W=$$width; \
	done

coverage:
	dv/coverage/run.sh

model:
	model/run.sh

formal:
	sby -f --prefix $(BUILD)/formal/retry formal/retry/retry.sby

synth:
	$(SYNTH_RUN) $(BUILD)/synth

# layout of the synthesized netlist to GDS at both corners, then its figures (outside CI)
pnr: synth
	$(PNR_SEED_RESULTS)
	$(PNR_FLOW) finish
	syn/pnr_report.py $(PNR_LOGS) $(PNR_REPORTS)

# the routed netlist of the last make pnr proved equal to the RTL (outside CI)
equiv:
	$(EQ_RUN) $(PNR_RESULTS)/6_final.v $(BUILD)/synth/stages $(BUILD)/equiv

# gate-level runs of the synthesized netlist from X (outside CI)
gls: synth $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/gls/run.sh

mutants: $(REF_LIB)
	REF_LIB=$(REF_LIB) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
