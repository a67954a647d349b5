#!/usr/bin/env python3
"""Line, branch and cover-point figures of each block of rtl/ from verilator_coverage output.

Lines come from the lcov export of the merged data, branches and the test
plans' cover points from the merged data file itself, and the annotated
sources give the text that dv/coverage_exclusions.txt selects by. A block is
a top file list (rtl/lh_isac.f, rtl/lh_aoa.f), and its cover points are those
of <top>_cover. Files that more than one block lists are counted once, on a
shared line of their own. Exits 1 when a block or the shared line is below
the target in lines or branches, a block has no data or no cover point, a
cover point has a zero count, an input is missing or a line of any input
cannot be parsed.
"""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

# Verilator marks the arms of if, else if, else, case and ?: with these
# comments, some as line points and some as branch points
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

errors = []


def error(message):
    errors.append(message)
    print(f"error: {message}")


def read_info(path):
    """Per file, the count of each line."""
    lines = defaultdict(dict)
    current = None
    with open(path) as info:
        for number, text in enumerate(info, 1):
            text = text.rstrip("\n")
            if text.startswith("TN:") or text in ("end_of_record", ""):
                if text == "end_of_record":
                    current = None
                continue
            if text.startswith("SF:"):
                current = text[3:]
                lines[current]
                continue
            match = re.fullmatch(r"DA:(\d+),(\d+)", text)
            if match and current:
                line = int(match[1])
                lines[current][line] = lines[current].get(line, 0) + int(match[2])
                continue
            # Branch records of the export are per line of a branch body, so
            # branches are taken from the data file instead
            if re.fullmatch(r"BRDA:\d+,\d+,[A-Za-z_]+,(\d+|-)", text) and current:
                continue
            if re.fullmatch(r"(BRF|BRH|LF|LH):\d+", text) and current:
                continue
            error(f"{path}:{number}: cannot parse '{text}'")
    return lines


def read_annotated(path):
    """Source text of an annotated file, indexed from line 1."""
    source = [None]
    with open(path) as annotated:
        header = annotated.readline().rstrip("\n")
        if "verilator_coverage annotation" not in header:
            error(f"{path}: no annotation header")
            return source
        for number, text in enumerate(annotated, 2):
            text = text.rstrip("\n")
            match = re.fullmatch(r"[ %~]\d{6,} (.*)", text)
            if match:
                source.append(match[1])
            elif text.startswith("        ") or text.strip() == "":
                source.append(text[8:])
            else:
                error(f"{path}:{number}: cannot parse '{text}'")
                source.append("")
    return source


def read_exclusions(path):
    """Rows of (file pattern, selector, reason, line number)."""
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split(" | ")
            if len(fields) < 3:
                error(f"{path}:{number}: expected 'file | selector | reason'")
                continue
            pattern, reason = fields[0].strip(), fields[-1].strip()
            selector = " | ".join(fields[1:-1]).strip()
            if not reason:
                error(f"{path}:{number}: exclusion without a reason")
                continue
            rows.append((pattern, selector, reason, number))
    return rows


def region_lines(source, start):
    """Lines from a `ifndef SYNTHESIS to its `else or `endif."""
    depth = 0
    for line in range(start, len(source)):
        word = source[line].strip().split(" ")[0]
        if word in ("`ifdef", "`ifndef"):
            depth += 1
        elif word == "`endif":
            depth -= 1
            if depth == 0:
                return range(start, line + 1)
        elif word == "`else" and depth == 1:
            return range(start, line + 1)
    return None


def select(source, selector):
    """Excluded lines and branch kinds (None for every kind) of one selector."""
    picked = []
    if selector == "`ifndef SYNTHESIS":
        for line in range(1, len(source)):
            if source[line].strip() == selector:
                region = region_lines(source, line)
                if region is None:
                    error(f"unterminated `ifndef SYNTHESIS at line {line}")
                    continue
                picked += [(covered, None) for covered in region]
        return picked
    match = re.fullmatch(r"function (\w+)", selector)
    if match:
        inside = False
        for line in range(1, len(source)):
            text = source[line].strip()
            if re.match(rf"function\b.*\b{match[1]}\s*\(", text):
                inside = True
            if inside:
                picked.append((line, None))
            if inside and text.startswith("endfunction"):
                inside = False
        return picked
    if selector == "return arm":
        for line in range(1, len(source)):
            text = source[line].strip()
            if re.match(r"if \(.*\)\s*return\b", text):
                picked.append((line, "if"))
            elif re.match(r"[^()]*:\s*return\b", text):
                picked.append((line, None))
        return picked
    match = re.fullmatch(r"(line|branch ([a-z_]+)): (.+)", selector)
    if not match:
        error(f"unknown selector '{selector}'")
        return picked
    kind = match[2]
    for line in range(1, len(source)):
        if source[line].strip() == match[3].strip():
            picked.append((line, kind))
    return picked


