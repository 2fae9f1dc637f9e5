#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line and branch coverage report
# =============================================================================

import argparse
import fnmatch
import os
import re
import shlex
import sys
from collections import defaultdict

# Verilator block kinds that are one arm of a decision
ARM_KINDS = {"if", "elsif", "else", "case"}

POINT_KINDS = {"block", "if", "elsif", "else", "case", "cond_then", "cond_else"}

# Folders whose cover points belong to the test plan
COVER_DIRS = ("rtl/", "dv/cover/")


# =============================================================================
# Coverage data
# =============================================================================
class Point:
    def __init__(self, path, line, column, ptype, kind, lines, name):
        self.path = path
        self.line = line
        self.column = column
        self.ptype = ptype
        self.kind = kind
        self.lines = lines
        self.name = name
        self.count = 0
        self.waiver = None

    @property
    def is_branch(self):
        return self.ptype == "branch" or (self.ptype == "line" and self.kind in ARM_KINDS)


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def read_points(dat_path, root):
    """Fold every instance and specialization of a source location into one point."""
    points = {}
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_path, encoding="utf-8", errors="replace") as dat:
        for text in dat:
            match = record.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    fields[key] = value
            path = os.path.relpath(os.path.realpath(fields.get("f", "")), root)
            ptype = fields.get("t", "")
            if not (path.startswith("rtl/") or (ptype == "user" and path.startswith(COVER_DIRS))):
                continue
            kind = fields.get("o", "")
            # Verilator names a cover point by its label in "o" and folds the
            # instances of a module into one point
            if ptype == "user":
                key = (path, kind)
            else:
                key = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), ptype, kind)
            point = points.get(key)
            if point is None:
                name = kind if ptype == "user" else ""
                point = Point(path, int(fields.get("l", 0)), int(fields.get("n", 0)), ptype,
                              kind, parse_ranges(fields.get("S", "")), name)
                points[key] = point
            point.count += int(match.group(2))
    return list(points.values())


# =============================================================================
# Waivers
# =============================================================================
class Waiver:
    def __init__(self, origin, path, kind, pattern, reason):
        self.origin = origin
        self.path = path
        self.kind = kind
        self.pattern = pattern
        self.reason = reason
        self.hits = 0


