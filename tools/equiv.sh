#!/usr/bin/env bash
# Equivalence of a netlist against its RTL, with gatesyn's reference and
# eqcheck. Usage: tools/equiv.sh NETLIST HINTS OUT LIBS...
# HINTS is a folder of synthesis stages, or - for none. Exit 0 only on a proof.
# The top is Catalpa-PTS at full size unless EQUIV_TOP, EQUIV_FLIST (under
# CPT_ROOT), EQUIV_DEFINE and EQUIV_PARAMS (NAME=VALUE words, or "none") name
# another build.
set -euo pipefail

netlist=$(realpath "$1")
hints=$2
out=$3
shift 3
libs=("$@")

: "${CPT_ROOT:?CPT_ROOT is not set}"
: "${EQUIV_WALL_S:=1800}"
: "${EQUIV_THREADS:=4}"
: "${EQUIV_TOP:=cpt_top}"
: "${EQUIV_FLIST:=rtl/cpt_top.f}"
: "${EQUIV_DEFINE:=CPT_ASAP7_MACROS}"
: "${EQUIV_PARAMS:=PatchEnable=1 EccEnable=1}"

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs go one folder below a real working folder
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"

macro_libs=()
for lib in "${libs[@]}"; do
  case $(basename "$lib") in
    fakeram* | fakeregfile*) macro_libs+=(--lib "$lib") ;;
  esac
done

params=()
for word in $EQUIV_PARAMS; do
  [ "$word" = none ] || params+=("-G$word")
done

gatesyn ref --top "$EQUIV_TOP" "${params[@]}" -D"$EQUIV_DEFINE" \
  -f "$CPT_ROOT/$EQUIV_FLIST" "${macro_libs[@]}" \
  -o "$out/in/ref.v" --findings "$out/findings.txt" > "$out/ref.log" 2>&1

hint_line=""
if [ "$hints" != "-" ]; then
  cp -r "$hints" "$out/in/stages"
  hint_line="hints: ['in/stages']"
fi

# The block reset is rst_ni sampled as data through a synchronizer, asserted
# and released on clock edges, so its clears have no partner that the control
# rule accepts. The rule is off, and glitches on clears are not looked for.
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
report_json: report.json
log_file: eqcheck.log
budget_wall_s: $EQUIV_WALL_S
threads: $EQUIV_THREADS
control_rule: off
$hint_line
JOB

cd "$out"
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
tail -5 run.log
exit $status
