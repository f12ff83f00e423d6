#!/usr/bin/env python3
"""Merge the coverage runs and judge line, branch and cover-point coverage of the shipped RTL."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

GOAL = 90.0
FIFO_POINT = "fifo_full_each"
# Hierarchy of the engine in the top-level bench, and of a FIFO's cover point below its instance
TOP_PREFIX = "tb.dut."
FIFO_SUFFIX = ".fifo_cover." + FIFO_POINT
# Labelled cover properties count wherever they stand: in the cover files and
# in the checkers, whose own state some of them need
COVER_SOURCES = ("rtl/chk/*_cover.sv", "rtl/chk/*_chk.sv", "dv/tb/tb_cover.svh")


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


# Units of their own, though their names extend kn_cluster, whose file only
# wires the cluster together
OWN_UNITS = ("kn_cluster_req", "kn_cluster_fill")


def unit_names(files):
    """Group each file under the shortest other file name that prefixes it (kn_ctx_event -> kn_ctx)."""
    stems = {os.path.splitext(os.path.basename(name))[0] for name in files}
    units = {}
    for name in files:
        stem = os.path.splitext(os.path.basename(name))[0]
        own = next((unit for unit in OWN_UNITS if stem == unit or stem.startswith(unit + "_")), None)
        owners = [other for other in stems if other != stem and stem.startswith(other + "_")
                  and (own is None or other.startswith(own))]
        unit = min(owners, key=len) if owners else stem
        if os.sep + "lib" + os.sep in name:
            unit = unit + " (library)"
        units[name] = unit
    return units


def parse_points(path):
    """Points of a coverage data file as (fields, count); any other line is an error."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    needed = {"line": ("f", "l", "o"), "branch": ("f", "l", "o"), "user": ("f", "l", "o", "h"),
              "covergroup": ("h",)}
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
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise ValueError(f"{path}:{number}: field without a value: {item[:60]!r}")
                fields[key] = value
            kind = fields.get("t", "")
            if kind not in needed:
                raise ValueError(f"{path}:{number}: unknown point type {kind!r}")
            missing = [key for key in needed[kind] if not fields.get(key)]
            if missing:
                raise ValueError(f"{path}:{number}: {kind} point without {', '.join(missing)}")
            if "l" in fields and not fields["l"].isdigit():
                raise ValueError(f"{path}:{number}: line number {fields['l']!r}")
            if fields.get("S") and not re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", fields["S"]):
                raise ValueError(f"{path}:{number}: line spans {fields['S']!r}")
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


def instance_pattern(text):
    """A FIFO instance pattern as a regular expression: '*' stands for any text, the rest is literal."""
    return re.compile("^" + ".*".join(re.escape(part) for part in text.split("*")) + "$")


def load_exclusions(path, root, errors):
    """Excluded source lines (file from the root, exact line text, reason) and FIFO
    instances that never fill (fifo_full_each, instance pattern below the top level, reason)."""
    excluded = {}
    rows = []
    never_full = []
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
            if name == FIFO_POINT:
                never_full.append((text.strip(), instance_pattern(text.strip()), reason.strip(), number))
                continue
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
    return excluded, rows, never_full


def load_fifo_misses(path, errors):
    """FIFO instances that no listed test fills, each with its written reason:
    an instance pattern below the top level (as in the exclusions) and the reason."""
    rows = []
    if not os.path.exists(path):
        errors.append(f"{path} is missing")
        return rows
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[0].strip() or not fields[1].strip():
                errors.append(f"{path}:{number}: need an instance pattern and a reason, tab separated")
                continue
            text = fields[0].strip()
            rows.append((text, instance_pattern(text), fields[1].strip(), number))
    return rows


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


# Counts that the top-level scoreboard prints at the end of every test, and
# which of them must be above zero summed over the top-level runs
BENCH_COUNTS = (
    (re.compile(r"^cover: DRAM IDs with two reads open (\d+), most reads open on a port (\d+)$"),
     (("dram_id_two_reads_open", (0,)),)),
    (re.compile(r"^cover: cycles of DRAM RREADY low (\d+), host RREADY low (\d+), "
                r"host BREADY low (\d+)$"),
     (("dram_rready_low", (0,)), ("host_rready_or_bready_low", (1, 2)))),
    (re.compile(r"^cover: host read bursts ending on a 4 KB boundary (\d+)$"),
     (("host_burst_to_4k", (0,)),)),
)


