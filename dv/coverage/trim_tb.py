#!/usr/bin/env python3
"""Copy the top-level testbench with its test dispatch cut to one group of tests.

Verilator inlines every task at every call, so a build of all tests gives one
initial block of over a million lines of C++ that the compiler takes many
minutes over. Each coverage build keeps only the dispatch arms of its group.
Prints the file list of the copy.
"""

import argparse
import os
import re
import shutil
import zlib

ARM = re.compile(r'^(\s*)"(\w+)":\s*test_\w+\(\);')


def group_of(name, groups):
    return zlib.crc32(name.encode()) % groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="file list of the testbench")
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True, help="the +test= name to keep with its group")
    parser.add_argument("--groups", type=int, required=True)
    args = parser.parse_args()

    source = os.path.dirname(os.path.realpath(args.list))
    os.makedirs(args.out, exist_ok=True)
    group = group_of(args.test, args.groups)
    kept = []
    found = False
    for name in sorted(os.listdir(source)):
        if not name.endswith((".sv", ".svh")):
            continue
        with open(os.path.join(source, name)) as handle:
            lines = handle.read().split("\n")
        for index, line in enumerate(lines):
            match = ARM.match(line)
            if not match:
                continue
            if match.group(2) == args.test:
                found = True
            if group_of(match.group(2), args.groups) == group:
                kept.append(match.group(2))
            else:
                lines[index] = match.group(1) + "// " + line.strip()
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines))
    if not found:
        raise SystemExit(f"trim_tb: no dispatch arm for test '{args.test}' in {source}")

    # The file list of the copy: the testbench's own files from the copy, the rest as they were
    lines = []
    with open(args.list) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                path = os.path.realpath(os.path.join(source, line[len("+incdir+"):]))
                if path == source:
                    lines.append("+incdir+" + args.out)
                lines.append("+incdir+" + path)
            elif line.startswith(("-F ", "-f ")):
                lines.append(line[:2] + " " + os.path.realpath(os.path.join(source, line[3:].strip())))
            elif line.startswith("+"):
                lines.append(line)
            elif os.path.exists(os.path.join(args.out, line)):
                lines.append(os.path.join(args.out, line))
            else:
                lines.append(os.path.realpath(os.path.join(source, line)))
    with open(os.path.join(args.out, "tb.f"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(" ".join(sorted(kept)))


if __name__ == "__main__":
    main()
