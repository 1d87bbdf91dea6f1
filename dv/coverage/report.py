#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover point report from coverage data
# ============================================================================

import argparse
import collections
import glob
import re
import sys

Point = collections.namedtuple("Point", "file line column kind comment lines count")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def parse_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return frozenset(lines)


def read_points(path):
    points = []
    try:
        text = open(path, encoding="latin-1").read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    if not text or not text[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a Verilator coverage data file")
    for number, line in enumerate(text[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        try:
            points.append(Point(fields["f"], int(fields["l"]), int(fields.get("n", 0)),
                                fields["t"], fields.get("o", ""),
                                parse_lines(fields.get("S"), fields["l"]), int(match.group(2))))
        except (KeyError, ValueError):
            fail(f"{path}:{number}: point without file, line or type")
    return points


def merge_instances(points):
    # Instances of one module share a point, which is hit if any one is
    merged = {}
    for point in points:
        key = (point.file, point.line, point.column, point.kind, point.comment)
        if key in merged:
            merged[key] = merged[key]._replace(count=merged[key].count + point.count)
        else:
            merged[key] = point
    return list(merged.values())


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def read_exclusions(path):
    regions = []
    for number, line in enumerate(open(path).read().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or len(fields[3].split()) < 4:
            fail(f"{path}:{number}: needs file, first line, last line and a reason of a few words")
        file, first, last, reason = fields
        try:
            source = open(file).read().splitlines()
        except OSError:
            fail(f"{path}:{number}: {file} not found")
        starts = [i for i, text in enumerate(source, 1) if first in text]
        if len(starts) != 1:
            fail(f"{path}:{number}: '{first}' found {len(starts)} times in {file}, once needed")
        end = starts[0]
        if last != "-":
            ends = [i for i, text in enumerate(source, 1) if i >= end and last in text]
            if not ends:
                fail(f"{path}:{number}: '{last}' not found after line {end} of {file}")
            end = ends[0]
        regions.append((number, file, range(starts[0], end + 1), reason))
    return regions


# ----------------------------------------------------------------------------
# Units and cover points that must appear
# ----------------------------------------------------------------------------

def module_files(file_lists):
    # Every file of a shipped build that holds a module, and whether it holds
    # procedural code. Verilator counts no continuous assignment or instance,
    # so a file of only those has no coverage point.
    files = {}
    for path in file_lists.split():
        try:
            lines = open(path).read().splitlines()
        except OSError:
            fail(f"file list {path} not found")
        for line in lines:
            line = line.split("//")[0].strip()
            if not line.endswith(".sv"):
                continue
            text = re.sub(r"//.*", "", open(line).read())
            if re.search(r"^\s*module\s", text, re.M):
                files[line] = bool(re.search(r"\b(always|always_ff|always_comb|always_latch|function|initial)\b", text))
    return files


def plan_points(path):
    # First column of the table in the Cover Points section of the test plan
    try:
        text = open(path).read()
    except OSError:
        fail(f"test plan {path} not found")
    match = re.search(r"^\d+\.\d+ Cover Points\n-+\n(.*?)^\d+\.\d+ ", text, re.M | re.S)
    if not match:
        fail(f"no Cover Points section in {path}")
    # Rows lie between the second and third rule of each table
    names = []
    rules = 0
    for line in match.group(1).splitlines():
        if re.fullmatch(r"=+( +=+)+", line):
            rules += 1
        elif rules % 3 == 2 and line[:1].isalpha():
            names.append(line.split()[0])
    if not names or rules % 3:
        fail(f"no complete cover point table in the Cover Points section of {path}")
    return names


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--file-lists", required=True)
    args = parser.parse_args()

    points = merge_instances(read_points(args.data))
    code = [p for p in points if p.file.startswith("rtl/") and p.kind in ("line", "branch")]
    if not code:
        fail(f"no line or branch points of rtl/ in {args.data}")

    # Exclusions, each of which must still remove something
    regions = read_exclusions(args.exclusions)
    excluded = set()
    stale = []
    for number, file, lines, reason in regions:
        hits = [p for p in code if p.file == file and p.line in lines]
        if not hits:
            stale.append(f"{args.exclusions}:{number}: no coverage point in {file} lines "
                         f"{lines.start}-{lines.stop - 1}")
        excluded.update(hits)
    kept = [p for p in code if p not in excluded]

    # Lines hit by any point that spans them, and branch arms
    files = collections.defaultdict(lambda: {"lines": {}, "branches": []})
    for point in kept:
        entry = files[point.file]
        for line in point.lines:
            if not any(point.file == f and line in r for _, f, r, _ in regions):
                entry["lines"][line] = max(entry["lines"].get(line, 0), point.count)
        if point.kind == "branch":
            entry["branches"].append(point)

    # A unit with procedural code and no data was never built into a test
    units = module_files(args.file_lists)
    absent = sorted(file for file in units if file not in files and units[file])
    structural = sorted(file for file in units if file not in files and not units[file])
    for file in absent:
        files[file]

    print(f"{'File':34} {'Lines':>19} {'Branches':>19}")
    totals = [0, 0, 0, 0]
    below = []
    for file in sorted(files):
        lines = files[file]["lines"]
        branches = files[file]["branches"]
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for b in branches if b.count), len(branches)]
        totals = [t + c for t, c in zip(totals, counts)]
        low = percent(*counts[:2]) < args.min or percent(*counts[2:]) < args.min
        state = "NO DATA" if file in absent else "BELOW" if low else ""
        if state:
            below.append(file)
        print(f"{file:34} {counts[0]:5}/{counts[1]:<5} {percent(*counts[:2]):5.1f}% "
              f"{counts[2]:5}/{counts[3]:<5} {percent(*counts[2:]):5.1f}% {state}".rstrip())
    line_rate = percent(*totals[:2])
    branch_rate = percent(*totals[2:])
    print(f"{'Total':34} {totals[0]:5}/{totals[1]:<5} {line_rate:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_rate:5.1f}%")
    if structural:
        print(f"No procedural code, so no coverage point: {' '.join(structural)}")
    print(f"Excluded: {len(excluded)} points in {len(regions)} regions of {args.exclusions}")
    for line in stale:
        print(f"coverage: {line}")

    # Cover points of the checkers and of the RTL, hit in any instance
    expected = []
    for path in args.checkers.split():
        expected += [(name, path) for name in
                     re.findall(r"(\w+)\s*:\s*cover\s+property", open(path).read())]
    for path in sorted(glob.glob("rtl/*.sv")):
        expected += [(name, path) for name in re.findall(r"`BNG_COVER\((\w+)", open(path).read())]
    counts = collections.Counter()
    seen = set()
    for point in points:
        if point.kind == "user":
            counts[(point.comment, point.file)] += point.count
            seen.add((point.comment, point.file))
    planned = plan_points(args.plan)
    names = [name for name, _ in expected]
    unplanned = sorted(set(names) - set(planned))
    unwritten = sorted(set(planned) - set(names))
    twice = sorted(name for name, count in collections.Counter(names).items() if count > 1)
    missed = []
    print(f"\n{'Cover point':28} {'Count':>10}  Source")
    for name, path in expected:
        if (name, path) not in seen:
            state = "ABSENT"
        elif counts[(name, path)]:
            state = "hit"
        else:
            state = "MISSED"
        if state != "hit":
            missed.append(name)
        print(f"{name:28} {counts[(name, path)]:10}  {path} {state if state != 'hit' else ''}")

    passed = not (below or missed or unplanned or unwritten or twice or stale)
    print(f"\ncoverage: lines {line_rate:.1f}%, branches {branch_rate:.1f}% in total, "
          f"{len(files) - len(below)} of {len(files)} units at or above {args.min:g}% of each"
          f"{', below: ' + ' '.join(below) if below else ''}")
    print(f"coverage: cover points {len(expected) - len(missed)} hit, {len(missed)} missed"
          f"{': ' + ' '.join(missed) if missed else ''}")
    if unplanned:
        print(f"coverage: cover points missing from the test plan: {' '.join(unplanned)}")
    if unwritten:
        print(f"coverage: cover points of the test plan found in no checker or RTL file: {' '.join(unwritten)}")
    if twice:
        print(f"coverage: cover point names used twice: {' '.join(twice)}")
    print(f"coverage: {'PASS' if passed else 'FAIL'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
