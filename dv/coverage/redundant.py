#!/usr/bin/env python3
"""Tests of a make coverage run whose points the other passing runs already hit."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from report import ROOT, ParseError, read_points  # noqa: E402


def cpu_seconds(log):
    """The runner's figure, else the simulator's own for a run, else 0."""
    text = log.read_text(errors="replace") if log.exists() else ""
    match = re.search(r"^cpu seconds ([0-9.]+)$", text, re.M) or \
        re.search(r"^- Verilator: cpu ([0-9.]+) s", text, re.M)
    return float(match.group(1)) if match else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="the --out folder of run_coverage.py")
    parser.add_argument("--keep", default="", help="names that are never dropped (a regex)")
    args = parser.parse_args()

    hits = {}
    cost = {}
    build_of = {}
    for data in sorted(Path(args.out).glob("run/*/coverage.dat")):
        name = data.parent.name
        log = data.parent / "run.log"
        text = log.read_text(errors="replace")
        # Logs of older runners carry no verdict line, so their PASSED line decides
        if "coverage run failed" in text or ("coverage run passed" not in text
                                             and not re.search(r"^TEST (.* )?PASSED\s*$", text, re.M)):
            continue
        points = defaultdict(int)
        try:
            read_points(data, points, {})
        except (OSError, ParseError) as error:
            print(f"redundant: {error}")
            return 1
        hits[name] = {ident for ident, count in points.items() if count}
        cost[name] = cpu_seconds(log)
        build_of[name] = Path(text.split()[1]).parent.name
    if not hits:
        print(f"redundant: no passing runs under {args.out}/run")
        return 1
    # Points are keyed to this tree's rtl/ and dv/, so data written from
    # another clone has none, and every run would look droppable
    if not any(hits.values()):
        print(f"redundant: no run under {args.out}/run hits a point of {ROOT}; "
              "run the copy of this script in the tree that wrote the data")
        return 1
    build_cost = {b: cpu_seconds(Path(args.out) / "obj" / b / "build.log")
                  for b in set(build_of.values())}

    holders = defaultdict(int)
    for points in hits.values():
        for ident in points:
            holders[ident] += 1
    kept = set(hits)

    def drop(names):
        """Drop the runs if every point they hit is hit by a run that stays."""
        lost = defaultdict(int)
        for name in names:
            for ident in hits[name]:
                lost[ident] += 1
        if any(holders[ident] <= count for ident, count in lost.items()):
            return False
        for ident, count in lost.items():
            holders[ident] -= count
        kept.difference_update(names)
        return True

    protected = {n for n in hits if args.keep and re.search(args.keep, n)}

    # Whole testbenches first, the dearest first, since dropping every run of
    # one also saves its build; then single runs, the dearest first
    dropped_builds = []
    by_build = defaultdict(list)
    for name, build in build_of.items():
        by_build[build].append(name)
    for build in sorted(by_build, key=lambda b: -(build_cost[b] + sum(cost[n] for n in by_build[b]))):
        if not protected & set(by_build[build]) and drop(by_build[build]):
            dropped_builds.append(build)
    for name in sorted(kept, key=lambda n: -cost[n]):
        if name not in protected:
            drop([name])

    saved = 0.0
    for build in dropped_builds:
        saved += build_cost[build]
        print(f"{'build ' + build:40s} {build_cost[build]:8.1f} s  every run of it adds nothing")
    for name in sorted(set(hits) - kept, key=lambda n: (build_of[n], n)):
        saved += cost[name]
        print(f"{name:40s} {cost[name]:8.1f} s  adds nothing ({build_of[name]})")
    for name in sorted(kept):
        print(f"{name:40s} {cost[name]:8.1f} s  kept")
    total = sum(cost.values()) + sum(build_cost.values())
    print(f"{len(hits) - len(kept)} of {len(hits)} passing runs add nothing; "
          f"they and their builds take {saved:.0f} of {total:.0f} cpu seconds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
