#!/usr/bin/env python3
"""Applies one mutant of mutants.tsv to a copy of the tree and runs its catching test.

The last test in a row's test column is the one that runs: a unit test (unit-NAME) or a
top-level test (top-NAME), both under Verilator only. A unit mutant is killed when its test
builds and then fails, and the test must pass on the unchanged tree in the same run. A
top-level mutant is killed when a check of the runner that passed on the unchanged tree in
the same run fails on the mutant, so a test that misses a target can still catch a fault in
what it does check. A build error or a wall-clock time-out is reported as such and counts as
no kill, while the testbench's own cycle watchdog counts as a kill.

The Makefile runs each mutant as two jobs, so the mutant's build and test overlap the clean
run of the same test:
  run.py table TABLE RESULTS                   every row must have its nine fields
  run.py run TABLE BUILD ID                    copy, mutate, build and run the test
  run.py verdict TABLE BUILD RESULTS ID TESTS  compare with the clean run, write the verdict
  run.py equivalent TABLE                      the rows shown equivalent, which are not run
TESTS are the tests that mutants may run against (dv/mutants/enabled.txt).
"""
import os
import re
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "formal", "sw", "tools", "Makefile"]
MUTANT_JOBS = "2"
TOP_WALL_LIMIT = "1800"
# Make's own variables stay out of the copy's make, which runs with its own job count
MAKE_VARIABLES = ["MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"]


def read_table(table):
    """Rows of the table, or None when a row does not have its nine fields."""
    rows = []
    with open(table) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            row = line.rstrip("\n").split("\t")
            if len(row) != 9:
                print(f"mutants.tsv: row not understood: {line.strip()}")
                return None
            rows.append(row)
    return rows


def find_row(table, ident):
    for row in read_table(table) or []:
        if row[0] == ident:
            return row
    return None


def catching_test(row):
    return row[8].split(",")[-1].strip()


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(item, work)


def find_line(lines, old):
    """Index of the line that the row's old text names, or what went wrong. Where the text
    occurs more than once in its file, the row gives it as ANCHOR @@ OLD, and the line is
    the first one with text OLD after the one line with text ANCHOR."""
    anchor = None
    if " @@ " in old:
        anchor, old = old.split(" @@ ", 1)
    start = 0
    if anchor is not None:
        anchors = [index for index, line in enumerate(lines) if line.strip() == anchor]
        if len(anchors) != 1:
            return None, f"anchor found {len(anchors)} times"
        start = anchors[0] + 1
        found = [index for index in range(start, len(lines)) if lines[index].strip() == old][:1]
    else:
        found = [index for index, line in enumerate(lines) if line.strip() == old]
    if not found:
        return None, "line gone"
    if len(found) > 1:
        numbers = ", ".join(str(index + 1) for index in found)
        return None, f"line not unique (lines {numbers})"
    return found[0], None


def apply(work, path, old, new):
    """Replaces the row's line in the copy. The row's line number is only a hint, because
    the file moves under other changes. Returns what went wrong, or None."""
    target = os.path.join(work, path)
    if not os.path.exists(target):
        return f"line gone: no file {path}"
    with open(target) as handle:
        lines = handle.read().split("\n")
    index, problem = find_line(lines, old)
    if problem:
        return f"{problem} in {path}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return None


def child_environment(**extra):
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    env.update(extra)
    return env


def run_unit(work, name):
    log = os.path.join(work, "make.log")
    with open(log, "w") as handle:
        subprocess.run(["make", "--no-print-directory", "BUILD=build", f"JOBS={MUTANT_JOBS}",
                        f"UNIT_JOBS={MUTANT_JOBS}", f"test-unit-{name}-verilator"],
                       cwd=work, env=child_environment(), stdout=handle,
                       stderr=subprocess.STDOUT, check=False)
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


def run_top(work, name):
    # The runner starts in the copy, so every path handed to it must be absolute
    work = os.path.abspath(work)
    outdir = os.path.join(work, "build", "top", name)
    env = child_environment(JOBS=MUTANT_JOBS, TOP_SIM="verilator",
                            TOP_WALL_LIMIT=os.environ.get("MUTANT_WALL_LIMIT", TOP_WALL_LIMIT))
    with open(os.path.join(work, "run.log"), "w") as handle:
        subprocess.run(["bash", "dv/run_top.sh", name, outdir], cwd=work, env=env,
                       stdout=handle, stderr=subprocess.STDOUT, check=False)
    if not os.path.exists(os.path.join(work, "build", "top", "tb-verilator", "Vtb_top")):
        return "build error"
    try:
        exit_code = open(os.path.join(outdir, "rtl.exit")).read().strip()
    except FileNotFoundError:
        return "no verdict"
    if exit_code == "124":
        return "wall-clock time-out"
    return "ran"