def bench_counts(top_tests, runs, errors):
    """Sum the scoreboard's printed counts over the top-level runs; a run without them is an error."""
    sums = defaultdict(int)
    for test in top_tests:
        try:
            with open(os.path.join(runs, test, "log"), errors="replace") as handle:
                lines = handle.read().split("\n")
        except OSError:
            errors.append(f"{test}: no log to read its cover counts from")
            continue
        for pattern, names in BENCH_COUNTS:
            found = [pattern.match(line.strip()) for line in lines]
            found = [match for match in found if match]
            if not found:
                errors.append(f"{test}: no line '{pattern.pattern}' in its log")
                continue
            for name, groups in names:
                sums[name] += sum(int(found[-1].group(group + 1)) for group in groups)
    return sums


# Where each unit bench's device under test stands in the top level: the
# tests' name prefix, the path of the unit in the bench, and the unit's
# instance name in kn_top or kn_cluster
BENCH_PLACES = (
    ("test-ctx-", "tb_ctx.ctx.", "u_ctx"),
    ("test-ctx-", "tb_ctx.kmer.", "u_kmer"),
    ("test-occ-", "tb_occ.dut.", "u_occ"),
    ("test-walk-", "tb_walk.dut.", "u_walk"),
    ("test-ocache-", "tb.dut.", "u_ocache"),
    ("test-contig-", "tb_contig.dut.", "u_contig"),
    ("test-dmardec-", "tb_dmardec.dma.", "u_dma"),
    ("test-dmardec-", "tb_dmardec.rdec.", "u_rdec"),
    ("test-mport-", "tb_mport.dut.", "u_mport"),
    ("test-hostret-", "tb_ret.dut.", "u_ret"),
)


def fifo_points(data, errors):
    """FIFO instances of one run and how often each was full, by hierarchy below the bench."""
    try:
        points = parse_points(data)
    except ValueError as problem:
        errors.append(str(problem))
        return {}
    found = {}
    for fields, count in points:
        if fields["t"] != "user" or fields["o"] != FIFO_POINT:
            continue
        hier = fields.get("h", "")
        if "*" in hier or not hier.endswith(FIFO_SUFFIX):
            errors.append(f"{FIFO_POINT}: instance name {hier!r} in {data} is not per instance")
            continue
        found[hier[:-len(FIFO_SUFFIX)]] = count
    return found


