#!/usr/bin/env python3
"""Draw mutant lines with shuf and append rows to the mutant table.

Rows already in the table are kept; a new draw only adds rows for units that
have none yet. Each row names the unit test that must catch it.
"""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = "id\tunit\tfile\tline\tkind\ttest\told\tnew\n"

# Fixed operator list, tried in a random order until one applies to the line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("plus_to_minus", r"(?<!\+)\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-:])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("xor_to_or", r"(?<![~^])\^(?![~^])", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|en|stall|flush|busy|full|empty|"
                           r"err|req|ack|grant|pending|start|done|last|first)\w*", re.IGNORECASE)


def candidate_lines(path):
    lines = path.read_text().splitlines()
    result = []
    depth = 0
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0].strip()
        # Assertion macros and system tasks may span lines: skip until their parentheses close
        if depth > 0 or code.startswith("`") or "assert" in code or "cover" in code or "$" in code:
            depth = max(0, depth + code.count("(") - code.count(")"))
            continue
        if not code:
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|"
                    r"endmodule|function|endfunction|end|begin|else\s*begin|for|genvar)\b", code):
            continue
        if re.search(r"\bif\s*\(!?rst_ni\)", code):
            continue
        if not re.search(r"(<=|=|if\s*\(|case\s*\()", code):
            continue
        if any(outside_brackets(code, pattern) for _, pattern, _ in OPERATORS):
            result.append((number, text))
    return result


def outside_brackets(code, pattern):
    """Matches of pattern that do not sit inside a [...] select or width."""
    spans = []
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        spans.append(depth)
    return [m for m in re.finditer(pattern, code) if spans[m.start()] == 0]


def mutate(text, rng):
    code, sep, comment = text.partition("//")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        matches = outside_brackets(code, pattern)
        # Skip the assignment operator itself and widths such as [7:0]
        matches = [m for m in matches if not re.match(r"\s*=", code[m.end():m.end() + 1] or " ")
                   or name in ("eq_to_ne", "ne_to_eq")]
        if not matches:
            continue
        m = rng.choice(matches)
        new_code = code[:m.start()] + replacement + code[m.end():]
        if new_code != code:
            return name, new_code + sep + comment
    return None, None


def shuf(items, count):
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--unit", action="append", required=True,
                        help="unit=count=test, e.g. cfc=4=cfc_unit")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default="rtl", help="folder of the block's RTL")
    parser.add_argument("--prefix", default="cpt_", help="module prefix of the block")
    parser.add_argument("--add", action="store_true",
                        help="draw for units that already have rows, to replace rows that left")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines()[1:] if table.exists() else []
    have_units = {r.split("\t")[1] for r in rows}
    next_id = max([int(r.split("\t")[0][1:]) for r in rows], default=0) + 1
    rng = random.Random(args.seed)
    added = []
    for spec in args.unit:
        unit, count, test = spec.split("=")
        if unit in have_units and not args.add:
            print(f"{unit}: rows exist, not drawn again")
            continue
        rtl = ROOT / args.rtl
        files = sorted(set(rtl.glob(f"{args.prefix}{unit}.sv")) |
                       set(rtl.glob(f"{args.prefix}{unit}_*.sv")))
        pool = [(f, n, t) for f in files for n, t in candidate_lines(f)]
        control = [c for c in pool if CONTROL_WORDS.search(c[2])]
        data = [c for c in pool if not CONTROL_WORDS.search(c[2])]
        want = int(count)
        picks = shuf(control, min(len(control), (want + 1) // 2))
        picks += shuf(data, min(len(data), want - len(picks)))
        for path, number, text in picks:
            _, new = mutate(text, rng)
            if new is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            added.append(f"M{next_id:02d}\t{unit}\t{path.relative_to(ROOT)}\t{number}\t{kind}\t"
                         f"{test}\t{text.strip()}\t{new.strip()}")
            next_id += 1
    with table.open("a" if rows else "w") as handle:
        if not rows:
            handle.write(HEADER)
        for row in added:
            handle.write(row + "\n")
    print(f"added {len(added)} rows to {table}")


if __name__ == "__main__":
    sys.exit(main())