def outcome_path(build, ident):
    return os.path.join(build, f"{ident}.outcome")


def command_run(table, build, ident):
    """Writes the outcome of the mutant's own run beside its copy."""
    os.makedirs(build, exist_ok=True)
    row = find_row(table, ident)
    if row is None:
        outcome = f"no row {ident} in the table"
    else:
        _, _, path, _, _, _, old, new, _ = row
        test = catching_test(row)
        work = os.path.join(build, ident)
        copy_tree(work)
        problem = apply(work, path, old, new)
        if problem:
            outcome = problem
        elif test.startswith("unit-"):
            outcome = run_unit(work, test[len("unit-"):])
        elif test.startswith("top-"):
            outcome = run_top(work, test[len("top-"):])
        else:
            outcome = f"test {test} is neither a unit nor a top-level test"
    with open(outcome_path(build, ident), "w") as handle:
        handle.write(outcome + "\n")


def clean_results(results):
    verdicts = {}
    if os.path.exists(results):
        for line in open(results):
            parts = line.split()
            if len(parts) == 2:
                verdicts[parts[1]] = parts[0]
    return verdicts


def judge(row, build, results):
    """Message and PASS or FAIL for one mutant whose own run has finished."""
    ident = row[0]
    test = catching_test(row)
    try:
        outcome = open(outcome_path(build, ident)).read().strip()
    except FileNotFoundError:
        outcome = "no outcome written"
    if outcome.startswith(("line gone", "line not unique", "anchor found")):
        return f"{ident}: {outcome}", "FAIL"

    # The clean run of the same test in this run decides whether the mutant can be judged
    verdicts = clean_results(results)
    if test.startswith("top-"):
        log = os.path.join(os.path.dirname(results), "top", test[len("top-"):], "run.log")
        clean = check_verdicts(log)
        usable = clean.get("tb") == "PASS"
    else:
        clean = {}
        usable = verdicts.get(f"{test}-verilator") == "PASS"
    if not usable:
        return f"{ident}: no verdict, {test} fails on the unchanged tree", "FAIL"

    if outcome == "ran":
        mutant = check_verdicts(os.path.join(build, ident, "run.log"))
        # The mutant runs under Verilator alone, so the event simulator's checks are left out
        broken = [check for check, verdict in clean.items()
                  if verdict == "PASS" and not check.startswith("simulator_")
                  and mutant.get(check) != "PASS"]
        outcome = f"killed ({', '.join(sorted(broken))})" if broken else "survived"
    if outcome.startswith("killed"):
        return f"{ident}: {outcome} by {test}", "PASS"
    if outcome == "survived":
        return f"{ident}: survived {test}", "FAIL"
    return f"{ident}: {outcome} in {test}, no kill", "FAIL"


def equivalent_rows(table):
    """Rows whose verdict line at the end of the table says equivalent or waived, with the verdict."""
    rows = {}
    for line in open(table):
        match = re.match(r"^# (M\d+)\t((?:equivalent|waived): .*)$", line.rstrip("\n"))
        if match:
            rows[match.group(1)] = match.group(2)
    return rows


def command_verdict(table, build, results, ident, enabled):
    row = find_row(table, ident)
    equivalent = equivalent_rows(table)
    if row is None:
        print(f"{ident}: no such row in the table")
        verdict = "FAIL"
    elif ident in equivalent:
        # Shown equivalent or waived, so no test can kill it and it is not run. Its line must still be
        # in the tree, or the row has to leave the table.
        with open(row[2]) as handle:
            _, problem = find_line(handle.read().split("\n"), row[6])
        print(f"{ident}: {problem} in {row[2]}" if problem else f"{ident}: not run, {equivalent[ident]}")
        verdict = "FAIL"
    elif catching_test(row) not in enabled:
        print(f"{ident}: not run, {catching_test(row)} is not yet in the suite")
        return
    else:
        message, verdict = judge(row, build, results)
        print(message)
    with open(results, "a") as handle:
        handle.write(f"{verdict} mutant-{ident}\n")


def main():
    command, arguments = sys.argv[1], sys.argv[2:]
    if command == "table":
        table, results = arguments
        if read_table(table) is None:
            with open(results, "a") as handle:
                handle.write("FAIL mutant-table\n")
            sys.exit(1)
    elif command == "run":
        command_run(*arguments)
    elif command == "equivalent":
        print(" ".join(sorted(equivalent_rows(*arguments))))
    elif command == "verdict":
        command_verdict(*arguments[:4], set(arguments[4:]))
    else:
        print(f"unknown command {command}")
        sys.exit(2)


if __name__ == "__main__":
    main()
