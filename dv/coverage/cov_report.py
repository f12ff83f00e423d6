#!/usr/bin/env python3
"""Merge the coverage runs and judge line, branch and cover-point coverage of the shipped RTL."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

GOAL = 90.0
COVER_SOURCES = ("rtl/chk/*_cover.sv", "dv/tb/tb_cover.svh")


def expand_file_list(path, seen=None):
    """Source files of a file list, with -F and -f lists followed (relative to the list)."""
    seen = seen if seen is not None else set()
    files = []
    base = os.path.dirname(path)
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            words = line.split()
            if words[0] in ("-F", "-f"):
                inner = os.path.realpath(os.path.join(base, words[1]))
                if inner not in seen:
                    seen.add(inner)
                    files += expand_file_list(inner, seen)
            elif line.startswith("-"):
                continue
            else:
                files.append(os.path.realpath(os.path.join(base, line)))
    return files


def unit_names(files):
    """Group each file under the shortest other file name that prefixes it (kn_ctx_event -> kn_ctx)."""
    stems = {os.path.splitext(os.path.basename(name))[0] for name in files}
    units = {}
    for name in files:
        stem = os.path.splitext(os.path.basename(name))[0]
        owners = [other for other in stems if other != stem and stem.startswith(other + "_")]
        unit = min(owners, key=len) if owners else stem
        if os.sep + "lib" + os.sep in name:
            unit = unit + " (library)"
        units[name] = unit
    return units


def parse_points(path):
    """Points of a coverage data file as (fields, count); any other line is an error."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line: {line[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def line_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def load_exclusions(path, root, errors):
    """Excluded source lines: file (from the root), exact line text, reason."""
    excluded = {}
    rows = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 3 or not fields[2].strip():
                errors.append(f"{path}:{number}: need file, line text and reason, tab separated")
                continue
            name, text, reason = fields
            source = os.path.realpath(os.path.join(root, name))
            try:
                with open(source) as handle_source:
                    source_lines = handle_source.read().split("\n")
            except OSError:
                errors.append(f"{path}:{number}: no file {name}")
                continue
            wanted = " ".join(text.split())
            found = [index + 1 for index, candidate in enumerate(source_lines)
                     if " ".join(candidate.split()) == wanted]
            if len(found) != 1:
                errors.append(f"{path}:{number}: '{text.strip()}' stands {len(found)} times in {name}")
                continue
            # A function header takes the whole function, down to its endfunction
            last = found[0]
            if wanted.startswith("function "):
                while last < len(source_lines) and not source_lines[last - 1].strip().startswith("endfunction"):
                    last += 1
            for line_number in range(found[0], last + 1):
                excluded[(source, line_number)] = number
            rows.append((name, found[0], reason.strip(), number))
    return excluded, rows


