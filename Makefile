# Catalpa-PTS build and check targets. Tool commands come from tools/tools.mk.

.DEFAULT_GOAL := all

include tools/tools.mk

SHELL := /bin/bash

export CPT_ROOT := $(CURDIR)
export SIM_TEMPLATE
export SIM_PARAM
export SIM_START
export SIM_PART

BUILD := build
PYTHON ?= python3
UCODE_OUT := $(BUILD)/ucode
TOP_FLIST := rtl/cpt_top.f

# The four shipped builds: PatchEnable EccEnable
BUILDS := 1_1 0_1 1_0 0_0

.PHONY: all ucode lint elab test unit top coverage formal mutants synth pnr equiv gls clean

all: lint test elab

# Microcode: ROM table (committed), images and listings for the testbench
ucode:
	$(PYTHON) ucode/cpt_asm.py rom ucode/rom.s --out-rtl rtl --out $(UCODE_OUT)
	$(PYTHON) ucode/cpt_asm.py patches dv/tests/cases --rom $(UCODE_OUT)/rom.sym --out $(UCODE_OUT)
	$(PYTHON) dv/fault/gen_programs.py --out $(UCODE_OUT)/fault

lint:
	@mkdir -p $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  echo "lint build $$b (PatchEnable_EccEnable)"; \
	  verilator --lint-only -Wall -f $(TOP_FLIST) rtl/lint/waivers.vlt --top-module cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_}; \
	  slang -f $(TOP_FLIST) --top cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_} --error-limit=50 > $(BUILD)/slang_$$b.log 2>&1 || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	  grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/slang_$$b.log || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab build $$b (PatchEnable_EccEnable)"; \
	  $(ELAB_LINT) --top cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_} -f $(TOP_FLIST) > $(BUILD)/elab/elab_$$b.log 2>&1 || { cat $(BUILD)/elab/elab_$$b.log; exit 1; }; \
	done

test: ucode
	@mkdir -p $(BUILD)
	$(PYTHON) -m unittest discover -s ucode/tests -t . 2>&1 | tee $(BUILD)/ucode_tests.log; test $${PIPESTATUS[0]} -eq 0
	$(PYTHON) dv/run_tests.py dv/unit/testlist dv/tests/testlist

unit: ucode
	$(PYTHON) dv/run_tests.py dv/unit/testlist

top: ucode
	$(PYTHON) dv/run_tests.py dv/tests/testlist

# Line and branch coverage and cover points under Verilator, from the same test lists
COVERAGE_JOBS ?= $(shell nproc)

coverage: ucode
	$(PYTHON) dv/coverage/run_coverage.py dv/unit/testlist dv/tests/testlist --out $(BUILD)/coverage \
	  --jobs $(COVERAGE_JOBS)

# SymbiYosys proofs and covers of the harnesses under formal/
formal:
	$(PYTHON) formal/run_formal.py --out $(BUILD)/formal

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv

# Synthesis of the full-size build at the ASAP7 slow corner, then static
# timing of its netlist: setup at the slow corner, hold at the fast one
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_CELL_LIBS = AO_RVT_%_nldm_211120.lib.gz INVBUF_RVT_%_nldm_220122.lib.gz \
                  OA_RVT_%_nldm_211120.lib.gz SEQ_RVT_%_nldm_220123.lib \
                  SIMPLE_RVT_%_nldm_211120.lib.gz
# Cells of one corner (SS or FF), then the RAM macro
asap7_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(subst %,$(1),$(ASAP7_CELL_LIBS))) \
             $(ASAP7_LIB_DIR)/fakeram7_256x32.lib
# The platform's own DONT_USE_CELLS
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_OUT = $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)

synth:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'"; exit 2; }
	@mkdir -p $(SYNTH_OUT)
	@cd $(SYNTH_OUT) && rm -rf stages cpt_top.v registers.tsv summary.txt *.rpt *.log *.json
	@echo "synthesis: log in $(SYNTH_OUT)/synth.log"
	@SYNTH_OUT=$(SYNTH_OUT) SYNTH_LIBS="$(call asap7_libs,SS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_SDC=syn/cpt_top.sdc SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	  SYNTH_PARAMS="PatchEnable=1 EccEnable=1" \
	  $(SYNTH_RUN) > $(SYNTH_OUT)/synth.log 2>&1 || { tail -20 $(SYNTH_OUT)/synth.log; exit 2; }
	@echo "static timing: log in $(SYNTH_OUT)/sta.log"
	@STA_NETLIST=$(SYNTH_OUT)/cpt_top.v STA_SDC=syn/cpt_top.sdc STA_OUT=$(SYNTH_OUT) \
	  STA_WC_LIBS="$(call asap7_libs,SS)" STA_BC_LIBS="$(call asap7_libs,FF)" \
	  $(STA_RUN) syn/sta_check.tcl > $(SYNTH_OUT)/sta.log 2>&1 || { tail -20 $(SYNTH_OUT)/sta.log; exit 2; }
	$(PYTHON) syn/synth_report.py $(SYNTH_OUT) | tee $(SYNTH_OUT)/summary.txt; exit $${PIPESTATUS[0]}

