#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test there."""

import argparse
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default=str(ROOT / "dv/mutants/ci_units"))
    parser.add_argument("--waivers", default=str(ROOT / "dv/mutants/waivers"))
    parser.add_argument("--out", default=str(ROOT / "build/mutants"))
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

    survivors = []
    for row in rows:
        work = Path(args.out) / row["id"]
        if work.exists():
            shutil.rmtree(work)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        for name in ("dv", "ucode", "build/ucode"):
            (work / name).parent.mkdir(parents=True, exist_ok=True)
            os.symlink(ROOT / name, work / name)
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].split() != row["old"].split():
            print(f"{row['id']} ERROR line gone or changed: {row['file']}:{number}")
            return 1
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        target.write_text("".join(lines))

        test = dict(tests[row["test"]])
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
            verdict = "SURVIVED"
        elif ran:
            verdict = "KILLED"
        else:
            verdict = "NO-RUN"
        if verdict != "KILLED" and row["id"] in waived:
            verdict += " (waived)"
        elif verdict != "KILLED":
            survivors.append(row["id"])
        print(f"{row['id']:4s} {row['unit']:6s} {row['kind']:7s} {verdict:18s} "
              f"{row['file']}:{row['line']}", flush=True)
        if verdict == "KILLED":
            shutil.rmtree(work)

    print(f"mutants: {len(rows) - len(survivors)} killed or waived, {len(survivors)} not")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
