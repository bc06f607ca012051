#!/usr/bin/env python3
"""Check the layout of make pnr or make pnr-mcs against the sign-off gate and print its figures.

Exits 2 when a report or one of its sections is missing or holds a line that
cannot be read, 1 when the layout misses the gate, and 0 otherwise.
"""

import argparse
import json
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
CORNERS = {"wc": "slow (WC)", "bc": "fast (BC)"}

# Endpoints of Catalpa-PTS left untimed on purpose, with the constraint that
# cuts them: rst_ni is asynchronous and only feeds this synchronizer (false path)
DEFAULT_UNCONSTRAINED = ["u_rst_ctrl.u_blk_sync.sync_q[0]$_DFF_PN0_/D"]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def metrics(path, keys):
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: data[key] for key in keys}


def endpoint_slacks(path):
    """Slack rows of a report_checks -format end report, by path group."""
    text = read(path)
    groups = {}
    group = None
    row = re.compile(rf"^(\S+)(?: \(\S+\))?\s+{NUMBER}\s+{NUMBER}\s+({NUMBER}) \((MET|VIOLATED)\)$")
    for number, line in enumerate(text.splitlines(), 1):
        head = re.match(r"^(?:max|min)_delay/(?:setup|hold) group (\S+)$", line)
        if head:
            group = head.group(1)
            groups[group] = []
            continue
        if not line.strip() or re.match(r"^\s+Required\s+Actual$", line) or line.startswith("Endpoint ") or re.match(r"^-+$", line):
            continue
        match = row.match(line)
        if not match or group is None:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        groups[group].append((match.group(1), float(match.group(2))))
    if "clk_i" not in groups or not groups["clk_i"]:
        raise ReportError(f"{path}: no clk_i path group")
    if "asynchronous" not in groups or not groups["asynchronous"]:
        raise ReportError(f"{path}: no asynchronous (reset) path group")
    return groups


def reset_checks(path):
    """Worst recovery and removal slack from report_check_types -verbose."""
    text = read(path)
    found = {}
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M):
        if not block.strip():
            continue
        kind = re.search(r"\((recovery|removal) check against", block)
        slack = re.search(rf"^\s+({NUMBER})\s+slack \((?:MET|VIOLATED)\)$", block, re.M)
        if not kind or not slack:
            raise ReportError(f"{path}: a path without a recovery or removal check and slack")
        value = float(slack.group(1))
        found[kind.group(1)] = min(value, found.get(kind.group(1), value))
    for kind in ("recovery", "removal"):
        if kind not in found:
            raise ReportError(f"{path}: no {kind} check")
    return found


def port_path(path, port_from, port_to):
    """Slack of the min and max path between two port buses."""
    text = read(path)
    found = {}
    label = f"{port_from} to {port_to}"
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M):
        if not block.strip():
            continue
        kind = re.search(r"^Path Type: (min|max)$", block, re.M)
        slack = re.search(rf"^\s+({NUMBER})\s+slack \((?:MET|VIOLATED)\)$", block, re.M)
        start = re.search(rf"^Startpoint: {re.escape(port_from)}\[", block, re.M)
        end = re.search(rf"^Endpoint: {re.escape(port_to)}\[", block, re.M)
        if not (kind and slack and start and end):
            raise ReportError(f"{path}: a path that is not {label} with a slack")
        found[kind.group(1)] = float(slack.group(1))
    for kind in ("min", "max"):
        if kind not in found:
            raise ReportError(f"{path}: no {kind} path from {label}")
    return found


