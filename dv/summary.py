#!/usr/bin/env python3
"""Prints the test results and fails on any failure that its known-failure line does not cover."""
import importlib.util
import os
import re
import sys

sys.dont_write_bytecode = True
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CHECK_LIST = re.compile(r"^[a-z_][a-z0-9_.]*(,[a-z_][a-z0-9_.]*)*$")
# A failed testbench verdict is an assertion, an error line or a hang, and an unread log
# hides which checks failed, so a known-failure line can never cover them
NEVER_KNOWN = {"tb", "simulator_tb", "checks_incomplete", "log_unread"}


def read_known(path):
    """Known-failure lines as name -> set of checks (None for a whole result), and the
    lines that could not be understood."""
    known, problems = {}, []
    try:
        lines = open(path).read().splitlines()
    except FileNotFoundError:
        return known, problems
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        name = parts[0]
        if name in known:
            problems.append(f"{name} is listed twice")
        elif name.startswith("top-"):
            if len(parts) < 3 or not CHECK_LIST.match(parts[1]):
                problems.append(f"{name} does not give its failing checks and a reason")
                continue
            checks = set(parts[1].split(","))
            if checks & NEVER_KNOWN:
                problems.append(f"{name} names {', '.join(sorted(checks & NEVER_KNOWN))}, "
                                f"which cannot be a known failure")
                continue
            known[name] = checks
        elif len(parts) < 2:
            problems.append(f"{name} gives no reason")
        else:
            known[name] = None
    return known, problems


def mutant_not_run(name):
    """Why a listed mutant's FAIL is not the not-run verdict of an equivalent or waived row,
    or None when it is."""
    table = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
    spec = importlib.util.spec_from_file_location(
        "mutant_runner", os.path.join(ROOT, "dv", "mutants", "run.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    ident = name[len("mutant-"):]
    row = runner.find_row(table, ident)
    if row is None:
        return "no row in the mutant table"
    if ident not in runner.equivalent_rows(table):
        return "the mutant table gives it no equivalent or waived verdict"
    target = os.path.join(ROOT, row[2])
    if not os.path.exists(target):
        return f"no file {row[2]}"
    _, problem = runner.find_line(open(target).read().split("\n"), row[6])
    return f"{problem} in {row[2]}" if problem else None


def parse(parts):
    """(verdict, name, failed checks or None, guard counts or None) of one result line."""
    verdict, name, rest = parts[0], parts[1], parts[2:]
    failed = None
    if len(rest) >= 2 and rest[0] == "failed":
        failed = [] if rest[1] == "none" else rest[1].split(",")
        rest = rest[2:]
    guard = rest[1:] if rest and rest[0] == "guard" else None
    return verdict, name, failed, guard


results_path, known_path = sys.argv[1], sys.argv[2]
times_path = sys.argv[3] if len(sys.argv) > 3 else None
try:
    lines = [l.split() for l in open(results_path) if l.strip()]
except FileNotFoundError:
    print("no test results were written")
    sys.exit(1)
known, known_problems = read_known(known_path)

passed = failed = known_failed = 0
for problem in known_problems:
    failed += 1
    print(f"FAILED: known-failure line not understood: {problem}")

# A top-level result line ends with "guard" and its CU count at each cycle guard level
GUARD_LEVELS = 7
guard_totals = [0] * GUARD_LEVELS
guard_tests = 0
guard_missing = []
results = []
for parts in lines:
    if len(parts) < 2 or parts[0] not in ("PASS", "FAIL"):
        failed += 1
        print(f"FAILED: result line not understood: {' '.join(parts)}")
        continue
    result = parse(parts)
    results.append(result)
    counts = result[3]
    if counts is not None:
        if len(counts) == GUARD_LEVELS and all(count.isdigit() for count in counts):
            guard_totals = [total + int(count) for total, count in zip(guard_totals, counts)]
            guard_tests += 1
        else:
            guard_missing.append(result[1])

# A listed top-level test is a known failure only when it fails exactly the checks of its line
for verdict, name, checks, _ in sorted(results, key=lambda result: result[1]):
    named = known.get(name)
    problem = None
    if verdict == "PASS":
        if checks:
            problem = f"passes but reports failed checks {','.join(checks)}"
        elif name in known:
            problem = "passes, so its known-failure line must go"
    elif name not in known:
        problem = f"failed {','.join(checks)}" if checks else ""
    elif named is not None:
        if not checks:
            problem = "fails with no failed check named"
        else:
            extra = [check for check in checks if check not in named]
            passing = sorted(named - set(checks))
            if extra:
                problem = f"fails {','.join(extra)}, which its known-failure line does not name"
            elif passing:
                problem = (f"no longer fails {','.join(passing)}, so its known-failure line "
                           f"must change")
    elif name.startswith("mutant-"):
        reason = mutant_not_run(name)
        if reason:
            problem = f"is listed as a known failure, but {reason}"

    if problem is None and verdict == "PASS":
        passed += 1
    elif problem is None:
        known_failed += 1
        print(f"known failure: {name}" + (f" ({','.join(checks)})" if named else ""))
    else:
        failed += 1
        print(f"FAILED: {name}" + (f" {problem}" if problem else ""))

# Longest jobs by wall clock, from the lines "time NAME WALL s cpu CPU s" that every job writes
if times_path:
    times = []
    try:
        for line in open(times_path):
            parts = line.split()
            if len(parts) == 7 and parts[0] == "time" and parts[2].isdigit() and parts[5].isdigit():
                times.append((int(parts[2]), int(parts[5]), parts[1]))
    except FileNotFoundError:
        pass
    if times:
        print("longest jobs (wall clock, CPU time):")
        for wall, cpu, name in sorted(times, reverse=True)[:10]:
            print(f"  {wall // 60:3d} min {wall % 60:02d} s  {cpu // 60:4d} min  {name}")
        total = sum(cpu for _, cpu, _ in times)
        print(f"CPU time of all {len(times)} jobs: {total // 60} min")

if guard_tests or guard_missing:
    cus = sum(guard_totals)
    print(f"cycle guard levels of the CUs of {guard_tests} top-level tests:")
    for level, count in enumerate(guard_totals):
        share = 100 * count / cus if cus else 0.0
        print(f"  level {level}  {count:8d} CUs  {share:5.1f}%")
    for name in guard_missing:
        print(f"  no guard levels from {name} (no RTL trace)")

if passed + failed + known_failed == 0:
    print("no test ran")
    sys.exit(1)
print(f"{passed} passed, {failed} failed, {known_failed} skipped")
sys.exit(1 if failed else 0)
