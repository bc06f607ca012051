#!/usr/bin/env python3
"""Build the test lists under Verilator with coverage, run them and merge the data."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import parse_list, passed  # noqa: E402

# The C++ is compiled at -O0: the build of a top-level testbench is most of
# the target's time, and the runs are short next to it
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "20000", "--output-split-cfuncs", "20000",
    "-CFLAGS", "-O0",
    str(ROOT / "dv" / "coverage" / "coverage.vlt"),
]


def build_key(test):
    return (test["flist"], test["top"], tuple(sorted(test["params"])))


def build_name(key):
    flist, top, params = key
    return "_".join([top] + [p.replace("=", "") for p in params])


def source_size(key):
    """Bytes of the testbench sources named in the file list, to start big builds first."""
    size = 0
    for line in (ROOT / key[0]).read_text().splitlines():
        path = Path(line.strip().replace("${CPT_ROOT}", str(ROOT)))
        if path.suffix == ".sv" and path.exists():
            size += path.stat().st_size
    return size


def first_error(text):
    for line in text.splitlines():
        if re.match(r"%Error|.*error:", line):
            return line.strip()
    lines = [l for l in text.splitlines() if l.strip()]
    return lines[-1].strip() if lines else "no output"


def build(key, out, env, threads):
    flist, top, params = key
    objdir = out / "obj" / build_name(key)
    objdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(threads),
           "-f", str(ROOT / flist), "--top-module", top, "-Mdir", str(objdir)]
    cmd += [f"-G{p}" for p in params]
    proc = subprocess.run(cmd, cwd=objdir, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    (objdir / "build.log").write_text(f"$ {shlex.join(cmd)}\n{proc.stdout}")
    binary = objdir / f"V{top}"
    if proc.returncode != 0 or not binary.exists():
        return key, None, first_error(proc.stdout)
    return key, binary, ""


def run(test, binary, out, env, timeout):
    rundir = out / "run" / test["name"]
    rundir.mkdir(parents=True, exist_ok=True)
    data = rundir / "coverage.dat"
    if data.exists():
        data.unlink()
    # Every variable without an initial value starts at a random value drawn
    # from the test's own seed, so a run can be repeated
    cmd = [str(binary), f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
           f"+verilator+coverage+file+{data}", f"+UCODE_DIR={ROOT / 'build' / 'ucode'}",
           *test["plusargs"]]
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=rundir, env=env, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=timeout)
        code, text = proc.returncode, proc.stdout
    except subprocess.TimeoutExpired as expired:
        code = -1
        text = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
    (rundir / "run.log").write_text(f"$ {shlex.join(cmd)}\n{text}")
    ok = passed(code, text) and data.exists()
    return test, ok, time.time() - start, data, rundir / "run.log"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--builds", type=int, default=4, help="builds at a time")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, CPT_ROOT=str(ROOT))

    # Missing lists are reported, never skipped quietly
    tests = []
    missing = []
    for name in args.lists:
        if Path(name).exists():
            tests += parse_list(name)
        else:
            missing.append(name)
    for name in missing:
        print(f"NOT RUN    test list {name} does not exist")

    # Tests that make test runs and whose coverage another line of the lists
    # already gives; each is named with its reason and printed as skipped
    skip_file = ROOT / "dv" / "coverage" / "skip"
    skipped = {}
    for line in skip_file.read_text().splitlines():
        name, _, reason = line.partition("#")
        if name.strip():
            skipped[name.strip()] = reason.strip()
    unknown = sorted(set(skipped) - {t["name"] for t in tests})
    if unknown:
        print(f"skip list names tests that no list holds: {' '.join(unknown)}")
        return 1
    for test in tests:
        if test["name"] in skipped:
            print(f"SKIPPED    {test['name']:24s} {skipped[test['name']]}")
    tests = [t for t in tests if t["name"] not in skipped]

    # Builds of every testbench and parameter set, the largest first, and the
    # census: cpt_top alone, stopped at time zero, so that RTL no test reaches
    # still counts. The report ignores the census's hit counts. The tests of a
    # build start as soon as it is done.
    census_key = ("rtl/cpt_top.f", "cpt_top", ())
    keys = sorted({build_key(t) for t in tests}, key=source_size, reverse=True) + [census_key]
    build_failures = []
    failures = []
    known = []
    datafiles = []
    census = out / "census.dat"
    if census.exists():
        census.unlink()
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.builds) as builder, \
         concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runner:
        threads = max(1, args.jobs // args.builds)
        builds = [builder.submit(build, k, out, env, threads) for k in keys]
        runs = []
        for done in concurrent.futures.as_completed(builds):
            key, binary, error = done.result()
            if binary is None:
                build_failures.append((key, error))
                print(f"BUILD-FAIL {key[1]} {' '.join(key[2])} ({key[0]}): {error}", flush=True)
                for test in tests:
                    if build_key(test) == key:
                        failures.append(test["name"])
                        print(f"NOT RUN    {test['name']:24s} its testbench did not build", flush=True)
                continue
            print(f"BUILT      {build_name(key):32s} {time.time() - start:7.1f} s", flush=True)
            if key == census_key:
                subprocess.run([str(binary), f"+verilator+coverage+file+{census}"],
                               cwd=binary.parent, env=env, stdout=subprocess.DEVNULL,
                               stderr=subprocess.STDOUT)
                if not census.exists():
                    print("census run wrote no coverage data")
                    build_failures.append((census_key, "no census data"))
                continue
            runs += [runner.submit(run, t, binary, out, env, args.timeout)
                     for t in tests if build_key(t) == key]
        for job in concurrent.futures.as_completed(runs):
            test, ok, seconds, data, log = job.result()
            if ok:
                state = "PASS"
                datafiles.append(data)
            elif test["known"]:
                state = "KNOWN-FAIL"
                known.append(test["name"])
            else:
                state = "FAIL"
                failures.append(test["name"])
            print(f"{state:10s} {test['name']:24s} {seconds:7.1f} s  {log}", flush=True)
    print(f"builds and runs took {time.time() - start:.0f} s")

    # Merge the passing runs only
    merged = out / "merged.dat"
    if merged.exists():
        merged.unlink()
    if datafiles:
        cmd = ["verilator_coverage", "--write", str(merged), *map(str, datafiles)]
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if proc.returncode != 0 or not merged.exists():
            print(proc.stdout)
            print("merge failed")
            return 1

    print(f"coverage runs: {len(datafiles)} merged, {len(failures)} failed or not run, "
          f"{len(known)} known failures, {len(build_failures)} testbenches that did not build, "
          f"{len(missing)} test lists missing")
    if not datafiles or not census.exists():
        print("no coverage report: nothing to merge")
        return 1
    report = subprocess.run([sys.executable, str(ROOT / "dv" / "coverage" / "report.py"),
                             str(merged), "--census", str(census)])
    return 1 if failures or build_failures or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
