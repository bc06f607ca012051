#!/usr/bin/env bash
# Negative check of the equivalence flow: one gate of a copy of the
# synthesized netlist is changed, and tools/equiv.sh must then end with a
# difference. The gate is the one that drives EQUIV_DIFF_PORT (prdata_o[3]
# unless set, which an APB read shows in its access cycle). Two of its input
# pins swap their nets, or, where EQUIV_DIFF_CELL names a cell, a driver with
# the single input A (an inverter or buffer) becomes that cell.
# Usage: tools/equiv_diff.sh NETLIST HINTS OUT LIBS...
set -euo pipefail

netlist=$1
hints=$2
out=$3
shift 3

: "${EQUIV_DIFF_PORT:=prdata_o[3]}"
: "${EQUIV_DIFF_CELL:=}"

mkdir -p "$out"
python3 - "$netlist" "$out/changed.v" "$EQUIV_DIFF_PORT" "$EQUIV_DIFF_CELL" <<'PY'
import re
import sys
source, target, port, new_cell = sys.argv[1:5]
text = open(source).read()
cell = re.search(rf"\n  (\w+) (\S+) \(\n    \.Y\({re.escape(port)}\),\n(.*?)\n  \);", text, re.S)
if not cell:
    sys.exit(f"equiv_diff: no cell drives {port}")
pins = dict(re.findall(r"\.(\w+)\(([^()]+)\)", cell.group(3)))
names = [p for p in pins if p != "Y"]
if new_cell:
    if names != ["A"]:
        sys.exit(f"equiv_diff: {cell.group(1)} {cell.group(2)} has inputs {names}, not A alone")
    changed = text[:cell.start(1)] + new_cell + text[cell.end(1):]
    print(f"equiv_diff: {cell.group(1)} {cell.group(2)} drives {port}, now {new_cell}")
else:
    first, last = names[0], names[-1]
    if pins[first] == pins[last]:
        sys.exit(f"equiv_diff: {cell.group(1)} {cell.group(2)} has no two inputs on different nets")
    body = cell.group(3)
    body = body.replace(f".{first}({pins[first]})", "@@FIRST@@").replace(f".{last}({pins[last]})", f".{last}({pins[first]})")
    body = body.replace("@@FIRST@@", f".{first}({pins[last]})")
    changed = text[:cell.start(3)] + body + text[cell.end(3):]
    print(f"equiv_diff: {cell.group(1)} {cell.group(2)} drives {port}: pins {first} and {last} swapped")
if changed == text:
    sys.exit("equiv_diff: the netlist is unchanged")
open(target, "w").write(changed)
PY

start=$(date +%s)
set +e
tools/equiv.sh "$out/changed.v" "$hints" "$out/run" "$@"
status=$?
set -e
seconds=$(( $(date +%s) - start ))
echo "equiv_diff: checker exit $status after $seconds s"
grep -i -m 5 "counterexample\|not equivalent\|differ" "$out/run/run.log" || true
if [ "$status" -eq 0 ]; then
  echo "equiv_diff: FAIL, the changed netlist was proved equal"
  exit 1
fi
# Only a verdict of difference passes; no answer or a refused input fails
if [ "$status" -ne 1 ] || ! grep -q "NOT-EQUIVALENT" "$out/run/run.log"; then
  echo "equiv_diff: FAIL, the checker ended without finding a difference"
  exit 1
fi
