#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run them against unit tests."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
UNITS_FILE = ROOT / "dv" / "mutant_units.txt"
WORK = ROOT / "build" / "mutants"
TOTAL_MUTANTS = 30
MINIMUM_SHARE = 2
WRAPPERS = {"top", "cluster"}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "test", "status"]
HEADER = [
    "# Mutants of the unit RTL: deliberate test bugs. Each row is applied only to a",
    "# copy of the RTL under build/mutants/<id>/ and run against its test.",
    "# Drawn by scripts/mutants.py (make mutants UNIT=kn_<unit>); rows are only added.",
    "# A row leaves only when it does not build or its line is gone.",
]

# Fault operators: name, pattern, replacement; tried in a fixed order per line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=[\w\)\]]) & (?=[\w\(~!{])", " | "),
    ("bitor-to-bitand", r"(?<=[\w\)\]]) \| (?=[\w\(~!{])", " & "),
    ("plus-to-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("minus-to-plus", r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    ("invert-condition", None, None),
    ("drop-enable-term", r"\s*&&\s*!?[A-Za-z_][\w\.]*(\[[^\]]*\])?(?=\s*[\)&|;?])", ""),
    ("reset-value-swap", r"<= 1'b([01]);", None),
    ("constant-off-by-one", r"(?<![\w'])(\d+)'d(\d+)\b", None),
]

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|localparam|parameter|genvar|module|endmodule|"
    r"function|endfunction|`|\)|\(|//)")
# Marks a line outside a reset branch, where reset values are not swapped
RESET_FREE = " /*no-reset*/"
# Sizes rather than logic: an operator here changes a replication count, a
# zero pad, a range or a parameter, which either fails to build or gives the
# same netlist. Such sites are never drawn.
REPLICATION_COUNT = re.compile(r"(?=\{([^{},]*)\{)")
RANGE = re.compile(r"\[[^\[\]]*:[^\[\]]*\]")
CLOG2 = re.compile(r"\$clog2\s*\([^()]*(\([^()]*\)[^()]*)*\)")
PARAMETER_OVERRIDE = re.compile(r"^\s*\.[A-Z][A-Z0-9_]*\s*\(")
PARAMETER_LIST = re.compile(r"#\s*\(")
PARAMETER_DECLARATION = re.compile(r"^\s*(localparam|parameter)\b")
CONTROL = re.compile(
    r"\bif\b|\bcase\b|\?|(state|valid|ready|fsm|busy|full|empty|pending|grant|count|done|"
    r"credit|lock)\w*\s*(<=|=)", re.IGNORECASE)


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: cannot parse table row: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def unit_of(path):
    return path.stem[len("kn_"):].split("_")[0]


def unit_files():
    files = {}
    for path in sorted((ROOT / "rtl").glob("kn_*.v")):
        unit = unit_of(path)
        if unit not in WRAPPERS:
            files.setdefault(unit, []).append(path)
    return files


def size_spans(code):
    """Character spans of a line that hold sizes, not logic."""
    spans = [match.span(1) for match in REPLICATION_COUNT.finditer(code)]
    spans += [match.span() for match in RANGE.finditer(code)]
    spans += [match.span() for match in CLOG2.finditer(code)]
    return spans


def code_lines(path, parameters=False):
    """Lines inside module bodies, without comments, declarations and, unless
    asked for, parameters."""
    result = []
    in_block_comment = False
    in_reset = False
    in_parameters = False
    in_parameter_declaration = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code.split("/*", 1)[1]
            code = code.split("/*", 1)[0]
        code = code.split("//", 1)[0]
        # Parameter lists of instances and parameter declarations, which may
        # run over several lines. Shares still count them, as they did when
        # the first rows were drawn.
        if not parameters:
            if in_parameters:
                in_parameters = not re.match(r"^\s*\)", code)
                continue
            if PARAMETER_LIST.search(code):
                in_parameters = not re.search(r"\)\s*[A-Za-z_]\w*\s*\(", code) and \
                    not code.rstrip().endswith(");")
                continue
            if in_parameter_declaration or PARAMETER_DECLARATION.match(code):
                in_parameter_declaration = ";" not in code
                continue
            if PARAMETER_OVERRIDE.match(code):
                continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
            in_reset = True
        elif re.search(r"\belse\b|\balways\b", code):
            in_reset = False
        if not code.strip() or DECLARATION.match(code) or re.search(r"\bfor\s*\(", code):
            continue
        result.append((number, text, code if in_reset else code + RESET_FREE))
    return result


