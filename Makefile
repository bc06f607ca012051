# Catalpa-PTS build and check targets. Tool commands come from tools/tools.mk.

.DEFAULT_GOAL := all

include tools/tools.mk

SHELL := /bin/bash

export CPT_ROOT := $(CURDIR)
export SIM_TEMPLATE
export SIM_PARAM

BUILD := build
PYTHON ?= python3
UCODE_OUT := $(BUILD)/ucode
TOP_FLIST := rtl/cpt_top.f

# The four shipped builds: PatchEnable EccEnable
BUILDS := 1_1 0_1 1_0 0_0

.PHONY: all ucode lint elab test unit top mutants synth pnr model clean

all: lint test elab

# Microcode: ROM table (committed), images and listings for the testbench
ucode:
	$(PYTHON) ucode/cpt_asm.py rom ucode/rom.s --out-rtl rtl --out $(UCODE_OUT)
	$(PYTHON) ucode/cpt_asm.py patches dv/tests/cases --rom $(UCODE_OUT)/rom.sym --out $(UCODE_OUT)

lint:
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

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv

clean:
	rm -rf $(BUILD)
