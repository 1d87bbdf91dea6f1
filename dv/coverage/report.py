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
        if len(fields) != 4 or not fields[3].strip():
            fail(f"{path}:{number}: needs file, first line, last line and reason")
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
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    points = merge_instances(read_points(args.data))
    code = [p for p in points if p.file.startswith("rtl/") and p.kind in ("line", "branch")]
    if not code:
        fail(f"no line or branch points of rtl/ in {args.data}")

    # Exclusions, each of which must still remove something
    regions = read_exclusions(args.exclusions)
    excluded = set()
    for number, file, lines, reason in regions:
        hits = [p for p in code if p.file == file and p.line in lines]
        if not hits:
            fail(f"{args.exclusions}:{number}: no coverage point in {file} lines "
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

    print(f"{'File':34} {'Lines':>17} {'Branches':>17}")
    totals = [0, 0, 0, 0]
    uncovered = []
    for file in sorted(files):
        lines = files[file]["lines"]
        branches = files[file]["branches"]
        counts = [sum(1 for c in lines.values() if c), len(lines),
                  sum(1 for b in branches if b.count), len(branches)]
        totals = [t + c for t, c in zip(totals, counts)]
        print(f"{file:34} {counts[0]:5}/{counts[1]:<5} {percent(*counts[:2]):5.1f}% "
              f"{counts[2]:5}/{counts[3]:<5} {percent(*counts[2:]):5.1f}%")
        source = open(file).read().splitlines()
        for line in sorted(l for l, c in lines.items() if not c):
            uncovered.append(f"{file}:{line}: line   {source[line - 1].strip()}")
        for branch in sorted((b for b in branches if not b.count), key=lambda b: (b.line, b.column)):
            uncovered.append(f"{file}:{branch.line}: {branch.comment:6} "
                             f"{source[branch.line - 1].strip()}")
    line_rate = percent(*totals[:2])
    branch_rate = percent(*totals[2:])
    print(f"{'Total':34} {totals[0]:5}/{totals[1]:<5} {line_rate:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_rate:5.1f}%")
    print(f"Excluded: {len(excluded)} points in {len(regions)} regions of {args.exclusions}")
    with open(args.uncovered, "w") as out:
        out.write("\n".join(uncovered) + "\n")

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

    passed = line_rate >= args.min and branch_rate >= args.min and not missed
    print(f"\ncoverage: lines {line_rate:.1f}%, branches {branch_rate:.1f}% (minimum {args.min:g}%), "
          f"cover points {len(expected) - len(missed)} hit, {len(missed)} missed"
          f"{': ' + ' '.join(missed) if missed else ''}")
    print(f"coverage: {'PASS' if passed else 'FAIL'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
