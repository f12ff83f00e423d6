#!/usr/bin/env python3
"""Copy the RTL twice, as gold and as gate with one row of dv/mutants.tsv applied."""

import argparse
import shutil
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "test", "status"]


def find_row(table, identifier):
    for line in table.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"make_gate: cannot parse table row: {line}")
        row = dict(zip(COLUMNS, fields))
        if row["id"] == identifier:
            return row
    sys.exit(f"make_gate: no row {identifier} in {table}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    root = Path(arguments.root)
    out = Path(arguments.out)
    row = find_row(root / "dv" / "mutants.tsv", arguments.id)

    for side in ("gold", "gate"):
        folder = out / side / "rtl"
        if folder.exists():
            shutil.rmtree(folder)
        shutil.copytree(root / "rtl", folder)

    # The row is found by its text; a line that moved is reported, not refused
    target = out / "gate" / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = " ".join(row["old"].split())
    if number > len(lines) or " ".join(lines[number - 1].split()) != old:
        found = [n for n, text in enumerate(lines, start=1) if " ".join(text.split()) == old]
        if len(found) != 1:
            sys.exit(f"make_gate: {row['id']}: the line of {row['file']}:{number} is gone")
        print(f"make_gate: {row['id']}: line moved from {number} to {found[0]}")
        number = found[0]

    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    print(f"make_gate: {row['id']} applied to gate/{row['file']}:{number}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
