#!/usr/bin/env bash
# Negative check of the equivalence flow: one gate of a copy of the
# synthesized netlist is changed (two input pins of the cell that drives
# prdata_o[3] swap their nets, which an APB read shows in its access cycle),
# and tools/equiv.sh must then fail with a counterexample.
# Usage: tools/equiv_diff.sh NETLIST HINTS OUT LIBS...
set -euo pipefail

netlist=$1
hints=$2
out=$3
shift 3

mkdir -p "$out"
python3 - "$netlist" "$out/changed.v" <<'PY'
import re
import sys
text = open(sys.argv[1]).read()
cell = re.search(r"\n  (\w+) (\S+) \(\n    \.Y\(prdata_o\[3\]\),\n(.*?)\n  \);", text, re.S)
if not cell:
    sys.exit("equiv_diff: no cell drives prdata_o[3]")
pins = dict(re.findall(r"\.(\w+)\(([^()]+)\)", cell.group(3)))
names = [p for p in pins if p != "Y"]
first, last = names[0], names[-1]
body = cell.group(3)
body = body.replace(f".{first}({pins[first]})", "@@FIRST@@").replace(f".{last}({pins[last]})", f".{last}({pins[first]})")
body = body.replace("@@FIRST@@", f".{first}({pins[last]})")
open(sys.argv[2], "w").write(text[:cell.start(3)] + body + text[cell.end(3):])
print(f"equiv_diff: {cell.group(1)} {cell.group(2)}: pins {first} and {last} swapped")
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
