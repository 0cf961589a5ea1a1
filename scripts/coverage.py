#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the regression's Verilator runs"""
import argparse
import collections
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

Point = collections.namedtuple("Point", "kind file line column branch span count")


def read_points(path):
    points = []
    for line in path.read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append(Point(kind=fields.get("t", ""), file=fields.get("f", ""),
                            line=int(fields.get("l", 0)), column=int(fields.get("n", 0)),
                            branch=fields.get("o", ""), span=fields.get("S", ""),
                            count=int(match.group(2))))
    return points


def span_lines(point):
    lines = set()
    for part in (point.span or str(point.line)).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def function_lines(file, name):
    text = (ROOT / file).read_text().splitlines()
    for number, line in enumerate(text, 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*[(;]", line):
            for last, end in enumerate(text[number:], number + 1):
                if re.match(r"\s*endfunction\b", end):
                    return number, last
    return None


def read_exclusions(path):
    """Each entry: file, a line range or function:NAME, reason."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"{path}:{number}: expected a file, a line range or function:NAME, and a reason")
        if parts[1].startswith("function:"):
            lines = function_lines(parts[0], parts[1].split(":", 1)[1])
            if lines is None:
                sys.exit(f"{path}:{number}: {parts[1]} not found in {parts[0]}")
        elif re.fullmatch(r"\d+(-\d+)?", parts[1]):
            first, _, last = parts[1].partition("-")
            lines = int(first), int(last or first)
        else:
            sys.exit(f"{path}:{number}: cannot read the line range {parts[1]}")
        exclusions.append({"file": parts[0], "where": parts[1], "first": lines[0], "last": lines[1],
                           "reason": parts[2], "lines": 0, "branches": 0})
    return exclusions


def excluded_by(exclusions, file, line):
    for entry in exclusions:
        if entry["file"] == file and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/coverage/data")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--expect", default="", help="tests that must have left coverage data")
    parser.add_argument("--variants", default="", help="builds whose runs are named BUILD_TEST")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    start = time.time()
    out_dir = pathlib.Path(args.out)
    data_dir = ROOT / args.data
    out_dir.mkdir(parents=True, exist_ok=True)

    # Every expected run must have left its data
    missing = []
    variants = set(args.variants.split())
    for name in args.expect.split():
        pattern = f"{name}_*.dat" if name in variants else f"{name}.dat"
        if not list(data_dir.glob(pattern)):
            missing.append(name)
    for name in missing:
        print(f"[coverage] no coverage data from {name}", flush=True)

    # Merge the runs and annotate the sources
    data_files = sorted(str(path) for path in data_dir.glob("*.dat"))
    if not data_files:
        print("[coverage] FAILED: no coverage data written")
        return 1
    merged = ROOT / out_dir / "merged.dat"
    print(f"[coverage] merging {len(data_files)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data_files, cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(ROOT / out_dir / "annotated"),
                    "--annotate-min", "1", str(merged)], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # Count lines and branches of the RTL after the exclusions
    points = read_points(merged)
    exclusions = read_exclusions(ROOT / args.exclusions)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for point in points:
        if not re.fullmatch(r"rtl/[^/]+\.sv", point.file):
            continue
        if point.kind == "line":
            for line in span_lines(point):
                entry = excluded_by(exclusions, point.file, line)
                if entry:
                    entry["lines"] += line not in lines[point.file]
                    lines[point.file].setdefault(line, None)
                    continue
                hit = lines[point.file].get(line) or point.count > 0
                lines[point.file][line] = hit
        # Count case items as branches too, because Verilator places them among the lines
        if point.kind == "branch" or (point.kind == "line" and point.branch == "case"):
            key = (point.line, point.column, point.branch)
            entry = excluded_by(exclusions, point.file, point.line)
            if entry:
                entry["branches"] += key not in branches[point.file]
                branches[point.file].setdefault(key, None)
                continue
            branches[point.file][key] = branches[point.file].get(key) or point.count > 0

    # Report per file and in total
    print()
    print(f"{'file':34} {'lines':>23} {'branches':>24}")
    totals = [0, 0, 0, 0]
    for file in sorted(set(lines) | set(branches)):
        line_values = [hit for hit in lines[file].values() if hit is not None]
        branch_values = [hit for hit in branches[file].values() if hit is not None]
        counts = [sum(line_values), len(line_values), sum(branch_values), len(branch_values)]
        totals = [total + count for total, count in zip(totals, counts)]
        print(f"{file:34} {counts[0]:>6} of {counts[1]:>5} {percent(counts[0], counts[1]):6.1f}% "
              f"{counts[2]:>6} of {counts[3]:>5} {percent(counts[2], counts[3]):6.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:>6} of {totals[1]:>5} {line_percent:6.1f}% "
          f"{totals[2]:>6} of {totals[3]:>5} {branch_percent:6.1f}%")

    # List what every exclusion took away, and flag stale entries
    print()
    stale = 0
    for entry in exclusions:
        where = f"{entry['file']} {entry['where']}"
        print(f"[exclusion] {where}: {entry['lines']} lines, {entry['branches']} branches, {entry['reason']}")
        if entry["lines"] + entry["branches"] == 0:
            print(f"[exclusion] {where} matches no coverage point", flush=True)
            stale += 1

    # Report the test plan's cover points
    print()
    covers = collections.defaultdict(int)
    for point in points:
        if point.kind == "user":
            covers[(point.file, point.branch)] += point.count
    missed = [key for key, count in covers.items() if count == 0]
    for (file, label), count in sorted(covers.items()):
        print(f"[cover] {label:48} {'hit ' + str(count) if count else 'MISSED':>12}  {file}")
    print(f"[cover] {len(covers) - len(missed)} of {len(covers)} cover points hit")

    # Decide
    print()
    failures = []
    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is under {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is under {args.minimum:.0f}%")
    if missing:
        failures.append("runs without coverage data: " + " ".join(missing))
    if not covers:
        failures.append("no cover points in the coverage data")
    if missed:
        failures.append("cover points missed: " + " ".join(label for _, label in sorted(missed)))
    if stale:
        failures.append(f"{stale} exclusions match nothing")
    print(f"[coverage] annotated sources in {out_dir / 'annotated'}, {time.time() - start:.0f} s in all")
    for failure in failures:
        print(f"[coverage] FAILED: {failure}")
    if not failures:
        print(f"[coverage] passed: {line_percent:.1f}% of lines and {branch_percent:.1f}% of branches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
