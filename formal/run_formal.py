#!/usr/bin/env python3
"""Run every SymbiYosys task under formal/ and print one row per task."""

import argparse
import concurrent.futures
import configparser
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def sby_tasks(path):
    """Task names and their mode and depth, read from the .sby file."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"\[(\w+)\]\s*", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None and line.strip():
            sections[name].append(line.strip())
    tasks = sections.get("tasks", []) or [""]
    rows = []
    for task in tasks:
        options = {}
        for line in sections.get("options", []):
            if ":" in line.split()[0]:
                prefix, line = line.split(":", 1)
                if prefix.strip() != task:
                    continue
            key, value = line.split(None, 1)
            options[key] = value.strip()
        rows.append((task, options.get("mode", "?"), options.get("depth", "20")))
    return rows


def run(sby, task, out, timeout):
    workdir = out / f"{sby.parent.name}_{task or sby.stem}"
    cmd = ["sby", "-f", str(sby), "-d", str(workdir)] + ([task] if task else [])
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=sby.parent, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=timeout)
        text = proc.stdout
        match = re.search(r"DONE \((\w+), rc=\d+\)", text)
        status = match.group(1) if match else "ERROR"
        if status == "PASS" and proc.returncode != 0:
            status = "ERROR"
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace")
        status = "TIMEOUT"
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{sby.parent.name}_{task or sby.stem}.log").write_text(text)
    return sby, task, status, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    out = Path(args.out).resolve()
    files = sorted((ROOT / "formal").glob("*/*.sby"))
    if not files:
        print("no .sby files under formal/")
        return 1
    jobs = [(sby, task, mode, depth) for sby in files for task, mode, depth in sby_tasks(sby)]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, sby, task, out, args.timeout): (mode, depth)
                   for sby, task, mode, depth in jobs}
        results = []
        for future in futures:
            sby, task, status, seconds = future.result()
            mode, depth = futures[future]
            results.append((sby.parent.name, task, mode, depth, status, seconds))

    print(f"{'harness':12s} {'task':8s} {'mode':7s} {'depth':>5s} {'status':8s} {'time':>8s}")
    for harness, task, mode, depth, status, seconds in results:
        print(f"{harness:12s} {task:8s} {mode:7s} {depth:>5s} {status:8s} {seconds:7.1f}s")
    bad = [r for r in results if r[4] != "PASS"]
    print(f"formal: {len(results) - len(bad)} of {len(results)} tasks passed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
