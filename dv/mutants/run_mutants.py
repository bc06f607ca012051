#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test there."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402


def load(path):
    lines = Path(path).read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def enabled_units(path):
    if not Path(path).exists():
        return set()
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("#", 1)[0].split()
    return set(words)


def apply_row(target, row):
    """Put the row's fault on its line of the copy; a line that moved or went is an error."""
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split() != row["old"].split():
        return f"line gone or changed: {row['file']}:{number}"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_row(row, test, out, template, param_format):
    work = Path(out) / row["id"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for name in ("dv", "ucode", "build/ucode"):
        (work / name).parent.mkdir(parents=True, exist_ok=True)
        os.symlink(ROOT / name, work / name)
    problem = apply_row(work / row["file"], row)
    if problem:
        return "ERROR", problem

    cmd = run_tests.command(test, template, param_format).replace(str(ROOT / test["flist"]),
                                                                 str(work / test["flist"]))
    env = dict(os.environ, CPT_ROOT=str(work))
    try:
        proc = subprocess.run(cmd.split(), cwd=work, env=env, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=600)
        code, text = proc.returncode, proc.stdout
    except subprocess.TimeoutExpired:
        code, text = -1, "wall-clock time-out"
    (work / "run.log").write_text(text)
    # The test ran if the testbench reported at simulation time; a build
    # error reports no simulation time
    ran = any(line.startswith("TEST ") or line.strip().startswith("Time:")
              for line in text.splitlines())
    if run_tests.passed(code, text):
        return "SURVIVED", None
    if ran:
        shutil.rmtree(work)
        return "KILLED", None
    return "NO-RUN", None


def proof_status(folder, row):
    """PASS only for a proof of the RTL as it stands."""
    work = Path(folder) / row["id"]
    status = work / "status"
    if not status.exists():
        return "missing"
    gold = work / "gold" / Path(row["file"]).name
    if not gold.exists() or gold.read_text() != (ROOT / row["file"]).read_text():
        return "stale"
    return status.read_text().strip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/ci_units"))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers"))
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=1, help="rows run at once, each in its own copy")
    parser.add_argument("--proofs", default="", help="rows proved equivalent by prove_mutants.py")
    parser.add_argument("--proved", default="", help="its output folder, one status file a row")
    args = parser.parse_args()

    template = os.environ["SIM_TEMPLATE"]
    param_format = os.environ["SIM_PARAM"]
    tests = {}
    for lst in ("dv/unit/testlist", "dv/tests/testlist", "dv/mcs/unit/testlist", "dv/mcs/testlist"):
        if (ROOT / lst).exists():
            for t in run_tests.parse_list(ROOT / lst):
                tests[t["name"]] = t
    units = enabled_units(args.units)
    waived = enabled_units(args.waivers)
    rows = [r for r in load(args.table) if r["unit"] in units]
    if not rows:
        print("mutants: no unit enabled in", args.units)
        return 1

    unknown = sorted({r["test"] for r in rows} - set(tests))
    if unknown:
        print("mutants: tests not in any test list:", " ".join(unknown))
        return 1
    proved = enabled_units(args.proofs) if args.proofs else set()
    if proved and not args.proved:
        print("mutants: --proofs needs --proved, the folder of the proof results")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, tests[row["test"]], args.out, template, param_format)
                   for row in rows]
        results = [f.result() for f in futures]

    survivors = []
    for row, (verdict, problem) in zip(rows, results):
        if problem:
            print(f"{row['id']} ERROR {problem}")
        if verdict == "KILLED":
            pass
        elif verdict != "SURVIVED":
            survivors.append(row["id"])
        elif row["id"] in proved and proof_status(args.proved, row) == "PASS":
            verdict += " (proved)"
        elif row["id"] in proved:
            verdict += f" (proof {proof_status(args.proved, row).lower()})"
            survivors.append(row["id"])
        elif row["id"] in waived:
            verdict += " (waived)"
        else:
            survivors.append(row["id"])
        print(f"{row['id']:4s} {row['unit']:6s} {row['kind']:7s} {verdict:26s} "
              f"{row['file']}:{row['line']}  {row['test']}", flush=True)

    print(f"mutants: {len(rows) - len(survivors)} killed, proved or waived, {len(survivors)} not")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
