#!/usr/bin/env python3
"""Update the line column of mutant rows whose text moved within its file.

A row whose text is found exactly once in its file gets that line number. A
row whose text is gone, or found more than once, is reported and left alone.
"""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main():
    table = ROOT / (sys.argv[1] if len(sys.argv) > 1 else "dv/mutants/mutants.tsv")
    lines = table.read_text().splitlines()
    keys = lines[0].split("\t")
    out = [lines[0]]
    problems = 0
    for line in lines[1:]:
        row = dict(zip(keys, line.split("\t")))
        text = (ROOT / row["file"]).read_text().splitlines()
        hits = [n for n, t in enumerate(text, 1) if t.split() == row["old"].split()]
        if len(hits) == 1:
            if str(hits[0]) != row["line"]:
                print(f"{row['id']}: line {row['line']} -> {hits[0]}")
            row["line"] = str(hits[0])
        elif int(row["line"]) <= len(text) and text[int(row["line"]) - 1].split() == row["old"].split():
            pass
        else:
            print(f"{row['id']}: text {'gone' if not hits else 'ambiguous'} in {row['file']}")
            problems += 1
        out.append("\t".join(row[k] for k in keys))
    table.write_text("\n".join(out) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
