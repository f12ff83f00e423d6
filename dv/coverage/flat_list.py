#!/usr/bin/env python3
"""Write a file list again with its nested lists inlined and every path made absolute.

Verilator names a source by the path it was reached through, so a unit bench's
RTL file would be named dv/units/<unit>/../../../rtl/... and fall under the
configuration's coverage_off pattern for the benches.
"""

import os
import sys


def flatten(path, out, seen):
    base = os.path.dirname(os.path.realpath(path))
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] in ("-F", "-f"):
                inner = os.path.realpath(os.path.join(base, words[1]))
                if inner not in seen:
                    seen.add(inner)
                    flatten(inner, out, seen)
            elif line.startswith("+incdir+"):
                for folder in line[len("+incdir+"):].split("+"):
                    if folder:
                        out.append("+incdir+" + os.path.realpath(os.path.join(base, folder)))
            elif line.startswith(("+", "-")):
                out.append(line)
            else:
                out.append(os.path.realpath(os.path.join(base, line)))


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: flat_list.py FILE_LIST OUTPUT")
    lines = []
    flatten(sys.argv[1], lines, {os.path.realpath(sys.argv[1])})
    with open(sys.argv[2], "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