def judge_fifos(top_data, unit_data, never_full, listed_rows, out, errors):
    """Judge fifo_full_each per FIFO instance of the top level. An instance counts
    as filled when a top-level run fills it, or when a unit bench fills the FIFO
    at the same place below the unit (BENCH_PLACES). Every other instance must
    match a never-full row or a row of the unfilled list. Returns (missed count,
    listed count, note)."""
    if not top_data:
        errors.append(f"{FIFO_POINT}: no top-level run to count the instances in")
        return 1, 0, "no top-level run"
    hits = defaultdict(int)
    first = {}
    for test, data in top_data:
        for hier, count in fifo_points(data, errors).items():
            if not hier.startswith(TOP_PREFIX):
                errors.append(f"{FIFO_POINT}: {hier} in {test} is outside {TOP_PREFIX}")
                continue
            instance = hier[len(TOP_PREFIX):]
            hits[instance] += count
            if count and instance not in first:
                first[instance] = test
    unit_fills = {}
    for test, data in unit_data:
        for hier, count in fifo_points(data, errors).items():
            for prefix, bench, unit in BENCH_PLACES:
                if count and test.startswith(prefix) and hier.startswith(bench):
                    unit_fills.setdefault(f".{unit}.{hier[len(bench):]}", test)
    by_unit = {}
    for instance in hits:
        if hits[instance]:
            continue
        for place, test in unit_fills.items():
            if ("." + instance).endswith(place):
                by_unit[instance] = test
                break
    owner = {}
    for text, pattern, reason, number in never_full:
        matched = [instance for instance in hits if pattern.match("." + instance)]
        if not matched:
            errors.append(f"never-full row {number} ({text}) matches no FIFO instance")
        for instance in matched:
            owner.setdefault(instance, number)
            if hits[instance] or instance in by_unit:
                where = first.get(instance) or by_unit[instance]
                errors.append(f"{instance} filled in {where}, but row {number} says it never fills")
    listed = {}
    for text, pattern, reason, number in listed_rows:
        matched = [instance for instance in hits if pattern.match("." + instance)]
        if not matched:
            errors.append(f"unfilled FIFO row {number} ({text}) matches no FIFO instance")
        for instance in matched:
            if instance in owner:
                errors.append(f"{instance} is listed unfilled (row {number}) and never full "
                              f"(exclusion row {owner[instance]})")
            elif hits[instance] or instance in by_unit:
                where = first.get(instance) or by_unit[instance]
                errors.append(f"{instance} filled in {where}, but unfilled row {number} lists it")
            else:
                listed.setdefault(instance, number)
    cold = sorted(instance for instance in hits
                  if not hits[instance] and instance not in by_unit and instance not in owner
                  and instance not in listed)
    with open(os.path.join(out, "fifos.txt"), "w") as handle:
        for instance in sorted(hits):
            if hits[instance]:
                state = f"filled on {hits[instance]} cycles, first in {first[instance]}"
            elif instance in by_unit:
                state = f"filled in the unit bench of {by_unit[instance]}"
            elif instance in owner:
                state = f"never full (exclusion row {owner[instance]})"
            elif instance in listed:
                state = f"not filled, listed (unfilled row {listed[instance]})"
            else:
                state = "MISSED"
            handle.write(f"{instance:72} {state}\n")
    top_filled = len([instance for instance in hits if hits[instance]])
    note = (f"{len(hits)} instances: {top_filled} filled at the top level, {len(by_unit)} only in "
            f"unit benches, {len([i for i in hits if i in owner])} never full by design, "
            f"{len(listed)} listed unfilled")
    if cold:
        note += f", {len(cold)} missed: " + ", ".join(cold[:4]) + (", ..." if len(cold) > 4 else "")
    return len(cold), len(listed), note


