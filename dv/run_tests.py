#!/usr/bin/env python3
"""Run simulation tests from a test list and print a pass/fail summary."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def parse_list(path):
    """Each line: name flist top seed known [PARAM=V ...] [+plusarg ...].

    The word START=x runs the line in four states from unknown values instead
    of the random two-state start.
    """
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 5 or words[4] not in ("yes", "no"):
            sys.exit(f"{path}:{number}: cannot parse test line")
        params = [w for w in words[5:] if not w.startswith("+") and w != "START=x"]
        plusargs = [w for w in words[5:] if w.startswith("+")]
        tests.append({
            "name": words[0], "flist": words[1], "top": words[2],
            "seed": words[3], "known": words[4] == "yes",
            "params": params, "plusargs": plusargs,
            "x_start": "START=x" in words[5:],
        })
    return tests


def rtl_modules(flist):
    """Modules of the RTL that a file list names, one module per file."""
    modules = []
    for line in Path(flist).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "-f" and len(words) == 2:
            modules += rtl_modules(words[1].replace("${CPT_ROOT}", str(ROOT)))
            continue
        path = Path(words[0].replace("${CPT_ROOT}", str(ROOT)))
        if path.suffix == ".sv" and path.parent in (ROOT / "rtl", ROOT / "rtl" / "mcs") \
                and not path.stem.endswith("_pkg"):
            modules.append(path.stem)
    return modules


def random_start(test, start_format, part_format):
    """Options that start the test's RTL from random values drawn from its seed."""
    modules = rtl_modules(ROOT / test["flist"])
    if not modules:
        sys.exit(f"{test['name']}: its file list names no RTL module")
    return " ".join([start_format.format(seed=test["seed"]),
                     *[part_format.format(module=m) for m in modules]])


def command(test, template, param_format, start=""):
    params = []
    for item in test["params"]:
        name, value = item.split("=", 1)
        params.append(param_format.format(name=name, value=value))
    plusargs = [f"+UCODE_DIR={ROOT / 'build' / 'ucode'}", *test["plusargs"]]
    return template.format(flist=str(ROOT / test["flist"]), top=test["top"],
                           seed=test["seed"], start=start, params=" ".join(params),
                           plusargs=" ".join(plusargs))


def passed(result, log_text):
    """A test passes only if it exits 0 and prints its own PASSED line."""
    if result != 0:
        return False
    for line in log_text.splitlines():
        if line.startswith("TEST ") and line.rstrip().endswith(" PASSED"):
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--only", default="")
    parser.add_argument("--out", default=str(ROOT / "build" / "test"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    param_format = os.environ.get("SIM_PARAM")
    start_format = os.environ.get("SIM_START")
    part_format = os.environ.get("SIM_PART")
    if not template or not param_format or not start_format or not part_format:
        sys.exit("SIM_TEMPLATE, SIM_PARAM, SIM_START and SIM_PART must come from the make include")

    env = dict(os.environ, CPT_ROOT=str(ROOT))
    tests = [t for lst in args.lists for t in parse_list(lst)]
    if args.only:
        tests = [t for t in tests if t["name"] == args.only]
        if not tests:
            sys.exit(f"no test named {args.only}")

    def run(test):
        rundir = Path(args.out) / test["name"]
        rundir.mkdir(parents=True, exist_ok=True)
        start_options = "" if test["x_start"] else random_start(test, start_format, part_format)
        cmd = command(test, template, param_format, start_options)
        start = time.time()
        try:
            proc = subprocess.run(shlex.split(cmd), cwd=rundir, env=env,
                                  stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True, timeout=args.timeout)
            code, text = proc.returncode, proc.stdout
        except subprocess.TimeoutExpired as expired:
            code, text = -1, (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        (rundir / "run.log").write_text(f"$ {cmd}\n{text}")
        return passed(code, text), time.time() - start, rundir / "run.log"

    counts = {"passed": 0, "failed": 0, "known": 0}
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, test): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            ok, seconds, log = future.result()
            if ok:
                state = "PASS"
                counts["passed"] += 1
            elif test["known"]:
                state = "KNOWN-FAIL"
                counts["known"] += 1
            else:
                state = "FAIL"
                counts["failed"] += 1
                failures.append(test["name"])
            print(f"{state:10s} {test['name']:32s} {seconds:7.1f} s  {log}", flush=True)

    print(f"tests: {counts['passed']} passed, {counts['failed']} failed, "
          f"{counts['known']} known failures listed in doc/known_issues.rst")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
