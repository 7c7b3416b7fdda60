#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL, per unit and whole, from verilator_coverage."""
import argparse
import collections
import os
import subprocess
import sys

TARGET = 90.0


def read_exclusions(path):
    """Line exclusions as (file, first line, last line), where a file alone excludes every line
    of it, and cover point exclusions as {(file, point): reason} from FILE:POINT entries."""
    exclusions = []
    points = {}
    for line in open(path):
        text, _, reason = line.partition("#")
        text = text.strip()
        if not text:
            continue
        where = text.split()[0]
        name, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        if first and not first.isdigit():
            if not reason.strip():
                raise SystemExit(f"{path}: cover point {where} is excluded without a reason")
            points[(os.path.normpath(name), first)] = reason.strip()
            continue
        exclusions.append((os.path.normpath(name), int(first) if first else 0,
                           int(last or first) if first else 1 << 30))
    return exclusions, points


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


PARTS = ["2Nx2N", "2NxN", "Nx2N", "NxN", "2NxnU", "2NxnD", "nLx2N", "nRx2N"]


def trace_bins():
    """Every cover point of the decision trace, with no hits yet."""
    bins = {}
    for size in (8, 16, 32):
        bins[f"cu {size}x{size} skip"] = 0
        bins[f"cu {size}x{size} intra 2Nx2N"] = 0
        for number, part in enumerate(PARTS):
            if part != "NxN" and (size > 8 or number < 4):
                bins[f"cu {size}x{size} inter {part}"] = 0
    bins["cu 8x8 intra NxN"] = 0
    for size in (4, 8, 16, 32):
        for mode in range(35):
            bins[f"intra luma {size}x{size} mode {mode}"] = 0
    # Chroma is always coded as derived from luma (Mode decision document)
    bins["intra chroma syntax 4"] = 0
    for index in range(5):
        bins[f"merge index {index}"] = 0
    for level in range(7):
        bins[f"cycle guard level {level}"] = 0
    bins["frame-bit guard forced skip"] = 0
    bins["frame-bit guard forced intra"] = 0
    for comp in ("luma", "chroma"):
        for kind in ("off", "band", "edge"):
            bins[f"sao {comp} {kind}"] = 0
        for edge_class in range(4):
            bins[f"sao {comp} edge class {edge_class}"] = 0
        for band in (0, 28, 29, 30, 31):
            bins[f"sao {comp} band position {band}"] = 0
    bins["sao merge left"] = 0
    bins["sao merge up"] = 0
    return bins


def count_trace(path, bins):
    """Adds the CU and SAO records of one decision trace to the bins."""
    def hit(name):
        if name not in bins:
            raise ValueError(f"{path}: record outside every cover point: {name}")
        bins[name] += 1

    for line in open(path):
        fields = line.split()
        if fields[:1] == ["cu"] and len(fields) > 3 and fields[1] != "missing":
            value = {}
            key = None
            for field in fields[4:]:
                if not field.lstrip("-").isdigit():
                    key = field
                    value[key] = []
                else:
                    value[key].append(int(field))
            size = 1 << int(fields[3])
            pred, part = value["pred"][0], value["part"][0]
            if pred == 0:
                hit(f"cu {size}x{size} skip")
                hit(f"merge index {value['merge'][2]}")
            elif pred == 1:
                hit(f"cu {size}x{size} inter {PARTS[part]}")
                for pu in range(2):
                    if value["merge"][pu]:
                        hit(f"merge index {value['merge'][2 + pu]}")
            else:
                hit(f"cu {size}x{size} intra {PARTS[part]}")
                pus = [(size // 2, mode) for mode in value["luma"]] if part == 3 else \
                    [(size, value["luma"][0])]
                for pu_size, mode in pus:
                    hit(f"intra luma {pu_size}x{pu_size} mode {mode}")
                hit(f"intra chroma syntax {value['chroma_syntax'][0]}")
            hit(f"cycle guard level {value['guard'][0]}")
            if value["frame"][0]:
                hit("frame-bit guard forced " + ("skip" if pred == 0 else "intra"
                                                 if pred == 2 else "inter"))
        elif fields[:1] == ["sao"] and len(fields) == 24:
            numbers = [int(field) for field in fields[1:]]
            if numbers[0]:
                hit("sao merge left")
            if numbers[1]:
                hit("sao merge up")
            for comp, start in (("luma", 2), ("chroma", 9)):
                kind, band, edge_class = numbers[start:start + 3]
                hit(f"sao {comp} {['off', 'band', 'edge'][kind]}")
                if kind == 1 and band in (0, 28, 29, 30, 31):
                    hit(f"sao {comp} band position {band}")
                if kind == 2:
                    hit(f"sao {comp} edge class {edge_class}")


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

    exclusions, excluded_points = read_exclusions(args.exclude)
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
    # Files that hold no line point at all: packages, and modules of instances and continuous
    # assignments only, which Verilator does not instrument. They are listed, not counted.
    reached_files = {key[0] for key in lines}
    absent = sorted(os.path.relpath(os.path.join(folder, name), root)
                    for folder, _, names in os.walk(os.path.join(root, "rtl"))
                    for name in names if name.endswith(".sv"))
    absent = [name for name in absent
              if name not in reached_files and not excluded(exclusions, name, 1)]
    with open(os.path.join(args.out, "no_points.txt"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in absent))
    print(f"{len(absent)} files of rtl/ hold no line point, list in "
          f"{os.path.join(args.out, 'no_points.txt')}")
    if not per_unit:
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

    # Cover points of the RTL and of the testbench's bound cover modules, and those of the
    # decision traces of the top-level runs beside the coverage data
    points = read_cover_points(merged, root)
    bins = trace_bins()
    traces = [os.path.join(os.path.dirname(path), "rtl.trace") for path in args.data
              if os.path.exists(os.path.join(os.path.dirname(path), "rtl.trace"))]
    try:
        for trace in traces:
            count_trace(trace, bins)
    except (ValueError, KeyError, IndexError) as error:
        print(f"decision trace not understood: {error}")
        result("FAIL", "coverage-cover-points")
        return 1
    points.update({("decision trace", name): count for name, count in bins.items()})
    # An exclusion that names no point of the data is a stale entry, so it fails the result
    stale = sorted(set(excluded_points) - set(points))
    for name, local in stale:
        print(f"cover point exclusion {name}:{local} names no point of the runs")
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        for (name, local), count in sorted(points.items()):
            state = "hit" if count else "NOT HIT"
            reason = excluded_points.get((name, local))
            if reason:
                state = "EXCL"
            handle.write(f"{state:7s} {count:9d}  {name}: {local}"
                         f"{'  (excluded: ' + reason + ')' if reason else ''}\n")
    counted = {key: count for key, count in points.items() if key not in excluded_points}
    unhit = sum(1 for count in counted.values() if count == 0)
    for (name, local) in sorted(set(excluded_points) & set(points)):
        note = ", hit all the same, so its reason needs another look" if points[(name, local)] else ""
        print(f"cover point {name}: {local} excluded{note}")
    print(f"cover points: {len(counted) - unhit} of {len(counted)} hit, {len(points) - len(counted)} "
          f"excluded ({len(traces)} decision traces), list in "
          f"{os.path.join(args.out, 'cover_points.txt')}")
    result("PASS" if traces and unhit == 0 and not stale else "FAIL", "coverage-cover-points")

    # Under the target is a miss, never a pass
    result("PASS" if line_figure >= TARGET else "FAIL", "coverage-line")
    result("PASS" if branch_figure >= TARGET else "FAIL", "coverage-branch")
    return 0


if __name__ == "__main__":
    sys.exit(main())