def read_data(path):
    """Branch points per file as {(line, column, kind): count}, and the count
    of each cover point by its cover page, both summed over instances."""
    branches = defaultdict(lambda: defaultdict(int))
    points = defaultdict(lambda: defaultdict(int))
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                error(f"{path}:{number}: cannot parse a coverage record")
                continue
            keys = {}
            for field in match[1].split("\001")[1:]:
                name, _, value = field.partition("\002")
                keys[name] = value
            if not all(name in keys for name in ("f", "l", "n", "t", "o")):
                error(f"{path}:{number}: coverage record without file, line, column, type or comment")
                continue
            count = int(match[2])
            if keys["t"] == "user":
                # A parameterized module gets a suffix on its page name
                page = keys.get("page", "").split("__")[0]
                if page.endswith("_cover"):
                    points[page][keys["o"]] += count
            elif keys["o"] in BRANCH_KINDS:
                branches[keys["f"]][(int(keys["l"]), int(keys["n"]), keys["o"])] += count
    return branches, points


def read_lists(paths):
    """Files and -f lists named directly by each file list, following the -f
    lines, with every list read once."""
    lists = {}
    pending = list(paths)
    while pending:
        path = pending.pop(0)
        if path in lists:
            continue
        files, included = [], []
        lists[path] = (files, included)
        if not os.path.isfile(path):
            error(f"missing file list {path}")
            continue
        with open(path) as file_list:
            for text in file_list:
                text = text.strip()
                if text.startswith("-f "):
                    included.append(text[3:].strip())
                elif text and not text.startswith("-"):
                    files.append(text)
        pending += included
    return lists


def list_units(lists, paths):
    """Unit of each file, from the file lists that name it directly."""
    units = {}
    for path in sorted(paths, key=lambda name: name.endswith("lh_isac.f")):
        unit = os.path.basename(path)[3:-2]
        for name in lists[path][0]:
            units.setdefault(name, unit)
    return units


