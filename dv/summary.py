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

passed = failed = known_failed = 0
for verdict, name in sorted(lines, key=lambda v: v[1]):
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

if passed + failed + known_failed == 0:
    print("no test ran")
    sys.exit(1)
print(f"{passed} passed, {failed} failed, {known_failed} skipped")
sys.exit(1 if failed else 0)