# Layout of the synthesized netlist with the stock flow, from syn/config.mk.
# The flow's netlist and SDC are taken as made, so that make does not rerun
# the flow's own synthesis step on a second call.
PNR_OUT = $(BUILD)/pnr
PNR_CORES ?= 4
PNR_RESULTS = $(CURDIR)/$(PNR_OUT)/results/asap7/cpt_top/base
PNR_FLOW = $(MAKE) -C $(PNR_OUT) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS)

pnr: synth
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(PNR_OUT)
	@echo "layout: log in $(PNR_OUT)/flow.log"
	@rm -rf $(addprefix $(PNR_OUT)/,logs objects reports results signoff)
	@TMPDIR=/tmp $(PNR_FLOW) finish > $(PNR_OUT)/flow.log 2>&1 || { tail -30 $(PNR_OUT)/flow.log; exit 2; }
	@echo "sign-off checks: log in $(PNR_OUT)/check.log"
	@STA_DB=$(PNR_RESULTS)/6_final.odb STA_SDC=$(PNR_RESULTS)/6_final.sdc STA_SPEF=$(PNR_RESULTS)/6_final.spef \
	  STA_WC_LIBS="$(call asap7_libs,SS)" STA_BC_LIBS="$(call asap7_libs,FF)" STA_OUT=$(PNR_OUT)/signoff \
	  $(STA_RUN) syn/route_check.tcl > $(PNR_OUT)/check.log 2>&1 || { tail -20 $(PNR_OUT)/check.log; exit 2; }
	$(PYTHON) syn/pnr_report.py $(PNR_OUT) | tee $(PNR_OUT)/summary.txt; exit $${PIPESTATUS[0]}

# Equivalence of the netlists of make synth and make pnr against the RTL
EQUIV_OUT = $(BUILD)/equiv

equiv:
	@test -f $(SYNTH_OUT)/cpt_top.v || { echo "equiv: no netlist in $(SYNTH_OUT), run make synth"; exit 2; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr"; exit 2; }
	@echo "equivalence: synthesized netlist"
	@$(EQUIV_RUN) $(SYNTH_OUT)/cpt_top.v $(SYNTH_OUT)/stages $(EQUIV_OUT)/synth $(call asap7_libs,SS)
	@echo "equivalence: routed netlist"
	@$(EQUIV_RUN) $(PNR_RESULTS)/6_final.v $(SYNTH_OUT)/stages $(EQUIV_OUT)/routed $(call asap7_libs,SS)

# Gate-level runs of the synthesized netlist from X, under the RTL's port
# names through dv/gls/cpt_top.sv. GLS_NETLIST can name the routed netlist.
GLS_OUT = $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_OUT)/cpt_top.v

gls: synth ucode
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set (cell models)"; exit 2; }
	@mkdir -p $(GLS_OUT)
	@sed -E 's/^module cpt_top *\(/module cpt_top_netlist (/' $(GLS_NETLIST) > $(GLS_OUT)/cpt_top_netlist.v
	@grep -q '^module cpt_top_netlist (' $(GLS_OUT)/cpt_top_netlist.v || { echo "gls: $(GLS_NETLIST) has no module cpt_top"; exit 2; }
	@echo "gate-level runs of $(GLS_NETLIST)"
	SIM_TEMPLATE='$(GLS_SIM_TEMPLATE)' $(PYTHON) dv/run_tests.py dv/gls/testlist --out $(GLS_OUT) --timeout 3600
	@for test in $$(awk '!/^#/ && NF {print $$1}' dv/gls/testlist); do \
	  log=$(GLS_OUT)/$$test/run.log; \
	  grep -Eq '^\[gls\] control outputs known on [1-9][0-9]* edges, unknown on 0,' $$log || { echo "gls: no clean X check in $$log"; exit 1; }; \
	  echo "$$test: $$(grep '^\[gls\]' $$log)"; \
	done

clean:
	rm -rf $(BUILD)
