# Team tool commands. Everything that names the simulator, synthesis, the router
# or the equivalence checker lives here; the project Makefile uses only these
# variables.

# Simulator: {flist} {top} {seed} {start} {params} {plusargs} are filled in by dv/run_tests.py
SIM_TEMPLATE ?= poppy sim -f {flist} --top {top} --seed {seed} {start} {params} {plusargs}
SIM_PARAM ?= -G{name}={value}

# Random start for make test: the RTL modules of the test's file list run in two
# states from values drawn from the seed, the testbench in four. Poppy takes a
# module name that the design lacks without a word, so the runner names only
# modules of the file list. The mutant runner leaves {start} empty.
SIM_START ?= --two-state=random:{seed}
SIM_PART ?= --two-state-module {module}
SIM_TOOL ?= poppy

# Synthesis lint for make elab
ELAB_LINT ?= gatesyn lint --rules chip --no-latches --check-all
ELAB_TOOL ?= gatesyn

# Synthesis, equivalence and layout
SYNTH_TOOL ?= gatesyn
EQUIV_TOOL ?= eqcheck
PNR_EXE ?= /usr/local/bin/laypnr

# make synth: the script takes its settings from the environment (see its head).
# The run record turns an SDC line that fails into a failed run.
SYNTH_RUN ?= $(SYNTH_TOOL) --run-record $$SYNTH_OUT/synth.run.json tools/synth.tcl
SYNTH_EFFORT ?= medium

# Static timing of the netlist with OpenROAD commands (syn/sta_check.tcl)
STA_RUN ?= $(PNR_EXE) -exit -no_init -no_splash

TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

.PHONY: tool-check
tool-check:
	@for t in poppy gatesyn eqcheck $(PNR_EXE); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Layout: the stock OpenROAD-flow-scripts make flow, run under laypnr
PNR_FLOW_VARS ?= OPENROAD_EXE=$(PNR_EXE)

# Equivalence: the script writes the reference and the job file and runs the
# checker; it ends 0 only on a proof
EQUIV_RUN ?= tools/equiv.sh
EQUIV_DIFF_RUN ?= tools/equiv_diff.sh

# Gate-level runs: the netlist with the kit's cell models, from X and untimed
GLS_SIM_TEMPLATE ?= poppy sim -f {flist} --top {top} --seed {seed} -nospecify {params} {plusargs}
