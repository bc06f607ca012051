#!/usr/bin/env python3
"""Prove mutant rows equivalent to their unit with a SymbiYosys miter."""

import argparse
import concurrent.futures
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_mutants import apply_row, enabled_units, load  # noqa: E402


def unit_files(folder, prefix, unit):
    return sorted(set(folder.glob(f"{prefix}{unit}.sv")) | set(folder.glob(f"{prefix}{unit}_*.sv")))


def rename_modules(files):
    """Give every module of the unit's files a _mutant suffix, instances included."""
    names = []
    for path in files:
        names += re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    for path in files:
        text = path.read_text()
        for name in names:
            text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
        path.write_text(text)


def build_miter(work, row, prefix):
    """Copies of the RTL folder with and without the fault, joined into one miter."""
    source = (ROOT / row["file"]).parent
    gold = work / "gold"
    mutant = work / "mutant"
    shutil.copytree(source, gold, ignore=shutil.ignore_patterns("lint"))
    shutil.copytree(source, mutant, ignore=shutil.ignore_patterns("lint"))
    problem = apply_row(mutant / Path(row["file"]).name, row)
    if problem:
        return problem

    top = f"{prefix}{row['unit']}"
    changed = unit_files(mutant, prefix, row["unit"])
    rename_modules(changed)
    sources = [str(p) for p in sorted(gold.glob("*.sv"))] + [str(p) for p in changed]

    # Every register of both copies starts at zero, and the wrapper holds the
    # reset in the first step, so registers without reset start equal
    script = [
        f"read_slang --no-implicit-memories -I {gold} {' '.join(sources)} --top {top} --top {top}_mutant",
        "proc",
        "memory_map",
        f"miter -equiv -flatten {top} {top}_mutant miter",
        "hierarchy -top miter",
        "async2sync",
        "setundef -zero -init",
        "opt_clean",
        "write_rtlil miter.il",
        "write_json miter.json",
    ]
    if run_yosys(work, "miter", script):
        return "miter build failed, see miter.log"

    ports = json.loads((work / "miter.json").read_text())["modules"]["miter"]["ports"]
    write_wrapper(work / "proof.sv", ports)
    return None


def run_yosys(work, name, script):
    (work / f"{name}.ys").write_text("\n".join(script) + "\n")
    proc = subprocess.run(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], cwd=work,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return proc.returncode


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def write_wrapper(path, ports):
    inputs = [(n, len(p["bits"])) for n, p in ports.items() if p["direction"] == "input"]
    lines = ["module mutant_proof ("]
    lines.append(",\n".join(f"    input wire [{w - 1}:0] {escaped(n)}" for n, w in inputs))
    lines.append(");")
    lines.append("  reg started = 1'b0;")
    lines.append("  always @(posedge in_clk_i) started <= 1'b1;")
    lines.append("")
    lines.append("  wire trigger;")
    connections = [f".{escaped(n)}({escaped(n)})" for n, _ in inputs if n != "in_rst_ni"]
    connections += [".in_rst_ni(in_rst_ni && started)", ".trigger(trigger)"]
    lines.append("  miter miter (")
    lines.append(",\n".join(f"      {c}" for c in connections))
    lines.append("  );")
    lines.append("")
    lines.append("  always @* assert (!trigger);")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")


def write_sby(work, engine):
    text = f"""[options]
mode prove

[engines]
{engine}

[script]
read_rtlil miter.il
read_verilog -formal proof.sv
prep -top mutant_proof

[files]
miter.il
proof.sv
"""
    (work / "proof.sby").write_text(text)


def run_sby(work, timeout):
    cmd = ["sby", "-f", "proof.sby", "-d", "sby"]
    try:
        proc = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        text = proc.stdout
        match = re.search(r"DONE \((\w+), rc=\d+\)", text)
        status = match.group(1) if match else "ERROR"
        if status == "PASS" and proc.returncode != 0:
            status = "ERROR"
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace")
        status = "TIMEOUT"
    (work / "sby.log").write_text(text)
    return status


def prove(row, out, prefix, engine, timeout):
    work = out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    start = time.time()
    status = "ERROR"
    note = build_miter(work, row, prefix)
    if note is None:
        write_sby(work, engine)
        status = run_sby(work, timeout)
        note = {"PASS": "proved", "FAIL": "not equivalent, trace in sby/"}.get(
            status, f"proof {status.lower()}")
    (work / "status").write_text(status + "\n")
    return row, status, note, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--proofs", required=True, help="row ids to prove, one a line")
    parser.add_argument("--prefix", default="cpt_mcs_")
    parser.add_argument("--engine", default="abc scorr; pdr")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default=str(ROOT / "build/mutant_proofs"))
    args = parser.parse_args()

    wanted = enabled_units(args.proofs)
    rows = [r for r in load(args.table) if r["id"] in wanted]
    missing = wanted - {r["id"] for r in rows}
    if not wanted or missing:
        print("mutant proofs: rows not in the table:", " ".join(sorted(missing)) or "none listed")
        return 1

    out = Path(args.out).resolve()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, row, out, args.prefix, args.engine, args.timeout)
                   for row in rows]
        results = [f.result() for f in futures]
    for row, status, note, seconds in results:
        print(f"{row['id']:4s} {row['unit']:6s} {status:8s} {seconds:6.1f} s  {note}")
    bad = [r for r in results if r[1] != "PASS"]
    print(f"mutant proofs: {len(results) - len(bad)} of {len(results)} proved equivalent")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