def cover_labels(root):
    """Labels of the cover properties and covergroup bins written in the cover sources."""
    import glob
    labels = []
    for pattern in COVER_SOURCES:
        for source in sorted(glob.glob(os.path.join(root, pattern))):
            with open(source) as handle:
                text = handle.read()
            for match in re.finditer(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M):
                labels.append(("property", match.group(1), os.path.relpath(source, root)))
            group = point = None
            for line in text.split("\n"):
                found = re.match(r"\s*covergroup\s+(\w+)", line)
                if found:
                    group = found.group(1)
                found = re.match(r"\s*(\w+)\s*:\s*coverpoint\b", line)
                if found:
                    point = found.group(1)
                found = re.match(r"\s*bins\s+(\w+)", line)
                if found and group and point:
                    labels.append(("bin", f"{group}.{point}.{found.group(1)}",
                                   os.path.relpath(source, root)))
                if re.match(r"\s*endgroup", line):
                    group = point = None
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    root = os.path.realpath(args.root)
    os.makedirs(args.out, exist_ok=True)
    errors = []

    # Runs to merge: every passing test must have left its data
    data_files = []
    for test in args.tests:
        folder = os.path.join(args.runs, test)
        data = os.path.join(folder, "coverage.dat")
        status = "FAIL"
        if os.path.exists(os.path.join(folder, "result")):
            with open(os.path.join(folder, "result")) as handle:
                status = handle.read().split()[0]
        if os.path.exists(data) and os.path.getsize(data) > 0:
            data_files.append(data)
        elif status == "PASS":
            errors.append(f"{test}: passed but left no coverage data")
        else:
            print(f"coverage: {test} ({status}) left no coverage data and is not merged")
    if not data_files:
        print("coverage: no coverage data")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        print("coverage: verilator_coverage could not merge the runs")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True, text=True)

    try:
        points = parse_points(merged)
    except ValueError as problem:
        print(f"coverage: {problem}")
        return 1

    shipped = expand_file_list(os.path.join(root, "rtl", "kn_top.f"))
    shipped = [name for name in shipped
               if not name.startswith(os.path.join(root, "rtl", "chk") + os.sep)
               and os.sep + "macros" + os.sep not in name]
    shipped_set = set(shipped)
    units = unit_names(shipped)

    excluded, exclusion_rows = load_exclusions(args.exclusions, root, errors)
    exclusion_used = defaultdict(int)

    # Line and branch points, merged over parameter sets and instances
    blocks = {}
    branches = {}
    users = defaultdict(int)
    user_where = {}
    bins = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        source = os.path.realpath(fields.get("f", ""))
        if kind == "user":
            key = (fields.get("o", ""), fields.get("h", ""))
            users[key] += count
            user_where[key] = os.path.relpath(source, root)
            continue
        if kind == "covergroup":
            bins[fields.get("h", "")] += count
            continue
        if source not in shipped_set or kind not in ("line", "branch"):
            continue
        line = int(fields.get("l", "0"))
        if (source, line) in excluded:
            exclusion_used[excluded[(source, line)]] += 1
            continue
        key = (source, line, fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
        table = blocks if kind == "line" else branches
        table[key] = max(table.get(key, 0), count)

    for name, line, reason, number in exclusion_rows:
        if exclusion_used[number] == 0:
            errors.append(f"exclusion {name}:{line} (row {number}) matches no coverage point")

    # Figures per unit: a line is covered when every block over it ran
    line_state = {}
    for (source, line, _, _, spans), count in blocks.items():
        for covered_line in line_ranges(spans) or {line}:
            key = (source, covered_line)
            line_state[key] = line_state.get(key, True) and count > 0
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), hit in line_state.items():
        figures = per_unit[units[source]]
        figures[0] += hit
        figures[1] += 1
    for (source, _, _, _, _), count in branches.items():
        figures = per_unit[units[source]]
        figures[2] += count > 0
        figures[3] += 1
    for source in shipped:
        per_unit[units[source]]

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = ["Line and branch coverage of the shipped RTL, merged over "
              f"{len(data_files)} runs (goal {GOAL:.0f}%)", ""]
    report.append(f"{'Unit':28} {'Lines':>15} {'':>7} {'Branches':>15} {'':>7}")
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        figures = per_unit[unit]
        total = [a + b for a, b in zip(total, figures)]
        report.append(f"{unit:28} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):6.1f}% "
                      f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):6.1f}%")
        if figures[1] == 0:
            errors.append(f"unit {unit}: no line was measured")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report.append(f"{'Total':28} {total[0]:>7}/{total[1]:<7} {line_percent:6.1f}% "
                  f"{total[2]:>7}/{total[3]:<7} {branch_percent:6.1f}%")
    report.append(f"Exclusions: {len(exclusion_rows)} lines ({os.path.relpath(args.exclusions, root)})")

    # Missed lines and branches, for the annotated sources
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for (source, line), hit in sorted(line_state.items()):
            if not hit:
                handle.write(f"line   {os.path.relpath(source, root)}:{line}\n")
        for (source, line, column, arm, _), count in sorted(branches.items()):
            if count == 0:
                handle.write(f"branch {os.path.relpath(source, root)}:{line}:{column} {arm}\n")

    # Cover points: every written label must be built and hit in some run
    report += ["", "Cover points (hits over all runs)"]
    missed_points = 0
    for kind, label, source in cover_labels(root):
        if kind == "bin":
            if label not in bins:
                report.append(f"  MISSED {label:40} not built in any run ({source})")
                missed_points += 1
            continue
        instances = {key: count for key, count in users.items() if key[0] == label}
        if not instances:
            report.append(f"  MISSED {label:40} not built in any run ({source})")
            missed_points += 1
            continue
        hits = sum(instances.values())
        cold = [path for (_, path), count in instances.items() if count == 0]
        if hits == 0:
            report.append(f"  MISSED {label:40} 0")
            missed_points += 1
        elif cold and label.endswith("_each"):
            report.append(f"  MISSED {label:40} {hits} ({len(cold)} of {len(instances)} instances never hit)")
            for path in sorted(cold):
                report.append(f"           {path}")
            missed_points += 1
        else:
            report.append(f"  hit    {label:40} {hits}")
    for name in sorted(bins):
        state = "hit   " if bins[name] > 0 else "MISSED"
        missed_points += bins[name] == 0
        report.append(f"  {state} {name:40} {bins[name]}")

    report.append("")
    if line_percent < GOAL:
        errors.append(f"line coverage {line_percent:.1f}% is under {GOAL:.0f}%")
    if branch_percent < GOAL:
        errors.append(f"branch coverage {branch_percent:.1f}% is under {GOAL:.0f}%")
    if missed_points:
        errors.append(f"{missed_points} cover points missed")
    for problem in errors:
        report.append(f"ERROR {problem}")
    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
