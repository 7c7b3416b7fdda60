#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL, per unit and whole, from verilator_coverage."""
import argparse
import collections
import os
import subprocess
import sys

TARGET = 90.0


def read_exclusions(path):
    """(file, first line, last line) per exclusion. A file alone excludes every line of it."""
    exclusions = []
    for line in open(path):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        where = line.split()[0]
        name, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        exclusions.append((os.path.normpath(name), int(first) if first else 0,
                           int(last or first) if first else 1 << 30))
    return exclusions


def excluded(exclusions, name, number):
    return any(name == path or name.startswith(path + "/")
               for path, first, last in exclusions if first <= number <= last)


def merge_info(info, root):
    """Hits per (file, line) and per (file, line, branch), files under rtl/ only. The same file
    reached by other relative names (unit and top-level file lists) is merged."""
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    name = None
    for record in open(info):
        record = record.strip()
        if record.startswith("SF:"):
            path = os.path.normpath(os.path.join(root, record[3:]))
            name = os.path.relpath(path, root)
        elif record.startswith("DA:"):
            number, count = record[3:].split(",")[:2]
            lines[(name, int(number))] += int(count)
        elif record.startswith("BRDA:"):
            number, block, branch, count = record[5:].split(",")
            taken = 0 if count == "-" else int(count)
            branches[(name, int(number), block, branch)] += taken
        elif record == "end_of_record":
            name = None
    return lines, branches


def read_cover_points(merged, root):
    """Hits per cover point of the merged data. A point is named by its file and the part of
    its hierarchy from the first generate block on, so the same point in the unit and the
    top-level testbench is one."""
    points = collections.defaultdict(int)
    for record in open(merged, encoding="latin-1"):
        if not record.startswith("C '"):
            continue
        text, count = record[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in text.split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        name = os.path.relpath(os.path.normpath(os.path.join(root, fields["f"])), root)
        scopes = fields.get("h", "").split(".")
        generated = [index for index, scope in enumerate(scopes) if scope.startswith("g_")]
        local = ".".join(scopes[generated[0]:] if generated else scopes[-1:])
        points[(name, local)] += int(count)
    return points


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--exclude", required=True, help="exclusion list")
    parser.add_argument("--results", help="results file that gets the PASS or FAIL lines")
    parser.add_argument("data", nargs="*", help="coverage.dat files of the runs")
    args = parser.parse_args()
    root = os.getcwd()
    os.makedirs(args.out, exist_ok=True)

    def result(verdict, name):
        print(f"{verdict} {name}")
        if args.results:
            with open(args.results, "a") as handle:
                handle.write(f"{verdict} {name}\n")

    def fail_all():
        for name in ("coverage-line", "coverage-branch", "coverage-cover-points"):
            result("FAIL", name)

    if not args.data:
        print("no coverage data was written")
        fail_all()
        return 1

    # The tool merges the runs and writes the figures per file
    info = os.path.join(args.out, "coverage.info")
    merged = os.path.join(args.out, "coverage.dat")
    for command in (["verilator_coverage", "--write", merged] + args.data,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                     "--annotate-min", "1", merged]):
        status = subprocess.run(command, stdout=subprocess.DEVNULL,
                                stderr=subprocess.PIPE, text=True)
        if status.returncode != 0:
            print(f"{command[0]} failed: {status.stderr.strip()}")
            fail_all()
            return 1

    exclusions = read_exclusions(args.exclude)
    lines, branches = merge_info(info, root)
    # Per unit: lines, lines hit, branches, branches hit
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = {"lines": [], "branches": []}
    for kind, points, column in (("lines", lines, 0), ("branches", branches, 2)):
        for key, count in sorted(points.items()):
            name, number = key[0], key[1]
            if not name.startswith("rtl/") or excluded(exclusions, name, number):
                continue
            figures = per_unit[unit_of(name)]
            figures[column] += 1
            figures[column + 1] += count > 0
            if count == 0:
                missed[kind].append(" ".join([f"{name}:{number}"] + list(key[3:])))
    # Every RTL file must be in the data, or its lines would drop out of the figures
    reached_files = {key[0] for key in lines}
    absent = sorted(os.path.relpath(os.path.join(folder, name), root)
                    for folder, _, names in os.walk(os.path.join(root, "rtl"))
                    for name in names if name.endswith(".sv"))
    absent = [name for name in absent
              if name not in reached_files and not excluded(exclusions, name, 1)]
    for name in absent:
        print(f"no coverage data for {name}")
    if absent or not per_unit:
        result("FAIL", "coverage-line")
        result("FAIL", "coverage-branch")
        return 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = [f"{'unit':12s} {'lines':>17s} {'branches':>17s}"]
    totals = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        line_total, line_hit, branch_total, branch_hit = per_unit[unit]
        totals = [a + b for a, b in zip(totals, per_unit[unit])]
        report.append(f"{unit:12s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):5.1f}%"
                      f" {branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):5.1f}%")
    line_figure = percent(totals[1], totals[0])
    branch_figure = percent(totals[3], totals[2])
    report.append(f"{'design':12s} {totals[1]:6d}/{totals[0]:<6d} {line_figure:5.1f}%"
                  f" {totals[3]:6d}/{totals[2]:<6d} {branch_figure:5.1f}%")
    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for kind in missed:
            handle.write("\n".join([f"# {kind} not reached"] + missed[kind]) + "\n")
    print(f"{len(args.data)} runs merged, unreached lines and branches in "
          f"{os.path.join(args.out, 'missed.txt')}")

    # Cover points of the RTL and of the testbench's bound cover modules
    points = read_cover_points(merged, root)
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        for (name, local), count in sorted(points.items()):
            handle.write(f"{'hit' if count else 'NOT HIT':7s} {count:9d}  {name} {local}\n")
    unhit = sum(1 for count in points.values() if count == 0)
    print(f"cover points: {len(points) - unhit} of {len(points)} hit, list in "
          f"{os.path.join(args.out, 'cover_points.txt')}")
    result("PASS" if points and unhit == 0 else "FAIL", "coverage-cover-points")

    # Under the target is a miss, never a pass
    result("PASS" if line_figure >= TARGET else "FAIL", "coverage-line")
    result("PASS" if branch_figure >= TARGET else "FAIL", "coverage-branch")
    return 0


if __name__ == "__main__":
    sys.exit(main())