def list_files(lists, path, seen=None):
    """Files of a file list, following its -f lines."""
    seen = set() if seen is None else seen
    if path in seen:
        return []
    seen.add(path)
    files, included = lists[path]
    files = list(files)
    for name in included:
        files += list_files(lists, name, seen)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--info", required=True, help="lcov export of the merged data")
    parser.add_argument("--data", required=True, help="merged coverage data file")
    parser.add_argument("--annotated", required=True, help="annotated source folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--units", nargs="*", default=[], help="file lists that give each file's unit")
    parser.add_argument("--blocks", nargs="+", required=True, help="top file list of each block")
    parser.add_argument("--tests", nargs="*", default=[], help="per-test data files that must exist")
    parser.add_argument("--known-fails", help="listed failing tests, whose runs stop before writing data")
    args = parser.parse_args()

    # A listed failing test is named here and left out, with or without data,
    # because its checks did not all pass. A missing file of any other test is
    # an error.
    listed = set()
    if args.known_fails and os.path.isfile(args.known_fails):
        with open(args.known_fails) as handle:
            listed = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    tests = []
    for path in args.tests:
        name = os.path.splitext(os.path.basename(path))[0]
        if name in listed:
            print(f"not counted: {name} (listed failure)")
        else:
            tests.append(path)

    missing = [path for path in [args.info, args.data, args.exclusions] + tests if not os.path.isfile(path)]
    if not os.path.isdir(args.annotated):
        missing.append(args.annotated)
    for path in missing:
        error(f"missing {path}")
    if args.info in missing or args.data in missing or args.exclusions in missing:
        return 1

    lines = read_info(args.info)
    branches, points = read_data(args.data)
    files = sorted(path for path in lines if path.startswith(args.prefix))
    if not files:
        error(f"no file under {args.prefix} in {args.info}")
        return 1
    basenames = defaultdict(set)
    for path in lines:
        basenames[os.path.basename(path)].add(path)

    # Source text of each file, from the annotated copy
    sources = {}
    for path in files:
        if len(basenames[os.path.basename(path)]) > 1:
            error(f"two annotated files would share the name {os.path.basename(path)}")
            continue
        annotated = os.path.join(args.annotated, os.path.basename(path))
        if not os.path.isfile(annotated):
            error(f"missing annotated source {annotated}")
            continue
        sources[path] = read_annotated(annotated)

    # Exclusions
    excluded = defaultdict(dict)
    print("Exclusions")
    for pattern, selector, reason, number in read_exclusions(args.exclusions):
        # Lines and branches taken out, and how many of them had a count
        taken = [0, 0, 0, 0]
        matched = False
        for path in files:
            if not fnmatch.fnmatch(path, pattern) or path not in sources:
                continue
            for line, kind in select(sources[path], selector):
                matched = True
                if kind is None:
                    excluded[path][line] = None
                    if line in lines[path]:
                        taken[0] += 1
                        taken[1] += lines[path][line] > 0
                    arms = [count for point, count in branches[path].items() if point[0] == line]
                else:
                    excluded[path].setdefault(line, set())
                    if excluded[path][line] is not None:
                        excluded[path][line].add(kind)
                    arms = [count for point, count in branches[path].items() if point[0] == line and point[2] == kind]
                taken[2] += len(arms)
                taken[3] += sum(1 for count in arms if count > 0)
        print(
            f"  {pattern} | {selector}: {taken[0]} lines ({taken[1]} hit), "
            f"{taken[2]} branches ({taken[3]} hit)\n      {reason}"
        )
        if not matched:
            error(f"{args.exclusions}:{number}: '{selector}' matches no line of {pattern}")

    # Figures per file and unit
    lists = read_lists(args.units + args.blocks)
    units = list_units(lists, args.units)
    rows = []
    unit_sums = defaultdict(lambda: [0, 0, 0, 0])
    for path in files:
        skip = excluded[path]
        line_points = [count for line, count in lines[path].items() if not (line in skip and skip[line] is None)]
        branch_points = [
            count
            for (line, _, kind), count in branches[path].items()
            if not (line in skip and (skip[line] is None or kind in skip[line]))
        ]
        figures = [
            sum(1 for count in line_points if count > 0),
            len(line_points),
            sum(1 for count in branch_points if count > 0),
            len(branch_points),
        ]
        rows.append((path, figures))
        unit = units.get(path, "other")
        unit_sums[unit] = [total + value for total, value in zip(unit_sums[unit], figures)]

    def show(name, figures):
        line_hit, line_total, branch_hit, branch_total = figures
        print(
            f"  {name:32s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f}%"
            f"   {branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):6.1f}%"
        )

    print("\nFile                               lines                    branches")
    for path, figures in sorted(rows, key=lambda row: percent(row[1][0], row[1][1])):
        show(path, figures)
    if units:
        print("\nUnit                               lines                    branches")
        for unit in sorted(unit_sums):
            show(unit, unit_sums[unit])
    total = [sum(figures[index] for _, figures in rows) for index in range(4)]
    print()
    show("total " + args.prefix, total)

    # Blocks: each file of rtl/ belongs to the one block that lists it, or to
    # the shared line when more than one block lists it
    blocks = [os.path.basename(path)[:-2] for path in args.blocks]
    owners = defaultdict(set)
    for name, path in zip(blocks, args.blocks):
        for listed in list_files(lists, path):
            owners[listed].add(name)
    groups = {name: [0, 0, 0, 0] for name in blocks + ["shared"]}
    members = defaultdict(list)
    for path, figures in rows:
        if not owners[path]:
            error(f"{path} is in no block's file list")
            continue
        group = "shared" if len(owners[path]) > 1 else next(iter(owners[path]))
        groups[group] = [sum_value + value for sum_value, value in zip(groups[group], figures)]
        members[group].append(os.path.basename(path))
    print("\nBlock                              lines                    branches")
    for name in blocks + ["shared"]:
        show(name, groups[name])
    print(f"  shared files: {' '.join(sorted(members['shared'])) or 'none'}")

    # Cover points of each block's test plan
    for name in blocks:
        page = f"v_user/{name}_cover"
        print(f"\nCover points of {page}")
        for point in sorted(points[page]):
            count = points[page][point]
            print(f"  {point:36s} {count:10d}{'   NOT HIT' if count == 0 else ''}")

    # Verdict per block, then the shared line
    failed = bool(errors)
    print("\nVerdict")
    for name in blocks + ["shared"]:
        line_hit, line_total, branch_hit, branch_total = groups[name]
        faults = []
        if line_total == 0 or branch_total == 0:
            faults.append("no line or branch data")
        else:
            if percent(line_hit, line_total) < args.target:
                faults.append(f"lines {percent(line_hit, line_total):.1f}% below {args.target:.0f}%")
            if percent(branch_hit, branch_total) < args.target:
                faults.append(f"branches {percent(branch_hit, branch_total):.1f}% below {args.target:.0f}%")
        text = f"lines {line_hit} of {line_total}, branches {branch_hit} of {branch_total}"
        if line_total and branch_total:
            text += f" ({percent(line_hit, line_total):.1f}%, {percent(branch_hit, branch_total):.1f}%)"
        if name != "shared":
            page = f"v_user/{name}_cover"
            unhit = [point for point in sorted(points[page]) if points[page][point] == 0]
            if not points[page]:
                faults.append(f"no cover point of {page}")
            elif unhit:
                faults.append(f"{len(unhit)} cover points not hit: {' '.join(unhit)}")
            text += f", cover points {len(points[page]) - len(unhit)} of {len(points[page])} hit"
        print(f"  {name}: {text}: {'FAILED (' + '; '.join(faults) + ')' if faults else 'passed'}")
        failed = failed or bool(faults)
    if errors:
        print(f"  {len(errors)} errors in the inputs, see above")
    print("COVERAGE FAILED" if failed else "COVERAGE PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