def read_waivers(waiver_path, root):
    waivers = []
    errors = []
    if not waiver_path:
        return waivers, errors
    if not os.path.exists(waiver_path):
        return waivers, [f"{waiver_path}: no such waiver file"]
    name = os.path.relpath(os.path.realpath(waiver_path), root)
    with open(waiver_path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            # Runs that fail in Verilator alone are read by coverage.sh
            if text.split()[0] == "run":
                continue
            origin = f"{name}:{number}"
            try:
                fields = shlex.split(text)
            except ValueError as error:
                errors.append(f"{origin}: {error}")
                continue
            kinds = set(fields[1].split(",")) if len(fields) > 1 else set()
            if len(fields) < 4 or not (kinds <= POINT_KINDS or kinds in ({"any"}, {"cover"})):
                errors.append(f"{origin}: expected FILE KIND[,KIND] \"TEXT\" REASON")
                continue
            waivers.append(Waiver(origin, fields[0], kinds, fields[2], " ".join(fields[3:])))
    return waivers, errors


def apply_waivers(points, waivers, source_line):
    """A waiver takes a point when its text is on the point's own line or in its lines."""
    for point in points:
        if point.ptype == "user":
            for waiver in waivers:
                if waiver.kind == {"cover"} and fnmatch.fnmatch(point.path, waiver.path) \
                        and waiver.pattern == point.name:
                    point.waiver = waiver
                    waiver.hits += 1
                    break
            continue
        numbers = sorted(point.lines | {point.line})
        text = "\n".join(source_line(point.path, number) for number in numbers)
        for waiver in waivers:
            if not fnmatch.fnmatch(point.path, waiver.path):
                continue
            if waiver.kind == {"cover"}:
                continue
            if "any" not in waiver.kind and point.kind not in waiver.kind:
                continue
            if waiver.pattern in text:
                point.waiver = waiver
                waiver.hits += 1
                break


# =============================================================================
# Units
# =============================================================================
def unit_table(root):
    """Map each RTL file to the unit whose file list names it."""
    units = {}
    lists = [("lib", os.path.join(root, "rtl/lib/vd_lib.f"))]
    unit_dir = os.path.join(root, "rtl/units")
    for name in sorted(os.listdir(unit_dir)):
        if name.endswith(".f"):
            lists.append((name[len("vd_"):-2], os.path.join(unit_dir, name)))
    for unit, list_path in lists:
        with open(list_path, encoding="utf-8") as source:
            for text in source:
                entry = text.strip()
                if entry.endswith(".sv"):
                    path = os.path.normpath(os.path.join(os.path.dirname(list_path), entry))
                    units.setdefault(os.path.relpath(path, root), unit)
    return units


def unit_of(path, units):
    if path in units:
        return units[path]
    if path.startswith("rtl/pkg/"):
        return "pkg"
    return "top" if path == "rtl/vd_ddrc.sv" else "other"


# =============================================================================
# Report
# =============================================================================
def ranges_of(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--waivers")
    parser.add_argument("--sources", help="file naming every source read by a build")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--uncovered", help="write the uncovered lines and arms here")
    parser.add_argument("--table-only", action="store_true",
                        help="print the table of units alone, for one build of several")
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    cache = {}

    def source_line(path, number):
        if path not in cache:
            with open(os.path.join(root, path), encoding="utf-8", errors="replace") as source:
                cache[path] = source.read().split("\n")
        text = cache[path]
        return text[number - 1] if 0 < number <= len(text) else ""

    points = read_points(args.data, root)
    waivers, problems = read_waivers(args.waivers, root)
    apply_waivers(points, waivers, source_line)
    for waiver in waivers:
        if waiver.hits == 0:
            problems.append(f"{waiver.origin}: waiver matches nothing")

    units = unit_table(root)
    line_hits = defaultdict(int)
    for point in points:
        if point.ptype in ("line", "branch") and point.waiver is None:
            for number in point.lines:
                key = (point.path, number)
                line_hits[key] = max(line_hits[key], point.count)

    stats = defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = defaultdict(set)
    for (path, number), count in line_hits.items():
        row = stats[unit_of(path, units)]
        row[1] += 1
        if count > 0:
            row[0] += 1
        else:
            missed_lines[path].add(number)
    missed_arms = []
    for point in points:
        if point.is_branch and point.waiver is None:
            row = stats[unit_of(point.path, units)]
            row[3] += 1
            if point.count > 0:
                row[2] += 1
            else:
                missed_arms.append(point)

    # Per-unit table
    print(f"{'unit':<12}{'lines':>16}{'':>9}{'branches':>16}{'':>9}")
    total = [0, 0, 0, 0]
    for unit in sorted(stats):
        row = stats[unit]
        total = [a + b for a, b in zip(total, row)]
        flag = "" if min(percent(row[0], row[1]), percent(row[2], row[3])) >= args.minimum else "  below"
        print(f"{unit:<12}{row[0]:>8} / {row[1]:<6}{percent(row[0], row[1]):>7.1f}%"
              f"{row[2]:>8} / {row[3]:<6}{percent(row[2], row[3]):>7.1f}%{flag}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':<12}{total[0]:>8} / {total[1]:<6}{line_pct:>7.1f}%"
          f"{total[2]:>8} / {total[3]:<6}{branch_pct:>7.1f}%")
    covers = [p for p in points if p.ptype == "user"]
    if args.table_only:
        print(f"cover points: {sum(1 for p in covers if p.count > 0)} of {len(covers)} hit")
        return 0

    # Cover points of the test plan
    covers.sort(key=lambda p: (p.path, p.line))
    print()
    if covers:
        hit = sum(1 for p in covers if p.count > 0)
        print(f"cover points: {hit} of {len(covers)} hit")
        for point in covers:
            note = ""
            if point.count == 0 and point.waiver is not None:
                note = f"  not hit, waived: {point.waiver.reason}"
            elif point.count == 0:
                note = "  NOT HIT"
                problems.append(f"{point.path}:{point.line}: cover point {point.name} not hit")
            print(f"  {point.count:>10}  {point.path}:{point.line}  {point.name}{note}")
    else:
        problems.append("no cover points in the data")

    # Waivers
    waived = [p for p in points if p.waiver is not None]
    print()
    print(f"waived: {len(waived)} points by {len(waivers)} waivers")
    for waiver in waivers:
        kinds = ",".join(sorted(waiver.kind))
        print(f"  {waiver.hits:>3}  {waiver.path} {kinds} \"{waiver.pattern}\": {waiver.reason}")

    # Sources that no build read
    if args.sources:
        with open(args.sources, encoding="utf-8") as listing:
            read = {os.path.relpath(os.path.realpath(t.strip()), root) for t in listing if t.strip()}
        rtl = set()
        for folder, _, names in os.walk(os.path.join(root, "rtl")):
            rtl.update(os.path.relpath(os.path.join(folder, n), root) for n in names
                       if n.endswith(".sv"))
        unread = sorted(rtl - read)
        measured = {p.path for p in points}
        silent = sorted(p for p in rtl & read if p not in measured)
        if silent:
            print()
            print("read but without coverage points (packages and continuous assignments):")
            for path in silent:
                print(f"  {path}")
        for path in unread:
            problems.append(f"{path}: read by no bench, so it is not measured")

    # Uncovered detail
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as detail:
            detail.write("Uncovered lines\n")
            for path in sorted(missed_lines):
                for low, high in ranges_of(missed_lines[path]):
                    span = f"{low}" if low == high else f"{low}-{high}"
                    location = f"{path}:{span}"
                    detail.write(f"  {location:<36}{source_line(path, low).strip()}\n")
            detail.write("\nUncovered branch arms\n")
            for point in sorted(missed_arms, key=lambda p: (p.path, p.line, p.column)):
                location = f"{point.path}:{point.line}"
                detail.write(f"  {location:<36}{point.kind:<10}"
                             f"{source_line(point.path, point.line).strip()}\n")
            detail.write("\nWaived points (count, waiver)\n")
            for point in sorted(waived, key=lambda p: (p.path, p.line, p.column)):
                location = f"{point.path}:{point.line}"
                detail.write(f"  {location:<36}{point.kind:<10}{point.count:>8}  "
                             f"{point.waiver.origin}\n")

    print()
    for problem in problems:
        print(f"ERROR: {problem}")
    below = line_pct < args.minimum or branch_pct < args.minimum
    if below:
        print(f"ERROR: total below {args.minimum:.0f}% (lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
    for unit in sorted(stats):
        row = stats[unit]
        if min(percent(row[0], row[1]), percent(row[2], row[3])) < args.minimum:
            print(f"ERROR: unit {unit} below {args.minimum:.0f}%")
            below = True
    return 1 if problems or below else 0


if __name__ == "__main__":
    sys.exit(main())
