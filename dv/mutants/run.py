#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the tree and runs its catching test.

The last test in a row's test column is the one that runs: a unit test (unit-NAME) or a
top-level test (top-NAME), both under Verilator only. A unit mutant is killed when its test
builds and then fails, and the test must pass on the unchanged tree in the same run. A
top-level mutant is killed when a check of the runner that passed on the unchanged tree in
the same run fails on the mutant, so a test that misses a target can still catch a fault in
what it does check. A build error or a wall-clock time-out is reported as such and counts as
no kill, while the testbench's own cycle watchdog counts as a kill.
MUTANT_IDS (for example "M13 M16") limits the run to those rows, and MUTANT_WORKERS sets how
many mutants run at once (one per two cores by default).
"""
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "formal", "sw", "tools", "Makefile"]
MUTANT_JOBS = "2"
TOP_WALL_LIMIT = "1800"


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(item, work)


def apply(work, path, number, old, new):
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_unit(work, name):
    log = os.path.join(work, "make.log")
    with open(log, "w") as handle:
        subprocess.run(["make", "--no-print-directory", "BUILD=build", f"JOBS={MUTANT_JOBS}",
                        "UNIT_SIM=0", f"test-unit-{name}"],
                       cwd=work, stdout=handle, stderr=subprocess.STDOUT, check=False)
    if not os.path.exists(os.path.join(work, "build", "unit", name, "vl", f"Vtb_{name}")):
        return "build error"
    results = os.path.join(work, "build", "results.txt")
    outcome = open(results).read() if os.path.exists(results) else ""
    if "FAIL" in outcome:
        return "killed"
    if "PASS" in outcome:
        return "survived"
    return "no verdict"


def check_verdicts(log):
    """Check name to PASS or FAILED, from the verdict lines of a top-level run's log."""
    verdicts = {}
    if os.path.exists(log):
        for line in open(log, errors="replace"):
            match = re.match(r"^(\w+): (PASS|FAILED) ", line)
            if match:
                verdicts[match.group(1)] = match.group(2)
    return verdicts


def run_top(work, name, clean):
    # The runner starts in the copy, so every path handed to it must be absolute
    work = os.path.abspath(work)
    outdir = os.path.join(work, "build", "top", name)
    env = dict(os.environ, JOBS=MUTANT_JOBS, TOP_SIM="verilator",
               TOP_WALL_LIMIT=os.environ.get("MUTANT_WALL_LIMIT", TOP_WALL_LIMIT))
    with open(os.path.join(work, "run.log"), "w") as handle:
        status = subprocess.run(["bash", "dv/run_top.sh", name, outdir], cwd=work, env=env,
                                stdout=handle, stderr=subprocess.STDOUT, check=False).returncode
    if not os.path.exists(os.path.join(work, "build", "top", "tb-verilator", "Vtb_top")):
        return "build error"
    try:
        exit_code = open(os.path.join(outdir, "rtl.exit")).read().strip()
    except FileNotFoundError:
        return "no verdict"
    if exit_code == "124":
        return "wall-clock time-out"
    mutant = check_verdicts(os.path.join(work, "run.log"))
    # The mutant runs under Verilator alone, so the event simulator's checks are left out
    broken = [check for check, verdict in clean.items()
              if verdict == "PASS" and not check.startswith("simulator_")
              and mutant.get(check) != "PASS"]
    return f"killed ({', '.join(sorted(broken))})" if broken else "survived"


def run_one(row, build, clean):
    ident, unit, path, number, kind, operator, old, new, tests = row
    test = tests.split(",")[-1].strip()
    work = os.path.join(build, ident)
    copy_tree(work)
    if not apply(work, path, number, old, new):
        return f"{ident}: line gone from {path}:{number}", f"FAIL mutant-{ident}"
    if test.startswith("unit-"):
        outcome = run_unit(work, test[len("unit-"):])
    else:
        outcome = run_top(work, test[len("top-"):], clean[test])
    if outcome.startswith("killed"):
        return f"{ident}: {outcome} by {test}", f"PASS mutant-{ident}"
    if outcome == "survived":
        return f"{ident}: survived {test}", f"FAIL mutant-{ident}"
    return f"{ident}: {outcome} in {test}, no kill", f"FAIL mutant-{ident}"


def clean_results(results):
    verdicts = {}
    if os.path.exists(results):
        for line in open(results):
            parts = line.split()
            if len(parts) == 2:
                verdicts[parts[1]] = parts[0]
    return verdicts


def main():
    table, build, results = sys.argv[1], sys.argv[2], sys.argv[3]
    enabled = set(sys.argv[4:])
    rows = []
    with open(table) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            row = line.rstrip("\n").split("\t")
            if len(row) != 9:
                print(f"mutants.tsv: row not understood: {line.strip()}")
                with open(results, "a") as out:
                    out.write("FAIL mutant-table\n")
                sys.exit(1)
            rows.append(row)
    chosen = os.environ.get("MUTANT_IDS", "").split()
    if chosen:
        rows = [row for row in rows if row[0] in chosen]

    # The clean run of every catching test, from this run's results or run here
    jobs = []
    clean_checks = {}
    verdicts = clean_results(results)
    for row in rows:
        test = row[8].split(",")[-1].strip()
        if test not in enabled:
            print(f"{row[0]}: not run, {test} is not yet in the suite")
            continue
        if test.startswith("unit-"):
            clean = [f"{test}-verilator"]
        else:
            clean = [test]
        if any(name not in verdicts for name in clean):
            subprocess.run(["make", "--no-print-directory", f"BUILD={os.path.dirname(results)}",
                            f"test-{test}"], check=False)
            verdicts = clean_results(results)
        if test.startswith("top-"):
            log = os.path.join(os.path.dirname(results), "top", test[len("top-"):], "run.log")
            clean_checks[test] = check_verdicts(log)
            usable = clean_checks[test].get("tb") == "PASS"
        else:
            usable = all(verdicts.get(name) == "PASS" for name in clean)
        if not usable:
            print(f"{row[0]}: no verdict, {test} fails on the unchanged tree")
            with open(results, "a") as out:
                out.write(f"FAIL mutant-{row[0]}\n")
            continue
        jobs.append(row)

    # Top-level mutants first, because their builds take longest
    jobs.sort(key=lambda row: not row[8].split(",")[-1].strip().startswith("top-"))
    workers = int(os.environ.get("MUTANT_WORKERS", "0")) or max(
        1, (os.cpu_count() or 2) // int(MUTANT_JOBS))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, build, clean_checks), jobs))
    outcomes.sort()
    with open(results, "a") as handle:
        for message, verdict in outcomes:
            print(message)
            handle.write(verdict + "\n")


if __name__ == "__main__":
    main()
