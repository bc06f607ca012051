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

# The scheduler, a block of its own with one build
MCS_FLIST := rtl/mcs/cpt_mcs_top.f
MCS_TESTLISTS := dv/mcs/unit/testlist dv/mcs/testlist

# The scheduler in front of Catalpa-PTS, from the testbench only
INTEG_TESTLISTS := dv/integ/testlist

.PHONY: all ucode lint lint-mcs elab elab-mcs test test-mcs unit top regress coverage formal mutants model synth synth-mcs pnr pnr-mcs equiv equiv-mcs equiv-mcs-synth equiv-mcs-routed equiv-diff equiv-diff-mcs gls clean

all: lint test elab

# Microcode: ROM table (committed), images and listings for the testbench
ucode:
	$(PYTHON) ucode/cpt_asm.py rom ucode/rom.s --out-rtl rtl --out $(UCODE_OUT)
	$(PYTHON) ucode/cpt_asm.py patches dv/tests/cases --rom $(UCODE_OUT)/rom.sym --out $(UCODE_OUT)
	$(PYTHON) dv/fault/gen_programs.py --out $(UCODE_OUT)/fault

lint: lint-mcs
	@mkdir -p $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  echo "lint build $$b (PatchEnable_EccEnable)"; \
	  verilator --lint-only -Wall -f $(TOP_FLIST) rtl/lint/waivers.vlt --top-module cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_}; \
	  slang -f $(TOP_FLIST) --top cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_} --error-limit=50 > $(BUILD)/slang_$$b.log 2>&1 || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	  grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/slang_$$b.log || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	done

elab: elab-mcs
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab build $$b (PatchEnable_EccEnable)"; \
	  $(ELAB_LINT) --top cpt_top -GPatchEnable=$${b%_*} -GEccEnable=$${b#*_} -f $(TOP_FLIST) > $(BUILD)/elab/elab_$$b.log 2>&1 || { cat $(BUILD)/elab/elab_$$b.log; exit 1; }; \
	done

test: ucode
	@mkdir -p $(BUILD)
	$(PYTHON) -m unittest discover -s ucode/tests -t . 2>&1 | tee $(BUILD)/ucode_tests.log; test $${PIPESTATUS[0]} -eq 0
	$(PYTHON) dv/run_tests.py dv/unit/testlist dv/tests/testlist $(MCS_TESTLISTS) $(INTEG_TESTLISTS)

# Scheduler lint, synthesis lint and tests
lint-mcs:
	@mkdir -p $(BUILD)
	@echo "lint scheduler"
	@verilator --lint-only -Wall -f $(MCS_FLIST) rtl/mcs/lint/waivers.vlt --top-module cpt_mcs_top
	@slang -f $(MCS_FLIST) --top cpt_mcs_top --error-limit=50 > $(BUILD)/slang_mcs.log 2>&1 || { cat $(BUILD)/slang_mcs.log; exit 1; }
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/slang_mcs.log || { cat $(BUILD)/slang_mcs.log; exit 1; }

elab-mcs:
	@mkdir -p $(BUILD)/elab
	@echo "elab scheduler"
	@$(ELAB_LINT) --top cpt_mcs_top -f $(MCS_FLIST) > $(BUILD)/elab/elab_mcs.log 2>&1 || { cat $(BUILD)/elab/elab_mcs.log; exit 1; }

test-mcs:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/run_tests.py $(MCS_TESTLISTS) --out $(BUILD)/test_mcs

# Murphi models of the scheduler's ordering rules, outside CI. Each model is
# compiled to C and must end with no error and no deadlock within five minutes.
MODEL_OUT = $(BUILD)/model

model:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
	@command -v rumur >/dev/null || { echo "model: rumur is not installed"; exit 2; }
	@mkdir -p $(MODEL_OUT)
	@set -e; for m in model/mcs/*.m; do \
	  name=$$(basename $$m .m); \
	  echo "model $$name"; \
	  rumur $$m --output $(MODEL_OUT)/$$name.c; \
	  gcc -O2 -mcx16 -o $(MODEL_OUT)/$$name $(MODEL_OUT)/$$name.c -lpthread; \
	  start=$$(date +%s); \
	  timeout 300 $(MODEL_OUT)/$$name > $(MODEL_OUT)/$$name.log 2>&1 || { tail -30 $(MODEL_OUT)/$$name.log; echo "model $$name: failed or ran past five minutes"; exit 1; }; \
	  grep -q "No error found" $(MODEL_OUT)/$$name.log || { tail -30 $(MODEL_OUT)/$$name.log; echo "model $$name: no clean verdict"; exit 1; }; \
	  echo "model $$name: $$(grep -E '^\s*[0-9]+ states, [0-9]+ rules fired' $(MODEL_OUT)/$$name.log | tail -1 | tr -s ' \t' ' '), $$(( $$(date +%s) - start )) s"; \
	done

unit: ucode
	$(PYTHON) dv/run_tests.py dv/unit/testlist

top: ucode
	$(PYTHON) dv/run_tests.py dv/tests/testlist

# Soaks and extra seeds outside CI
regress: ucode
	$(PYTHON) dv/run_tests.py dv/regress/testlist --out $(BUILD)/regress

# Line and branch coverage and cover points under Verilator, from the same test lists
COVERAGE_JOBS ?= $(shell nproc)

coverage: ucode
	$(PYTHON) dv/coverage/run_coverage.py dv/unit/testlist dv/tests/testlist $(MCS_TESTLISTS) --out $(BUILD)/coverage \
	  --jobs $(COVERAGE_JOBS)

# SymbiYosys proofs and covers of the harnesses under formal/
formal:
	$(PYTHON) formal/run_formal.py --out $(BUILD)/formal

# Mutant rows run side by side, each in its own copy of rtl/. The scheduler's
# surviving rows listed in dv/mcs/mutants/proofs must first be proved equivalent.
MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutant-proofs
mutant-proofs:
	$(PYTHON) dv/mutants/prove_mutants.py --table dv/mcs/mutants/mutants.tsv --proofs dv/mcs/mutants/proofs \
	  --prefix cpt_mcs_ --jobs $(MUTANT_JOBS) --out $(CURDIR)/$(BUILD)/mutant_proofs

mutants: mutant-proofs
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --jobs $(MUTANT_JOBS) \
	  --out $(CURDIR)/$(BUILD)/mutants
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mcs/mutants/mutants.tsv --units dv/mcs/mutants/ci_units \
	  --waivers dv/mcs/mutants/waivers --proofs dv/mcs/mutants/proofs --proved $(CURDIR)/$(BUILD)/mutant_proofs \
	  --jobs $(MUTANT_JOBS) --out $(CURDIR)/$(BUILD)/mutants_mcs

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
	  SYNTH_TOP=cpt_top SYNTH_FLIST=rtl/cpt_top.f SYNTH_DEFINE=CPT_ASAP7_MACROS \
	  SYNTH_RESETS="phy_rst_ni rst_ni" SYNTH_PORT_PATHS="dfi_mc_cmd_i* dfi_phy_cmd_o*" \
	  SYNTH_SDC=syn/cpt_top.sdc SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	  SYNTH_PARAMS="PatchEnable=1 EccEnable=1" \
	  $(SYNTH_RUN) > $(SYNTH_OUT)/synth.log 2>&1 || { tail -20 $(SYNTH_OUT)/synth.log; exit 2; }
	@echo "static timing: log in $(SYNTH_OUT)/sta.log"
	@STA_TOP=cpt_top STA_NETLIST=$(SYNTH_OUT)/cpt_top.v STA_SDC=syn/cpt_top.sdc STA_OUT=$(SYNTH_OUT) \
	  STA_WC_LIBS="$(call asap7_libs,SS)" STA_BC_LIBS="$(call asap7_libs,FF)" \
	  $(STA_RUN) syn/sta_check.tcl > $(SYNTH_OUT)/sta.log 2>&1 || { tail -20 $(SYNTH_OUT)/sta.log; exit 2; }
	$(PYTHON) syn/synth_report.py $(SYNTH_OUT) | tee $(SYNTH_OUT)/summary.txt; exit $${PIPESTATUS[0]}

# The scheduler on its own, with the response array on fakeregfile macros
MCS_SYNTH_OUT = $(BUILD)/synth_mcs
mcs_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(subst %,$(1),$(ASAP7_CELL_LIBS))) \
           $(ASAP7_LIB_DIR)/fakeregfile_32x46.lib

synth-mcs:
	@test -d "$(ASAP7_LIB_DIR)" || { echo "synth-mcs: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'"; exit 2; }
	@mkdir -p $(MCS_SYNTH_OUT)
	@cd $(MCS_SYNTH_OUT) && rm -rf stages cpt_mcs_top.v registers.tsv summary.txt *.rpt *.log *.json
	@echo "synthesis: log in $(MCS_SYNTH_OUT)/synth.log"
	@SYNTH_OUT=$(MCS_SYNTH_OUT) SYNTH_LIBS="$(call mcs_libs,SS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_TOP=cpt_mcs_top SYNTH_FLIST=$(MCS_FLIST) SYNTH_DEFINE=CPT_MCS_ASAP7_MACROS \
	  SYNTH_RESETS="rst_ni" SYNTH_PORT_PATHS="" \
	  SYNTH_SDC=syn/mcs/cpt_mcs_top.sdc SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	  SYNTH_PARAMS="none" \
	  $(SYNTH_RUN) > $(MCS_SYNTH_OUT)/synth.log 2>&1 || { tail -20 $(MCS_SYNTH_OUT)/synth.log; exit 2; }
	@echo "static timing: log in $(MCS_SYNTH_OUT)/sta.log"
	@STA_TOP=cpt_mcs_top STA_NETLIST=$(MCS_SYNTH_OUT)/cpt_mcs_top.v STA_SDC=syn/mcs/cpt_mcs_top.sdc \
	  STA_OUT=$(MCS_SYNTH_OUT) STA_WC_LIBS="$(call mcs_libs,SS)" STA_BC_LIBS="$(call mcs_libs,FF)" \
	  $(STA_RUN) syn/sta_check.tcl > $(MCS_SYNTH_OUT)/sta.log 2>&1 || { tail -20 $(MCS_SYNTH_OUT)/sta.log; exit 2; }
	$(PYTHON) syn/synth_report.py $(MCS_SYNTH_OUT) --port-path none | tee $(MCS_SYNTH_OUT)/summary.txt; exit $${PIPESTATUS[0]}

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
	  STA_PORT_PATHS="dfi_mc_cmd_i* dfi_phy_cmd_o*" \
	  $(STA_RUN) syn/route_check.tcl > $(PNR_OUT)/check.log 2>&1 || { tail -20 $(PNR_OUT)/check.log; exit 2; }
	$(PYTHON) syn/pnr_report.py $(PNR_OUT) | tee $(PNR_OUT)/summary.txt; exit $${PIPESTATUS[0]}

# Layout of the scheduler's netlist, from syn/mcs/config.mk, with the same
# sign-off checks. The scheduler has no port-to-port path to report.
MCS_PNR_OUT = $(BUILD)/pnr_mcs
MCS_PNR_RESULTS = $(CURDIR)/$(MCS_PNR_OUT)/results/asap7/cpt_mcs_top/base
MCS_PNR_FLOW = $(MAKE) -C $(MCS_PNR_OUT) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/mcs/config.mk \
               CPT_MCS_SYNTH_OUT=$(CURDIR)/$(MCS_SYNTH_OUT) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS)

pnr-mcs: synth-mcs
	@test -n "$(FLOW_HOME)" || { echo "pnr-mcs: FLOW_HOME is not set"; exit 2; }
	@mkdir -p $(MCS_PNR_OUT)
	@echo "layout: log in $(MCS_PNR_OUT)/flow.log"
	@rm -rf $(addprefix $(MCS_PNR_OUT)/,logs objects reports results signoff)
	@TMPDIR=/tmp $(MCS_PNR_FLOW) finish > $(MCS_PNR_OUT)/flow.log 2>&1 || { tail -30 $(MCS_PNR_OUT)/flow.log; exit 2; }
	@echo "sign-off checks: log in $(MCS_PNR_OUT)/check.log"
	@STA_DB=$(MCS_PNR_RESULTS)/6_final.odb STA_SDC=$(MCS_PNR_RESULTS)/6_final.sdc STA_SPEF=$(MCS_PNR_RESULTS)/6_final.spef \
	  STA_WC_LIBS="$(call mcs_libs,SS)" STA_BC_LIBS="$(call mcs_libs,FF)" STA_OUT=$(MCS_PNR_OUT)/signoff STA_PORT_PATHS= \
	  $(STA_RUN) syn/route_check.tcl > $(MCS_PNR_OUT)/check.log 2>&1 || { tail -20 $(MCS_PNR_OUT)/check.log; exit 2; }
	$(PYTHON) syn/pnr_report.py $(MCS_PNR_OUT) --design cpt_mcs_top --port-path none --macros 6 \
	  --unconstrained none | tee $(MCS_PNR_OUT)/summary.txt; exit $${PIPESTATUS[0]}

# Equivalence of the netlists of make synth and make pnr against the RTL
EQUIV_OUT = $(BUILD)/equiv

equiv:
	@test -f $(SYNTH_OUT)/cpt_top.v || { echo "equiv: no netlist in $(SYNTH_OUT), run make synth"; exit 2; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr"; exit 2; }
	@echo "equivalence: synthesized netlist"
	@$(EQUIV_RUN) $(SYNTH_OUT)/cpt_top.v $(SYNTH_OUT)/stages $(EQUIV_OUT)/synth $(call asap7_libs,SS)
	@echo "equivalence: routed netlist"
	@$(EQUIV_RUN) $(PNR_RESULTS)/6_final.v $(SYNTH_OUT)/stages $(EQUIV_OUT)/routed $(call asap7_libs,SS)

# Negative check of the equivalence flow: a copy of the synthesized netlist
# with one gate changed must be found different
equiv-diff:
	@test -f $(SYNTH_OUT)/cpt_top.v || { echo "equiv-diff: no netlist in $(SYNTH_OUT), run make synth"; exit 2; }
	@$(EQUIV_DIFF_RUN) $(SYNTH_OUT)/cpt_top.v $(SYNTH_OUT)/stages $(BUILD)/equiv_diff $(call asap7_libs,SS)

# The same proofs for the scheduler, with the register-file macros compared at
# their pins
MCS_EQUIV_OUT = $(BUILD)/equiv_mcs
MCS_EQUIV_VARS = EQUIV_TOP=cpt_mcs_top EQUIV_FLIST=$(MCS_FLIST) EQUIV_DEFINE=CPT_MCS_ASAP7_MACROS EQUIV_PARAMS=none

# The two proofs are targets of their own, so that make -j2 runs them at once
equiv-mcs: equiv-mcs-synth equiv-mcs-routed

equiv-mcs-synth:
	@test -f $(MCS_SYNTH_OUT)/cpt_mcs_top.v || { echo "equiv-mcs: no netlist in $(MCS_SYNTH_OUT), run make synth-mcs"; exit 2; }
	@echo "equivalence: synthesized netlist, log in $(MCS_EQUIV_OUT)/synth/run.log"
	@$(MCS_EQUIV_VARS) $(EQUIV_RUN) $(MCS_SYNTH_OUT)/cpt_mcs_top.v $(MCS_SYNTH_OUT)/stages $(MCS_EQUIV_OUT)/synth $(call mcs_libs,SS)

equiv-mcs-routed:
	@test -f $(MCS_SYNTH_OUT)/cpt_mcs_top.v || { echo "equiv-mcs: no netlist in $(MCS_SYNTH_OUT), run make synth-mcs"; exit 2; }
	@test -f $(MCS_PNR_RESULTS)/6_final.v || { echo "equiv-mcs: no routed netlist, run make pnr-mcs"; exit 2; }
	@echo "equivalence: routed netlist, log in $(MCS_EQUIV_OUT)/routed/run.log"
	@$(MCS_EQUIV_VARS) $(EQUIV_RUN) $(MCS_PNR_RESULTS)/6_final.v $(MCS_SYNTH_OUT)/stages $(MCS_EQUIV_OUT)/routed $(call mcs_libs,SS)

# prdata_o[3] of the scheduler is driven by an inverter, which becomes a buffer
equiv-diff-mcs:
	@test -f $(MCS_SYNTH_OUT)/cpt_mcs_top.v || { echo "equiv-diff-mcs: no netlist in $(MCS_SYNTH_OUT), run make synth-mcs"; exit 2; }
	@$(MCS_EQUIV_VARS) EQUIV_DIFF_PORT='prdata_o[3]' EQUIV_DIFF_CELL=BUFx2_ASAP7_75t_R \
	  $(EQUIV_DIFF_RUN) $(MCS_SYNTH_OUT)/cpt_mcs_top.v $(MCS_SYNTH_OUT)/stages $(BUILD)/equiv_diff_mcs $(call mcs_libs,SS)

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

# Gate-level runs of the scheduler's netlist from X, under the RTL's port names
# through dv/mcs/gls/cpt_mcs_top.sv. The file list reads the renamed netlist
# from CPT_MCS_GLS_OUT. MCS_GLS_NETLIST can name the routed netlist.
MCS_GLS_OUT = $(BUILD)/gls_mcs
MCS_GLS_NETLIST ?= $(MCS_SYNTH_OUT)/cpt_mcs_top.v
MCS_GLS_JOBS ?= 4

.PHONY: gls-mcs
gls-mcs: synth-mcs
	@test -n "$(FLOW_HOME)" || { echo "gls-mcs: FLOW_HOME is not set (cell models)"; exit 2; }
	@mkdir -p $(MCS_GLS_OUT)
	@sed -E 's/^module cpt_mcs_top *\(/module cpt_mcs_top_netlist (/' $(MCS_GLS_NETLIST) > $(MCS_GLS_OUT)/cpt_mcs_top_netlist.v
	@grep -q '^module cpt_mcs_top_netlist (' $(MCS_GLS_OUT)/cpt_mcs_top_netlist.v || { echo "gls-mcs: $(MCS_GLS_NETLIST) has no module cpt_mcs_top"; exit 2; }
	@echo "gate-level runs of $(MCS_GLS_NETLIST)"
	@status=0; \
	CPT_MCS_GLS_OUT=$(CURDIR)/$(MCS_GLS_OUT) SIM_TEMPLATE='$(GLS_SIM_TEMPLATE)' $(PYTHON) dv/run_tests.py dv/mcs/gls/testlist \
	  --out $(MCS_GLS_OUT) --timeout 3600 --jobs $(MCS_GLS_JOBS) || status=1; \
	for test in $$(awk '!/^#/ && NF {print $$1}' dv/mcs/gls/testlist); do \
	  log=$(MCS_GLS_OUT)/$$test/run.log; \
	  grep -Eq '^\[gls\] control outputs known on [1-9][0-9]* edges, unknown on 0,' $$log || { echo "gls-mcs: no clean X check in $$log"; status=1; }; \
	  echo "$$test: $$(grep -s '^\[gls\]' $$log)"; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