def drc_count(path):
    """Violations in a detailed-route DRC report (empty when clean)."""
    count = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        if re.match(r"^\s*violation type:", line):
            count += 1
        elif line.strip() and not re.match(r"^\s*(srcs:|bbox|congestion information:|comment:)", line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


def wiring(path):
    text = read(path)
    faults = re.search(r"^wiring faults (\d+)$", text, re.M)
    routed = re.search(r"^design routed ([01])$", text, re.M)
    if not faults or not routed:
        raise ReportError(f"{path}: no wiring fault count or routed flag")
    return int(faults.group(1)), routed.group(1) == "1"


def clear_sources(path):
    """Pin counts by the source of register clears and presets."""
    sources = []
    for number, line in enumerate(read(path).splitlines(), 1):
        match = re.match(r"^(\d+) (register|tie|port|logic|undriven|several) (\S+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        sources.append((int(match.group(1)), match.group(2), match.group(3)))
    if not any(kind == "register" for _, kind, _ in sources):
        raise ReportError(f"{path}: no clear comes from a register")
    return sources


def constraint_gaps(path, expected):
    """Untimed endpoints and other constraint warnings of check_setup."""
    gaps = []
    unexpected = []
    lines = read(path).splitlines()
    for number, line in enumerate(lines, 1):
        if re.match(r"^Warning: There (?:is|are) \d+ unconstrained endpoints?\.$", line):
            continue
        if line.startswith("  ") and line.strip():
            name = line.strip()
            (gaps if name in expected else unexpected).append(name)
            continue
        if line.strip():
            unexpected.append(line.strip())
    return gaps, unexpected


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="build folder of the layout")
    parser.add_argument("--design", default="cpt_top", help="the flow's design nickname")
    parser.add_argument("--port-path", default="dfi_mc_cmd_i dfi_phy_cmd_o",
                        help="'FROM TO' port buses of the port-to-port path report, or 'none'")
    parser.add_argument("--unconstrained", action="append",
                        help="an endpoint left untimed on purpose (repeat for more), or 'none'")
    parser.add_argument("--macros", type=int, help="number of macros the layout must hold")
    args = parser.parse_args()
    if args.unconstrained is None:
        expected_unconstrained = DEFAULT_UNCONSTRAINED
    else:
        expected_unconstrained = [name for name in args.unconstrained if name != "none"]
    port_buses = None if args.port_path == "none" else args.port_path.split()
    if port_buses is not None and len(port_buses) != 2:
        parser.error("--port-path takes two port names or 'none'")

    flow_tail = Path("asap7") / args.design / "base"
    flow_logs = args.folder / "logs" / flow_tail
    flow_results = args.folder / "results" / flow_tail
    flow_reports = args.folder / "reports" / flow_tail
    signoff = args.folder / "signoff"

    try:
        finish = metrics(
            flow_logs / "6_report.json",
            [
                "finish__design__instance__utilization",
                "finish__design__instance__count__stdcell",
                "finish__design__instance__area__stdcell",
                "finish__design__instance__count__macros",
                "finish__design__instance__area__macros",
                "finish__design__die__area",
            ],
        )
        route = metrics(
            flow_logs / "5_2_route.json",
            ["detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"],
        )
        gds = flow_results / "6_final.gds"
        if not gds.is_file() or gds.stat().st_size == 0:
            raise ReportError(f"{gds}: missing or empty")
        router_drc = drc_count(flow_reports / "5_route_drc.rpt")
        final_drc = drc_count(signoff / "drc.rpt")
        faults, routed = wiring(signoff / "wiring.rpt")
        gaps, unexpected = constraint_gaps(signoff / "check_setup.rpt", expected_unconstrained)
        clears = clear_sources(signoff / "clears.rpt")
        corners = {}
        for tag in CORNERS:
            corners[tag] = {
                "setup": endpoint_slacks(signoff / f"setup_{tag}.rpt"),
                "hold": endpoint_slacks(signoff / f"hold_{tag}.rpt"),
                "reset": reset_checks(signoff / f"reset_{tag}.rpt"),
                "port": port_path(signoff / f"port_paths_{tag}.rpt", *port_buses) if port_buses else None,
                "drv": read(signoff / f"drv_{tag}.rpt").strip(),
            }
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    utilisation = 100.0 * finish["finish__design__instance__utilization"]
    drc_total = router_drc + final_drc + int(route["detailedroute__route__drc_errors"])
    unrouted = faults + (0 if routed else 1)

    print(f"cells          {finish['finish__design__instance__count__stdcell']} standard cells, "
          f"{finish['finish__design__instance__count__macros']} macros")
    print(f"layout         {gds} ({gds.stat().st_size // 1024} KiB)")
    print(f"area           {finish['finish__design__instance__area__stdcell']:.1f} um2 cells, "
          f"{finish['finish__design__instance__area__macros']:.1f} um2 macros, "
          f"die {finish['finish__design__die__area']:.1f} um2")
    print()
    print(f"{'corner':10} {'setup':>8} {'hold':>8} {'recovery':>9} {'removal':>8} {'DRC':>4} {'unrouted':>8} {'util.':>6}")
    status = 0
    failures = []
    for tag, name in CORNERS.items():
        corner = corners[tag]
        setup = min(s for rows in corner["setup"].values() for _, s in rows)
        hold = min(s for rows in corner["hold"].values() for _, s in rows)
        print(f"{name:10} {setup:8.1f} {hold:8.1f} {corner['reset']['recovery']:9.1f} "
              f"{corner['reset']['removal']:8.1f} {drc_total:4d} {unrouted:8d} {utilisation:5.1f}%")
        if setup < 0 or corner["reset"]["recovery"] < 0:
            failures.append(f"negative setup or recovery slack at the {name} corner")
        if hold < 0 or corner["reset"]["removal"] < 0:
            failures.append(f"negative hold or removal slack at the {name} corner")
        if corner["port"] and min(corner["port"].values()) < 0:
            failures.append(f"negative slack from {port_buses[0]} to {port_buses[1]} at the {name} corner")
        if corner["drv"]:
            failures.append(f"slew, capacitance or fan-out limit violated at the {name} corner")
    print()
    print("slack in ps; setup and hold cover every path group, recovery and removal the reset pins")
    for tag, name in CORNERS.items():
        port = corners[tag]["port"]
        if port:
            print(f"port path      {port_buses[0]} to {port_buses[1]}: "
                  f"{port['max']:.1f} ps max, {port['min']:.1f} ps min ({name})")
    for count, kind, name in clears:
        print(f"clear source   {count:6d} pins from {kind} {name}")
        if kind not in ("register", "tie", "port"):
            failures.append(f"{count} clear or preset pins driven by {kind} {name}")
    for name in gaps:
        print(f"untimed        {name} (false path from rst_ni)")

    macros = int(finish["finish__design__instance__count__macros"])
    if args.macros is not None and macros != args.macros:
        failures.append(f"{macros} macros placed, {args.macros} expected")

    antenna = int(route["detailedroute__antenna__violating__nets"])
    print(f"antenna        {antenna} violating nets")
    if drc_total:
        failures.append(f"{drc_total} design rule violations")
    if antenna:
        failures.append(f"{antenna} nets with antenna violations")
    if unrouted:
        failures.append(f"{faults} wiring faults, design routed: {routed}")
    for name in unexpected:
        failures.append(f"constraint gap: {name}")
    for failure in failures:
        print(f"FAIL: {failure}")
        status = 1
    if status == 0:
        print("\nPASS: routed, clean and timed at both corners")
    return status


if __name__ == "__main__":
    sys.exit(main())
