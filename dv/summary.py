#!/usr/bin/env python3
"""Prints the test results and fails on any failure not listed as known."""
import sys

results_path, known_path = sys.argv[1], sys.argv[2]
times_path = sys.argv[3] if len(sys.argv) > 3 else None
try:
    lines = [l.split() for l in open(results_path) if l.strip()]
except FileNotFoundError:
    print("no test results were written")
    sys.exit(1)

known = set()
try:
    for line in open(known_path):
        line = line.strip()
        if line and not line.startswith("#"):
            known.add(line.split()[0])
except FileNotFoundError:
    pass

# A top-level result line ends with "guard" and its CU count at each cycle guard level
GUARD_LEVELS = 7
guard_totals = [0] * GUARD_LEVELS
guard_tests = 0
guard_missing = []
for parts in lines:
    if len(parts) > 2 and parts[2] == "guard":
        counts = parts[3:]
        if len(counts) == GUARD_LEVELS and all(count.isdigit() for count in counts):
            guard_totals = [total + int(count) for total, count in zip(guard_totals, counts)]
            guard_tests += 1
        else:
            guard_missing.append(parts[1])

passed = failed = known_failed = 0
for verdict, name, *_ in sorted(lines, key=lambda v: v[1]):
    if verdict == "PASS":
        passed += 1
    elif name in known:
        known_failed += 1
        print(f"known failure: {name}")
    else:
        failed += 1
        print(f"FAILED: {name}")
    if verdict == "PASS" and name in known:
        print(f"note: {name} passes but is still listed as a known failure")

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
