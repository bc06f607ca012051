#!/usr/bin/env python3
"""Summarize the synthesis and timing reports of make synth.

Exits 2 when a report or one of its sections is missing or cannot be read,
1 when setup or hold slack is negative, and 0 otherwise.
"""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{name}: missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{name}: empty")
    return text


def field(text, name, key):
    match = re.search(rf"^{re.escape(key)}\s+({NUMBER})\s*$", text, re.M)
    if not match:
        raise ReportError(f"{name}: no '{key}' line")
    return float(match.group(1))


def synthesis_summary(folder):
    results = read(folder, "results.rpt")
    summary = {
        "cells": int(field(results, "results.rpt", "cells")),
        "registers": int(field(results, "results.rpt", "registers")),
        "area": field(results, "results.rpt", "area"),
        "setup_wns": field(results, "results.rpt", "worst slack"),
        "setup_tns": field(results, "results.rpt", "total negative slack"),
    }

    cells = read(folder, "cells.rpt")
    rows = re.findall(rf"^\s+(\d+)\s+({NUMBER})\s+(\S+)\s*$", cells, re.M)
    if not rows:
        raise ReportError("cells.rpt: no cell rows")
    by_cell = {name: (int(count), float(area)) for count, area, name in rows if name != "cells"}
    summary["flops"] = sum(c for n, (c, _) in by_cell.items() if n.startswith("DFF"))
    summary["latches"] = sum(c for n, (c, _) in by_cell.items() if n.startswith(("DHL", "DLL")))
    macro = ("fakeram", "fakeregfile")
    summary["macros"] = sum(c for n, (c, _) in by_cell.items() if n.startswith(macro))
    summary["macro_area"] = sum(a for n, (_, a) in by_cell.items() if n.startswith(macro))
    counted = sum(c for c, _ in by_cell.values())
    if counted != summary["cells"]:
        raise ReportError(f"cells.rpt: rows add up to {counted}, results.rpt says {summary['cells']}")
    return summary


def endpoints(folder, name):
    text = read(folder, name)
    rows = re.findall(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)\s*$", text, re.M)
    if not rows:
        raise ReportError(f"{name}: no endpoint lines")
    return [(end, float(slack), start) for end, slack, start in rows]


def path_levels(folder):
    """Logic levels of each endpoint in the full path report."""
    text = read(folder, "paths.rpt")
    levels = {}
    blocks = re.split(r"^(?=Endpoint )", text, flags=re.M)
    for block in blocks:
        head = re.match(r"Endpoint (\S+), slack", block)
        if not head:
            continue
        cells = re.findall(r"-> \S+ \((\S+)\)", block)
        if not cells:
            raise ReportError(f"paths.rpt: no cells on the path to {head.group(1)}")
        # The first arc is the launching register
        levels[head.group(1)] = len(cells) - 1
    if not levels:
        raise ReportError("paths.rpt: no paths")
    return levels


def estimate_slack(folder):
    text = read(folder, "estimate.rpt")
    slacks = [float(s) for s in re.findall(rf"^Path from .*, slack ({NUMBER})\s*$", text, re.M)]
    if not slacks:
        raise ReportError("estimate.rpt: no paths")
    return min(slacks)


def port_paths(folder):
    text = read(folder, "port_paths.rpt")
    match = re.search(rf"^Endpoint (\S+), slack ({NUMBER})", text, re.M)
    if not match:
        raise ReportError("port_paths.rpt: no path from dfi_mc_cmd_i to dfi_phy_cmd_o")
    return match.group(1), float(match.group(2))


def sta_value(folder, name, key):
    text = read(folder, name)
    match = re.search(rf"^{re.escape(key)}\s+({NUMBER})\s*$", text, re.M)
    if not match:
        raise ReportError(f"{name}: no '{key}' line")
    return float(match.group(1))


def sta_endpoints(folder, name):
    text = read(folder, name)
    rows = re.findall(rf"^(\S+)(?: \(\S+\))?\s+{NUMBER}\s+{NUMBER}\s+({NUMBER}) \((?:MET|VIOLATED)\)", text, re.M)
    if not rows:
        raise ReportError(f"{name}: no endpoint rows")
    return [(end, float(slack)) for end, slack in rows]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="build folder of make synth")
    parser.add_argument("--paths", type=int, default=10, help="worst endpoints to list")
    parser.add_argument("--port-path", default="DFI cmd mux",
                        help="label of the port-to-port path report, or 'none' for a top without one")
    args = parser.parse_args()

    try:
        summary = synthesis_summary(args.folder)
        setup = endpoints(args.folder, "endpoints.rpt")
        levels = path_levels(args.folder)
        estimate = estimate_slack(args.folder)
        if args.port_path != "none":
            mux_end, mux_slack = port_paths(args.folder)
        sta_setup = sta_value(args.folder, "sta_setup_wns.rpt", "worst slack max")
        sta_hold = sta_value(args.folder, "sta_hold_wns.rpt", "worst slack min")
        sta_hold_tns = sta_value(args.folder, "sta_hold_tns.rpt", "tns min")
        hold = sta_endpoints(args.folder, "sta_hold_bc_end.rpt")
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 2

    print(f"cells          {summary['cells']}")
    print(f"area           {summary['area']:.1f} um2 ({summary['macros']} macros, {summary['macro_area']:.1f} um2)")
    print(f"registers      {summary['registers']} ({summary['flops']} flop cells, {summary['latches']} latches)")
    print(f"setup WNS      {summary['setup_wns']:.1f} ps (slow corner, ideal clock, wires by fan-out)")
    print(f"setup TNS      {summary['setup_tns']:.1f} ps")
    print(f"layout est.    {estimate:.1f} ps (worst slack with estimated wires and clock tree)")
    print(f"setup, no wire {sta_setup:.1f} ps (slow corner, static timing without wires)")
    print(f"hold WNS       {sta_hold:.1f} ps (fast corner, ideal clock, no wires), TNS {sta_hold_tns:.1f} ps")
    if args.port_path != "none":
        print(f"{args.port_path:14s} {mux_slack:.1f} ps at {mux_end}")

    print(f"\nWorst {args.paths} setup endpoints (slow corner)")
    print(f"{'slack':>9} {'levels':>6}  endpoint <- startpoint")
    for end, slack, start in setup[: args.paths]:
        level = levels.get(end)
        level_text = str(level) if level is not None else "-"
        print(f"{slack:9.1f} {level_text:>6}  {end} <- {start}")

    print("\nWorst hold endpoints (fast corner)")
    for end, slack in hold[:5]:
        print(f"{slack:9.1f}  {end}")

    failing = [row for row in setup if row[1] < 0]
    status = 0
    if failing:
        print(f"\nFAIL: {len(failing)} setup endpoint(s) with negative slack")
        status = 1
    if sta_hold < 0:
        print(f"FAIL: hold slack {sta_hold:.1f} ps at the fast corner")
        status = 1
    if summary["latches"]:
        print(f"FAIL: {summary['latches']} latch cells")
        status = 1
    if status == 0:
        print("\nPASS: setup and hold met")
    return status


if __name__ == "__main__":
    sys.exit(main())
