#!/usr/bin/env python3
"""Build the test lists under Verilator with coverage, run them and merge the data."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import parse_list, passed  # noqa: E402

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "20000", "--output-split-cfuncs", "20000",
    str(ROOT / "dv" / "coverage" / "coverage.vlt"),
]
# The builds cost more than the runs: -O1 made the scheduler's top-level
# build five times dearer for runs less than twice as fast
OPT_DEFAULT = "-O0"

# Census builds: each top alone, stopped at time zero, so that RTL no test
# reaches still counts
CENSUS_KEYS = [
    ("rtl/cpt_top.f", "cpt_top", ()),
    ("rtl/mcs/cpt_mcs_top.f", "cpt_mcs_top", ()),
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


def measured(cmd, cwd, env, log, timeout=None):
    """Run cmd with its output in log; exit code, output and CPU seconds of it and its children."""
    with open(log, "w") as handle:
        handle.write(f"$ {shlex.join(cmd)}\n")
        handle.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, env=env, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    # wait4 gives the usage of the child and of every child it waited for
    # (make and the compilers under the Verilator build)
    _pid, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    text = Path(log).read_text(errors="replace")
    if expired.is_set():
        text += "\nwall-clock time-out\n"
        with open(log, "a") as handle:
            handle.write("\nwall-clock time-out\n")
        return -1, text, usage.ru_utime + usage.ru_stime
    return proc.returncode, text, usage.ru_utime + usage.ru_stime


def build(key, out, env, threads, opt):
    flist, top, params = key
    objdir = out / "obj" / build_name(key)
    objdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "-CFLAGS", opt, "-j", str(threads),
           "-f", str(ROOT / flist), "--top-module", top, "-Mdir", str(objdir)]
    cmd += [f"-G{p}" for p in params]
    start = time.time()
    code, text, cpu = measured(cmd, objdir, env, objdir / "build.log")
    seconds = time.time() - start
    with open(objdir / "build.log", "a") as handle:
        handle.write(f"cpu seconds {cpu:.1f}\n")
    binary = objdir / f"V{top}"
    if code != 0 or not binary.exists():
        return key, None, first_error(text), cpu, seconds
    return key, binary, "", cpu, seconds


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
    code, text, cpu = measured(cmd, rundir, env, rundir / "run.log", timeout)
    ok = passed(code, text) and data.exists()
    with open(rundir / "run.log", "a") as handle:
        handle.write(f"cpu seconds {cpu:.1f}\ncoverage run {'passed' if ok else 'failed'}\n")
    return test, ok, time.time() - start, cpu, data, rundir / "run.log"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--builds", type=int, default=4, help="builds at a time")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--opt", default=OPT_DEFAULT, help="C++ optimization of the builds")
    parser.add_argument("--only", default="", help="run only the tests whose names match")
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
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]

    # Builds of every testbench and parameter set, the largest first, then the
    # census builds. The report ignores the census's hit counts. The tests of a
    # build start as soon as it is done.
    keys = sorted({build_key(t) for t in tests}, key=source_size, reverse=True) + CENSUS_KEYS
    build_failures = []
    failures = []
    known = []
    datafiles = []
    censuses = []
    cpu = {"build": 0.0, "run": 0.0, "census": 0.0, "merge": 0.0}
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.builds) as builder, \
         concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runner:
        threads = max(1, args.jobs // args.builds)
        builds = [builder.submit(build, k, out, env, threads, args.opt) for k in keys]
        runs = []
        for done in concurrent.futures.as_completed(builds):
            key, binary, error, build_cpu, build_seconds = done.result()
            cpu["build"] += build_cpu
            if binary is None:
                build_failures.append((key, error))
                print(f"BUILD-FAIL {key[1]} {' '.join(key[2])} ({key[0]}): {error}", flush=True)
                for test in tests:
                    if build_key(test) == key:
                        failures.append(test["name"])
                        print(f"NOT RUN    {test['name']:24s} its testbench did not build", flush=True)
                continue
            print(f"BUILT      {build_name(key):32s} {build_seconds:7.1f} s  cpu {build_cpu:7.1f} s",
                  flush=True)
            if key in CENSUS_KEYS:
                census = out / f"census_{key[1]}.dat"
                if census.exists():
                    census.unlink()
                _code, _text, census_cpu = measured(
                    [str(binary), f"+verilator+coverage+file+{census}"], binary.parent, env,
                    binary.parent / "census.log")
                cpu["census"] += census_cpu
                if census.exists():
                    censuses.append(census)
                else:
                    print(f"census run of {key[1]} wrote no coverage data")
                    build_failures.append((key, "no census data"))
                continue
            runs += [runner.submit(run, t, binary, out, env, args.timeout)
                     for t in tests if build_key(t) == key]
        for job in concurrent.futures.as_completed(runs):
            test, ok, seconds, run_cpu, data, log = job.result()
            cpu["run"] += run_cpu
            if ok:
                state = "PASS"
                datafiles.append(data)
            elif test["known"]:
                state = "KNOWN-FAIL"
                known.append(test["name"])
            else:
                state = "FAIL"
                failures.append(test["name"])
            print(f"{state:10s} {test['name']:24s} {seconds:7.1f} s  cpu {run_cpu:7.1f} s  {log}",
                  flush=True)
    print(f"builds and runs took {time.time() - start:.0f} s")

    # Merge the passing runs only
    merged = out / "merged.dat"
    if merged.exists():
        merged.unlink()
    if datafiles:
        cmd = ["verilator_coverage", "--write", str(merged), *map(str, datafiles)]
        code, text, cpu["merge"] = measured(cmd, out, None, out / "merge.log")
        if code != 0 or not merged.exists():
            print(text)
            print("merge failed")
            return 1
    print(f"cpu seconds: builds {cpu['build']:.0f}, runs {cpu['run']:.0f}, "
          f"census runs {cpu['census']:.0f}, merge {cpu['merge']:.0f}, "
          f"total {sum(cpu.values()):.0f} ({sum(cpu.values()) / 60:.1f} min)")

    print(f"coverage runs: {len(datafiles)} merged, {len(failures)} failed or not run, "
          f"{len(known)} known failures, {len(build_failures)} testbenches that did not build, "
          f"{len(missing)} test lists missing")
    if not datafiles or len(censuses) != len(CENSUS_KEYS):
        print("no coverage report: nothing to merge")
        return 1
    report = subprocess.run([sys.executable, str(ROOT / "dv" / "coverage" / "report.py"),
                             str(merged), *[f"--census={c}" for c in censuses]])
    return 1 if failures or build_failures or report.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
