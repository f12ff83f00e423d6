#!/usr/bin/env python3
"""Print the layout document's results table from the reports of make pnr."""
import re
import sys
from pathlib import Path

root = Path(__file__).resolve().parent.parent
build = Path(sys.argv[1]) if len(sys.argv) > 1 else root / "build" / "pnr"

# Units in make pnr's list order, with their parameters
text = (root / "flow" / "units.mk").read_text().replace("\\\n", " ")
units = []
parameters = {}
for line in text.splitlines():
    match = re.match(r"PNR_UNITS\s*[:+]=(.*)$", line)
    if match:
        units += match.group(1).split()
    match = re.match(r"PNR_PARAMETERS_(\w+)\s*:=(.*)$", line)
    if match:
        parameters[match.group(1)] = match.group(2).strip()


def number(value):
    return float(value)


rows = []
for unit in units:
    summary = build / unit / "summary.txt"
    report = build / unit / "synth" / "report.txt"
    result = build / unit / "result.txt"
    if not (summary.is_file() and report.is_file() and result.is_file()):
        sys.exit(f"pnr table: no finished run of {unit} in {build}")
    if not result.read_text().startswith(f"{unit}: passed"):
        sys.exit(f"pnr table: {unit} did not pass")
    fields = {}
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) >= 4 and words[1] in ("setup", "hold"):
            fields[(words[0], words[1])] = number(words[3])
        elif len(words) >= 3 and words[1] == "reference_arrival_ps":
            fields[(words[0], "tree")] = number(words[2])
        elif words and words[0] == "hold_buffers":
            fields["hold_buffers"] = int(words[1])
    cells = re.search(r"\[FLOW-040\] (\d+) cells", report.read_text())
    if not cells or len(fields) != 7:
        sys.exit(f"pnr table: incomplete reports for {unit}")
    size = parameters.get(unit, "") or "Full"
    rows.append([unit, size, f"{int(cells.group(1)):,}",
                 f"{fields[('WC', 'setup')]:.0f}", f"{fields[('BC', 'setup')]:.0f}",
                 f"{fields[('WC', 'hold')]:.0f}", f"{fields[('BC', 'hold')]:.0f}",
                 f"{fields[('WC', 'tree')]:.0f}", f"{fields[('BC', 'tree')]:.0f}",
                 f"{fields['hold_buffers']:,}"])

header = [["Unit", "Size", "Cells", "Setup", "Setup", "Hold", "Hold", "Tree", "Tree", "Hold"],
          ["", "", "", "WC", "BC", "WC", "BC", "WC", "BC", "buffers"]]
widths = [max(len(r[i]) for r in header + rows) for i in range(len(header[0]))]
rule = "  ".join("=" * w for w in widths)


def line(cells, right):
    return "  ".join(c.rjust(w) if (right and i >= 2) else c.ljust(w)
                     for i, (c, w) in enumerate(zip(cells, widths))).rstrip()


print(rule)
for h in header:
    print(line(h, False))
print(rule)
for r in rows:
    print(line(r, True))
print(rule)
