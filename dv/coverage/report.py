#!/usr/bin/env python3
"""Line, branch and cover-point table of the RTL from merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
KNOWN_TYPES = ("line", "branch", "user")

# Each block is gated on its own: the first scope whose RTL or testbench
# folder holds a file takes it
SCOPES = [
    ("scheduler", ("rtl/mcs/", "dv/mcs/")),
    ("Catalpa-PTS", ("rtl/", "dv/")),
]


def scope_of(file):
    for name, prefixes in SCOPES:
        if file.startswith(prefixes):
            return name
    raise ParseError(f"{file}: in no coverage scope")


class ParseError(Exception):
    pass


def parse_ranges(text):
    """'12,15-17' gives {12, 15, 16, 17}."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ParseError(f"bad line range {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_points(path, points, spans, counted=True):
    """Coverage points of the rtl/ and dv/ files, summed over instances and runs."""
    lines = Path(path).read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ParseError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ParseError(f"{path}:{number}: cannot parse line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                raise ParseError(f"{path}:{number}: field without value")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ParseError(f"{path}:{number}: field {key} missing")
        if fields["t"] not in KNOWN_TYPES:
            raise ParseError(f"{path}:{number}: unexpected point type {fields['t']}")
        source = Path(fields["f"]).resolve()
        try:
            rel = source.relative_to(ROOT)
        except ValueError:
            continue
        # Lines and branches of the RTL, and the cover properties of the RTL and of the
        # testbench's checkers
        if rel.parts[0] != "rtl" and not (rel.parts[0] == "dv" and fields["t"] == "user"):
            continue
        ident = (str(rel), int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"])
        points[ident] += int(match.group(2)) if counted else 0
        spans[ident] = spans.get(ident, set()) | parse_ranges(fields.get("S", fields["l"]))


def read_exclusions(path):
    """Each line: file, selector (* | case | cover:NAME | line ranges), reason."""
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not words[2].strip():
            raise ParseError(f"{path}:{number}: an exclusion needs a file, a selector and a reason")
        selector = words[1]
        if selector not in ("*", "case") and not selector.startswith("cover:"):
            parse_ranges(selector)
        rules.append({"file": words[0], "selector": selector, "reason": words[2].strip(),
                      "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(ident, rules):
    file, line, _column, kind, comment = ident
    for rule in rules:
        if rule["file"] != file:
            continue
        selector = rule["selector"]
        hit = (selector == "*" or
               (selector == "case" and kind == "line" and comment == "case") or
               (selector.startswith("cover:") and kind == "user" and comment == selector[6:]) or
               (selector[0].isdigit() and line in parse_ranges(selector)))
        if hit:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--census", action="append", default=[],
                        help="data whose points count, but never as hit (repeatable)")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions"))
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    try:
        points = defaultdict(int)
        spans = {}
        read_points(args.data, points, spans)
        for census in args.census:
            read_points(census, points, spans, counted=False)
        rules = read_exclusions(args.exclusions)
    except (OSError, ParseError) as error:
        print(f"coverage report: {error}")
        return 1
    if not points:
        print("coverage report: no RTL coverage points in the data")
        return 1

    # Per file: lines (a line is hit when every block on it was hit) and branches
    line_state = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    covers = []
    dropped = 0
    for ident, count in sorted(points.items()):
        if excluded(ident, rules):
            dropped += 1
            continue
        file, line, _column, kind, comment = ident
        if kind == "line":
            for number in spans[ident]:
                line_state[file][number] = line_state[file].get(number, True) and count > 0
        elif kind == "branch":
            branches[file][0] += count > 0
            branches[file][1] += 1
        else:
            covers.append((file, line, comment, count))

    # One table and one gate per block
    failed = []
    for scope, _prefixes in SCOPES:
        files = sorted(f for f in set(line_state) | set(branches) if scope_of(f) == scope)
        print(f"{scope}")
        print(f"{'file':32s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
        totals = [0, 0, 0, 0]
        for file in files:
            lines_hit = sum(line_state[file].values())
            lines_all = len(line_state[file])
            branch_hit, branch_all = branches[file]
            totals = [totals[0] + lines_hit, totals[1] + lines_all,
                      totals[2] + branch_hit, totals[3] + branch_all]
            print(f"{file:32s} {lines_hit:>7d}/{lines_all:<7d} {percent(lines_hit, lines_all):6.1f} "
                  f"{branch_hit:>7d}/{branch_all:<7d} {percent(branch_hit, branch_all):6.1f}")
        line_pct = percent(totals[0], totals[1])
        branch_pct = percent(totals[2], totals[3])
        print(f"{'total':32s} {totals[0]:>7d}/{totals[1]:<7d} {line_pct:6.1f} "
              f"{totals[2]:>7d}/{totals[3]:<7d} {branch_pct:6.1f}")

        scope_covers = [c for c in covers if scope_of(c[0]) == scope]
        missed = [c for c in scope_covers if c[3] == 0]
        print(f"cover points: {len(scope_covers) - len(missed)} of {len(scope_covers)} hit")
        for file, line, name, _count in missed:
            print(f"  not hit: {name} ({file}:{line})")
        print()

        if not files:
            failed.append(f"{scope}: no RTL coverage points")
        if line_pct < args.target:
            failed.append(f"{scope}: line coverage {line_pct:.1f}% below {args.target:.0f}%")
        if branch_pct < args.target:
            failed.append(f"{scope}: branch coverage {branch_pct:.1f}% below {args.target:.0f}%")
        if missed:
            failed.append(f"{scope}: {len(missed)} cover points not hit")

    # Exclusions
    print(f"exclusions: {dropped} points left out by {len(rules)} rules")
    stale = [r for r in rules if r["used"] == 0]
    for rule in rules:
        print(f"  {rule['file']} {rule['selector']}: {rule['used']} points, {rule['reason']}")
    for rule in stale:
        print(f"  {rule['where']}: exclusion matches no point")
    if stale:
        failed.append(f"{len(stale)} exclusions match nothing")
    for reason in failed:
        print(f"FAIL: {reason}")
    if not failed:
        print("coverage PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
