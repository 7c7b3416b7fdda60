#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the tree and runs its test.

A mutant is killed when its test builds and then fails under Verilator. A build error is
reported as such and counts as no kill. Only mutants whose test is named on
the command line run; the others are listed as not run.
"""
import concurrent.futures
import os
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "formal", "sw", "tools", "Makefile"]


def run_one(row, build):
    ident, unit, path, number, kind, operator, old, new, test = row
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        source = os.path.join(".", item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(source, work)
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return f"{ident}: line gone from {path}:{number}", f"FAIL mutant-{ident}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    name = test.replace("unit-", "")
    log = os.path.join(work, "make.log")
    with open(log, "w") as handle:
        subprocess.run(["make", "--no-print-directory", "BUILD=build", "JOBS=2", "UNIT_SIM=0",
                        f"test-unit-{name}"],
                       cwd=work, stdout=handle, stderr=subprocess.STDOUT, check=False)
    built = os.path.exists(os.path.join(work, "build", "unit", name, "vl", f"Vtb_{name}"))
    results = os.path.join(work, "build", "results.txt")
    outcome = open(results).read() if os.path.exists(results) else ""
    if not built:
        return f"{ident}: build error, no kill", f"FAIL mutant-{ident}"
    if "FAIL" in outcome:
        return f"{ident}: killed by {test}", f"PASS mutant-{ident}"
    return f"{ident}: survived {test}", f"FAIL mutant-{ident}"


def main():
    table, build, results = sys.argv[1], sys.argv[2], sys.argv[3]
    enabled = set(sys.argv[4:])
    rows = []
    with open(table) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))

    jobs = [row for row in rows if row[8] in enabled]
    for row in rows:
        if row[8] not in enabled:
            print(f"{row[0]}: not run, {row[8]} is not yet in the suite")
    workers = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, build), jobs))
    verdicts = []
    for message, verdict in outcomes:
        print(message)
        verdicts.append(verdict)
    with open(results, "a") as handle:
        for verdict in verdicts:
            handle.write(verdict + "\n")


if __name__ == "__main__":
    main()