def mutate(text, code, operator):
    """Return the mutated line, or None if the operator does not apply."""
    name, pattern, replacement = operator
    outside_reset = code.endswith(RESET_FREE)
    code = code[:len(code) - len(RESET_FREE)] if outside_reset else code
    if name == "invert-condition":
        return None if "rst_n" in code else invert_condition(text, code)
    if name == "reset-value-swap" and outside_reset:
        return None
    sizes = size_spans(code)
    match = next((m for m in re.finditer(pattern, code)
                  if not any(m.start() < high and low < m.end() for low, high in sizes)), None)
    if not match:
        return None
    start, end = match.span()
    if name == "reset-value-swap":
        new = "<= 1'b1;" if match.group(1) == "0" else "<= 1'b0;"
    elif name == "constant-off-by-one":
        width, value = int(match.group(1)), int(match.group(2))
        changed = value + 1 if value + 1 < (1 << width) else value - 1
        new = f"{width}'d{changed}"
    else:
        new = replacement
    return text[:start] + new + text[end:]


def invert_condition(text, code):
    """Wrap the condition of the line's if statement in !( )."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end():position]
                return text[:match.end()] + "!(" + condition + "))" + text[position + 1:]
    return None


def line_hash(*words):
    return int(hashlib.sha256(":".join(map(str, words)).encode()).hexdigest(), 16)


def random_source(unit):
    """A fixed byte stream per unit, so that shuf draws the same lines every time."""
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{unit}.bin"
    stream = b"".join(hashlib.sha256(f"kennet-fmi-{unit}-{i}".encode()).digest()
                      for i in range(8192))
    path.write_bytes(stream)
    return path


def shuf(candidates, count, source):
    if count <= 0 or not candidates:
        return []
    text = "\n".join(candidates) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.split()


def unit_tests():
    result = subprocess.run(["make", "-s", "-C", str(ROOT), "--no-print-directory",
                             "print-unit-tests"], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("mutants: cannot list the unit tests: " + result.stderr.strip())
    return result.stdout.split()


def test_for_file(path, unit, tests):
    """The first test of a file's own part (kn_loc_walk.v: test-loc-walk-*, then
    test-walk-*), else the first test of its unit."""
    part = path.stem[len(f"kn_{unit}"):].lstrip("_").split("_")[0]
    prefixes = [f"test-{unit}-{part}-", f"test-{part}-"] if part else []
    prefixes.append(f"test-{unit}-")
    for prefix in prefixes:
        for test in tests:
            if test.startswith(prefix) or test == prefix.rstrip("-"):
                return test
    return ""


def draw(unit_name, test_override, extra=0, only_file=""):
    """Draw the unit's share of rows, plus extra rows for a unit whose RTL has
    changed since its share was drawn. With only_file the rows come from that
    file alone, which may lie in a wrapper or in the library."""
    unit = unit_name[len("kn_"):] if unit_name.startswith("kn_") else unit_name
    files = unit_files()
    if only_file:
        path = ROOT / only_file
        if not path.exists():
            sys.exit(f"mutants: no RTL file {only_file}")
        files.setdefault(unit, [])
        files[unit] = [path]
    if unit not in files:
        sys.exit(f"mutants: no RTL file rtl/kn_{unit}.v")
    rows = read_table()
    total_lines = sum(len(code_lines(p, True)) for paths in files.values() for p in paths)
    unit_lines = sum(len(code_lines(p, True)) for p in files[unit])
    share = max(MINIMUM_SHARE, round(TOTAL_MUTANTS * unit_lines / total_lines))
    existing = [row for row in rows if row["unit"] == f"kn_{unit}"]
    missing = extra if only_file else max(0, share - len(existing)) + extra
    print(f"mutants: kn_{unit} has {unit_lines} of {total_lines} code lines, share {share}, "
          f"{len(existing)} drawn, {missing} to draw")
    if missing <= 0:
        return 0

    tests = unit_tests()
    test_of = {str(path.relative_to(ROOT)): test_override or test_for_file(path, unit, tests)
               for path in files[unit]}
    untested = [name for name, test in test_of.items() if not test]
    if untested:
        sys.exit(f"mutants: no unit test yet for {' '.join(untested)} (test-{unit}-* or "
                 "test-<part>-*), so none is drawn")

    # Candidate lines, split into control and data pools
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = [], []
    for path in files[unit]:
        relative = str(path.relative_to(ROOT))
        for number, text, code in code_lines(path):
            if (relative, str(number)) in taken:
                continue
            if not any(mutate(text, code, op) for op in OPERATORS):
                continue
            (control if CONTROL.search(code) else data).append(f"{relative}:{number}")

    source = random_source(unit)
    control_count = (missing + 1) // 2
    picked = shuf(control, control_count, source)
    picked += shuf(data, missing - len(picked), source)
    if len(picked) < missing:
        picked += shuf([c for c in control if c not in picked], missing - len(picked), source)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for item in picked:
        relative, number = item.rsplit(":", 1)
        code = next(c for n, t, c in code_lines(ROOT / relative) if n == int(number))
        text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        applicable = [op for op in OPERATORS if mutate(text, code, op)]
        operator = applicable[line_hash(relative, number) % len(applicable)]
        new = mutate(text, code, operator)
        rows.append({
            "id": f"M{next_id:03d}", "unit": f"kn_{unit}", "file": relative, "line": number,
            "old": text.strip(), "new": new.strip(), "operator": operator[0],
            "test": test_of[relative],
            "status": "drawn"})
        print(f"  M{next_id:03d} {relative}:{number} {operator[0]}")
        next_id += 1
    write_table(rows)
    return 0


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in ["rtl", "dv", "tools", "scripts", "syn", "flow", "Makefile"]:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name, symlinks=True)
        elif source.exists():
            shutil.copy2(source, folder / name)


def keep_trimmed(source, target, limit=1 << 20):
    """Copy a file, keeping its first and last megabyte only. A checker that
    fires every cycle until the watchdog can write gigabytes of log."""
    size = source.stat().st_size
    if size <= 2 * limit:
        shutil.copy2(source, target)
        return
    with open(source, "rb") as reader, open(target, "wb") as writer:
        writer.write(reader.read(limit))
        writer.write(f"\n... {size - 2 * limit} bytes left out ...\n".encode())
        reader.seek(size - limit)
        writer.write(reader.read(limit))


def run_test(folder, test, timeout):
    """Run one test in a copy; return its status word and reason. The copy is
    removed afterwards and only its test log and result are kept beside it
    (folder.log, folder.result), because every copy holds its own simulator
    build of several hundred megabytes."""
    # The copy's make must not take the caller's variables, such as BUILD
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD")}
    subprocess.run(["make", "-s", "--no-print-directory", "-C", str(folder), test,
                    f"BUILD={folder / 'build'}", f"TEST_TIMEOUT={timeout}"],
                   capture_output=True, text=True, env=environment)
    test_folder = folder / "build" / "test" / test
    for name in ["log", "result"]:
        kept = folder.parent / f"{folder.name}.{name}"
        if kept.exists():
            kept.unlink()
        if (test_folder / name).exists():
            keep_trimmed(test_folder / name, kept)
    shutil.rmtree(folder)
    result_file = folder.parent / f"{folder.name}.result"
    if not result_file.exists():
        return "FAIL", "nobuild (no test result)"
    status, _, reason = (result_file.read_text().strip().split(" ", 2) + ["", ""])[:3]
    return status, reason


def run_baseline(test, timeout, results):
    """Run a catching test on the unchanged design, or take its result from a
    test run of this tree (make test, as CI runs it just before)."""
    if results:
        result_file = Path(results) / test / "result"
        if result_file.exists():
            status, _, reason = (result_file.read_text().strip().split(" ", 2) + ["", ""])[:3]
            return test, (status, reason or f"taken from {result_file}")
    folder = WORK / "baseline" / test
    copy_tree(folder)
    return test, run_test(folder, test, timeout)


def run_one(row, timeout):
    folder = WORK / row["id"]
    copy_tree(folder)
    target = folder / row["file"]
    if not target.exists():
        shutil.rmtree(folder)
        return row, "GONE", "file removed"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = " ".join(row["old"].split())
    if number > len(lines) or " ".join(lines[number - 1].split()) != old:
        # Code moved by an edit above it: the row follows its text when that
        # text stands exactly once in the file. Spacing inside a line is not
        # compared, so reformatting keeps a row.
        matches = [i + 1 for i, text in enumerate(lines) if " ".join(text.split()) == old]
        if len(matches) != 1:
            shutil.rmtree(folder)
            return row, "GONE", "line changed"
        number = matches[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    status, reason = run_test(folder, row["test"], timeout)
    if status == "PASS":
        return row, "SURVIVED", ""
    if "nobuild" in reason:
        return row, "NOBUILD", reason
    if "timeout" in reason or "cannot run" in reason:
        return row, "NOKILL", reason
    return row, "KILLED", reason


def run(jobs, timeout, only_unit, baseline_results):
    rows = read_table()
    listed = []
    if UNITS_FILE.exists():
        for line in UNITS_FILE.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                listed.append(words[0] if words[0].startswith("kn_") else "kn_" + words[0])
    selected = [row for row in rows if row["unit"] in listed
                and (not only_unit or row["unit"] == only_unit)]
    if not selected:
        print("mutants: no row belongs to a unit listed in dv/mutant_units.txt; none ran")
        print("0 killed, 0 survived, 0 nobuild, 0 gone, 0 not killed by time-out")
        return 0

    # Each catching test must pass on the design as it is, or its kills mean nothing
    tests = sorted({row["test"] for row in selected})
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline = dict(pool.map(lambda t: run_baseline(t, timeout, baseline_results), tests))
    if baseline_results:
        taken = [t for t in tests if (Path(baseline_results) / t / "result").exists()]
        print(f"mutants: {len(taken)} of {len(tests)} baselines taken from {baseline_results}")
    broken = [test for test, (status, _) in baseline.items() if status != "PASS"]
    for test in broken:
        print(f"mutants: {test} fails without any mutant ({baseline[test][1]}), "
              "so its rows are not run")
    selected = [row for row in selected if row["test"] not in broken]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, status, reason in pool.map(lambda r: run_one(r, timeout), selected):
            print(f"{status:9s} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"{row['operator']} ({row['test']}) {reason}".rstrip())
            results.append((row, status, reason))

    WORK.mkdir(parents=True, exist_ok=True)
    with open(WORK / "results.tsv", "w") as handle:
        for row, status, reason in results:
            handle.write(f"{row['id']}\t{status}\t{reason}\n")
    count = {s: sum(1 for _, status, _ in results if status == s)
             for s in ["KILLED", "SURVIVED", "NOBUILD", "GONE", "NOKILL"]}
    survivors = [row["id"] for row, status, _ in results if status == "SURVIVED"]
    if survivors:
        print("survivors: " + " ".join(survivors))
    leaving = [row["id"] for row, status, _ in results if status in ("NOBUILD", "GONE")]
    if leaving:
        print("rows that leave the table (make mutants-prune): " + " ".join(leaving))
    print(f"{count['KILLED']} killed, {count['SURVIVED']} survived, {count['NOBUILD']} nobuild, "
          f"{count['GONE']} gone, {count['NOKILL']} not killed by time-out")
    return 1 if broken else 0


def prune():
    results = WORK / "results.tsv"
    if not results.exists():
        sys.exit("mutants: run make mutants-ci first")
    leaving = set()
    for line in results.read_text().splitlines():
        identifier, status = line.split("\t")[:2]
        if status in ("NOBUILD", "GONE"):
            leaving.add(identifier)
    rows = read_table()
    write_table([row for row in rows if row["id"] not in leaving])
    print(f"mutants: {len(leaving)} rows removed: {' '.join(sorted(leaving))}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", default="")
    draw_parser.add_argument("--extra", type=int, default=0,
                             help="rows beyond the share, for RTL changed since it was drawn")
    draw_parser.add_argument("--file", default="",
                             help="draw only from this RTL file (with --extra)")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--unit", default="")
    run_parser.add_argument("--baseline", default="",
                            help="folder of test results to take the baselines from")
    commands.add_parser("prune")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        return draw(arguments.unit, arguments.test, arguments.extra, arguments.file)
    if arguments.command == "run":
        return run(arguments.jobs, arguments.timeout, arguments.unit, arguments.baseline)
    return prune()


if __name__ == "__main__":
    sys.exit(main())
