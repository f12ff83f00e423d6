#!/usr/bin/env python3
"""Copy the top-level testbench with its test dispatch cut to the tests of one build.

Verilator inlines every task at every call, so a build of all tests gives one
initial block of over a million lines of C++ that the compiler takes many
minutes over. Each coverage build therefore keeps only some dispatch arms:
either the tests of a fixed list that share the build's defines (--keep), or
one hash group of all tests (--groups). Prints the kept test names.
"""

import argparse
import os
import re
import zlib

ARM = re.compile(r'^(\s*)"(\w+)":\s*test_\w+\(\);')
CALL = "$(call TOP_TEST,"


def group_of(name, groups):
    return zlib.crc32(name.encode()) % groups


def split_outside(text, separator):
    """Split a make expression at the separators outside parentheses."""
    parts = [""]
    depth = 0
    for char in text:
        if (char.isspace() if separator == " " else char == separator) and depth == 0:
            parts.append("")
            continue
        depth += char == "("
        depth -= char == ")"
        parts[-1] += char
    return [part.strip() for part in parts]


def top_rules(paths):
    """Every top-level test rule: make name -> (testbench test, build words)."""
    rules = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read().replace("\\\n", " ")
        start = text.find(CALL)
        while start >= 0:
            depth = 1
            end = start + len(CALL)
            while depth and end < len(text):
                depth += text[end] == "("
                depth -= text[end] == ")"
                end += 1
            arguments = split_outside(text[start + len(CALL):end - 1], ",")
            if len(arguments) < 3:
                raise SystemExit(f"trim_tb: cannot read the rule at {path}: {text[start:end]}")
            words = arguments[3] if len(arguments) > 3 else ""

            # Plusargs change the run only, the rest (defines, sizes) the build
            build_words = " ".join(sorted(word for word in split_outside(words, " ")
                                          if word and not word.startswith("+")))
            rules[arguments[0]] = (arguments[2], build_words)
            start = text.find(CALL, end)
    return rules


def kept_tests(args):
    if args.groups:
        return None
    rules = top_rules(args.rules)
    unknown = [name for name in args.keep.split() + [args.name] if name not in rules]
    if unknown:
        raise SystemExit(f"trim_tb: no top-level test rule for {' '.join(unknown)}")
    words = rules[args.name][1]
    return sorted({rules[name][0] for name in args.keep.split() if rules[name][1] == words}
                  | {rules[args.name][0]})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", help="file list of the testbench")
    parser.add_argument("--out", help="folder of the copy; without it only the kept tests are printed")
    parser.add_argument("--test", help="the +test= name of the run (with --groups)")
    parser.add_argument("--groups", type=int, help="keep the hash group of --test out of this many")
    parser.add_argument("--keep", help="make names of the top-level tests of the run")
    parser.add_argument("--name", help="make name of this test (with --keep)")
    parser.add_argument("--rules", nargs="*", default=[], help="makefiles with the top-level test rules")
    args = parser.parse_args()
    if bool(args.groups) == bool(args.keep):
        raise SystemExit("trim_tb: give either --groups or --keep")
    if args.groups and not args.test:
        raise SystemExit("trim_tb: --groups needs --test")
    if args.keep and not (args.name and args.rules):
        raise SystemExit("trim_tb: --keep needs --name and --rules")

    keep = kept_tests(args)
    if args.out is None:
        print(" ".join(keep or []))
        return
    if not args.list:
        raise SystemExit("trim_tb: --out needs --list")

    source = os.path.dirname(os.path.realpath(args.list))
    os.makedirs(args.out, exist_ok=True)
    group = group_of(args.test, args.groups) if args.groups else None
    kept = []
    arms = set()
    for name in sorted(os.listdir(source)):
        if not name.endswith((".sv", ".svh")):
            continue
        with open(os.path.join(source, name)) as handle:
            lines = handle.read().split("\n")
        for index, line in enumerate(lines):
            match = ARM.match(line)
            if not match:
                continue
            arms.add(match.group(2))
            if keep is None:
                wanted = group_of(match.group(2), args.groups) == group
            else:
                wanted = match.group(2) in keep
            if wanted:
                kept.append(match.group(2))
            else:
                lines[index] = match.group(1) + "// " + line.strip()
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines))
    missing = sorted(set(keep or [args.test]) - arms)
    if missing:
        raise SystemExit(f"trim_tb: no dispatch arm for {' '.join(missing)} in {source}")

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