def read_known_misses(path, errors):
    """Cover points missed for a written reason: label, then the reason"""
    misses = {}
    if not os.path.exists(path):
        errors.append(f"{path} is missing")
        return misses
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            label, _, reason = text.partition(" ")
            if not reason.strip():
                errors.append(f"{path}:{number}: {label} has no reason")
            misses[label] = reason.strip()
    return misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--fifo-misses", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    root = os.path.realpath(args.root)
    os.makedirs(args.out, exist_ok=True)
    errors = []

    # Runs to merge: every passing test must have left its data
    data_files = []
    top_data = []
    unit_data = []
    for test in args.tests:
        folder = os.path.join(args.runs, test)
        data = os.path.join(folder, "coverage.dat")
        status = "FAIL"
        if os.path.exists(os.path.join(folder, "result")):
            with open(os.path.join(folder, "result")) as handle:
                status = handle.read().split()[0]
        if os.path.exists(data) and os.path.getsize(data) > 0:
            data_files.append(data)
            if test.startswith("test-top-"):
                top_data.append((test, data))
            else:
                unit_data.append((test, data))
        elif status == "PASS":
            errors.append(f"{test}: passed but left no coverage data")
        else:
            print(f"coverage: {test} ({status}) left no coverage data and is not merged")
        if status not in ("PASS", "KNOWN"):
            errors.append(f"{test}: {status}")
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
    result = subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                             "--annotate-min", "1", merged], capture_output=True, text=True)
    if result.returncode != 0:
        errors.append("verilator_coverage could not annotate the sources: " +
                      (result.stdout + result.stderr).strip()[:200])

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

    excluded, exclusion_rows, never_full = load_exclusions(args.exclusions, root, errors)
    fifo_misses = load_fifo_misses(args.fifo_misses, errors)
    exclusion_used = defaultdict(int)

    # Line and branch points, merged over parameter sets and instances
    blocks = {}
    branches = {}
    measured = set()
    users = defaultdict(int)
    user_hiers = defaultdict(lambda: defaultdict(int))
    bins = defaultdict(int)
    for fields, count in points:
        kind = fields["t"]
        if kind == "user":
            users[fields["o"]] += count
            user_hiers[fields["o"]][fields["h"]] += count
            continue
        if kind == "covergroup":
            bins[fields["h"]] += count
            continue
        source = os.path.realpath(fields["f"])
        if source not in shipped_set:
            continue
        measured.add(source)
        line = int(fields["l"])
        if (source, line) in excluded:
            exclusion_used[excluded[(source, line)]] += 1
            continue
        key = (source, line, fields.get("n", ""), fields["o"], fields.get("S", ""))
        table = blocks if kind == "line" else branches
        table[key] = max(table.get(key, 0), count)

    for name, line, reason, number in exclusion_rows:
        if exclusion_used[number] == 0:
            errors.append(f"exclusion {name}:{line} (row {number}) matches no coverage point")

    # Figures per file and unit: a line is covered when every block over it ran
    line_state = {}
    for (source, line, _, _, spans), count in blocks.items():
        for covered_line in line_ranges(spans) or {line}:
            key = (source, covered_line)
            line_state[key] = line_state.get(key, True) and count > 0
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), hit in line_state.items():
        per_file[source][0] += hit
        per_file[source][1] += 1
    for (source, _, _, _, _), count in branches.items():
        per_file[source][2] += count > 0
        per_file[source][3] += 1
    measured_units = {units[source] for source in measured}
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for source in shipped:
        per_unit[units[source]] = [a + b for a, b in zip(per_unit[units[source]], per_file[source])]

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def figure_row(name, figures):
        return (f"{name:28} {figures[0]:>7}/{figures[1]:<7} {percent(figures[0], figures[1]):6.1f}% "
                f"{figures[2]:>7}/{figures[3]:<7} {percent(figures[2], figures[3]):6.1f}%")

    report = ["Line and branch coverage of the shipped RTL, merged over "
              f"{len(data_files)} runs (goal {GOAL:.0f}% in all and per unit)", ""]
    report.append(f"{'Unit':28} {'Lines':>15} {'':>7} {'Branches':>15} {'':>7}")
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        figures = per_unit[unit]
        total = [a + b for a, b in zip(total, figures)]
        report.append(figure_row(unit, figures))
        if figures[1] == 0 and figures[3] == 0:
            errors.append(f"unit {unit}: not measured")
            continue
        if percent(figures[0], figures[1]) < GOAL:
            errors.append(f"unit {unit}: line coverage {percent(figures[0], figures[1]):.1f}% "
                          f"is under {GOAL:.0f}%")
        if figures[3] and percent(figures[2], figures[3]) < GOAL:
            errors.append(f"unit {unit}: branch coverage {percent(figures[2], figures[3]):.1f}% "
                          f"is under {GOAL:.0f}%")
    report.append(figure_row("Total", total))
    if percent(total[0], total[1]) < GOAL or percent(total[2], total[3]) < GOAL:
        errors.append(f"shipped RTL: lines {percent(total[0], total[1]):.1f}%, branches "
                      f"{percent(total[2], total[3]):.1f}%, under {GOAL:.0f}%")

    # A file with procedural code and no point, in a unit that was measured,
    # was left out of every build of its unit
    for source in shipped:
        with open(source) as handle:
            procedural = re.search(r"^\s*always\b", handle.read(), re.M)
        if procedural and source not in measured and units[source] in measured_units:
            errors.append(f"{os.path.relpath(source, root)}: not built in any run of its unit")
    report.append(f"Exclusions: {len(exclusion_rows)} lines ({os.path.relpath(args.exclusions, root)})")

    with open(os.path.join(args.out, "files.txt"), "w") as handle:
        for source in shipped:
            handle.write(figure_row(os.path.relpath(source, root), per_file[source]) + "\n")

    # Missed lines and branches, for the annotated sources
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for (source, line), hit in sorted(line_state.items()):
            if not hit:
                handle.write(f"line   {os.path.relpath(source, root)}:{line}\n")
        for (source, line, column, arm, _), count in sorted(branches.items()):
            if count == 0:
                handle.write(f"branch {os.path.relpath(source, root)}:{line}:{column} {arm}\n")

    # Cover points: every written label must be built and hit in some run,
    # and a label ending in _each in every instance, which the builds count
    # apart (--coverage-per-instance)
    report += ["", "Cover points (hits over all runs)"]
    missed_points = 0
    known_points = 0
    known_misses = read_known_misses(os.path.join(root, "dv", "coverage", "known_misses.txt"),
                                     errors)
    labels = cover_labels(root)
    written = set()
    stem_units = {os.path.splitext(os.path.basename(name))[0]: unit for name, unit in units.items()}
    for kind, label, source in labels:
        bound = os.path.basename(source)
        suffix = next((end for end in ("_cover.sv", "_chk.sv") if bound.endswith(end)), None)
        bound = bound[:-len(suffix)] if suffix else ""
        owner = stem_units.get(bound, "top-level scoreboard")
        written.add(label)
        if kind == "bin":
            built = label in bins
            hits = bins.get(label, 0)
        else:
            built = label in users
            hits = users.get(label, 0)
        if not built:
            state, note = "MISSED", "not built in any run"
        elif hits == 0:
            state, note = "MISSED", ""
        elif label == FIFO_POINT:
            missed, unfilled, note = judge_fifos(top_data, unit_data, never_full, fifo_misses,
                                                 args.out, errors)
            state = "MISSED" if missed else "hit   "
            if not missed and unfilled:
                # Every instance is worked out, but some are only listed with their reason
                state = "KNOWN "
                note += f"; listed in {os.path.relpath(args.fifo_misses, root)}"
                known_points += 1
        elif label.endswith("_each") and any("*" in hier for hier in user_hiers[label]):
            state, note = "MISSED", "instances summed by Verilator, so a hit in each is not shown"
        elif label.endswith("_each") and 0 in user_hiers[label].values():
            cold = sorted(hier for hier, count in user_hiers[label].items() if count == 0)
            state = "MISSED"
            note = (f"{len(cold)} of {len(user_hiers[label])} instances never hit: " +
                    ", ".join(cold[:4]) + (", ..." if len(cold) > 4 else ""))
        else:
            state, note = "hit   ", ""
        if state == "MISSED" and label in known_misses:
            state = "KNOWN "
            note = (note + "; " if note else "") + "listed: " + known_misses[label]
            known_points += 1
        missed_points += state == "MISSED"
        report.append(f"  {state} {label:34} {hits:>10}  {owner}" + (f"  ({note})" if note else ""))
    top_tests = [test for test, _ in top_data]
    counts = bench_counts(top_tests, args.runs, errors)
    for _, names in BENCH_COUNTS:
        for name, _ in names:
            state = "hit   " if counts[name] else "MISSED"
            note = ""
            if state == "MISSED" and name in known_misses:
                state = "KNOWN "
                note = "  (listed: " + known_misses[name] + ")"
                known_points += 1
            missed_points += state == "MISSED"
            report.append(f"  {state} {name:34} {counts[name]:>10}  top-level scoreboard (printed)"
                          + note)
    labels_total = len(labels) + sum(len(names) for _, names in BENCH_COUNTS)
    for name in sorted(set(bins) - written):
        errors.append(f"covergroup bin {name} is in the data but in no cover source")

    report.append("")
    with open(os.path.join(args.out, "figures.txt"), "w") as handle:
        handle.write(f"lines {percent(total[0], total[1]):.1f}% ({total[0]}/{total[1]}), "
                     f"branches {percent(total[2], total[3]):.1f}% ({total[2]}/{total[3]}), "
                     f"cover points {labels_total - missed_points - known_points}/{labels_total} "
                     f"hit, {known_points} listed as known misses\n")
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
