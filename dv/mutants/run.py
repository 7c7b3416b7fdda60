#!/usr/bin/env python3
"""Applies each mutant of mutants.tsv to a copy of the tree and runs its test.

A mutant is killed when its test builds and then fails. A build error is
reported as such and counts as no kill. Only mutants whose test is named on
the command line run; the others are listed as not run.
"""
import os
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "sw", "tools", "Makefile"]


def main():
    table, build, results = sys.argv[1], sys.argv[2], sys.argv[3]
    enabled = set(sys.argv[4:])
    rows = []
    with open(table) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))

    verdicts = []
    for ident, unit, path, number, kind, operator, old, new, test in rows:
        if test not in enabled:
            print(f"{ident}: not run, {test} is not yet in the suite")
            continue
        work = os.path.join(build, ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in COPY:
            source = os.path.join(".", item)
            if os.path.isdir(source):
                shutil.copytree(source, os.path.join(work, item))
            else:
                shutil.copy(source, work)
        target = os.path.join(work, path)
        with open(target) as handle:
            lines = handle.read().split("\n")
        index = int(number) - 1
        if index >= len(lines) or lines[index].strip() != old:
            print(f"{ident}: line gone from {path}:{number}")
            verdicts.append(f"FAIL mutant-{ident}")
            continue
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        comment = ""
        if "//" in lines[index]:
            comment = "  //" + lines[index].split("//", 1)[1]
        lines[index] = indent + new + comment
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        name = test.replace("unit-", "")
        log = os.path.join(work, "make.log")
        with open(log, "w") as handle:
            subprocess.run(["make", "--no-print-directory", "BUILD=build", f"test-unit-{name}"],
                           cwd=work, stdout=handle, stderr=subprocess.STDOUT, timeout=1800)
        built = os.path.exists(os.path.join(work, "build", "unit", name, "vl", f"Vtb_{name}"))
        with open(os.path.join(work, "build", "results.txt")) as handle:
            outcome = handle.read()
        if not built:
            print(f"{ident}: build error, no kill")
            verdicts.append(f"FAIL mutant-{ident}")
        elif "FAIL" in outcome:
            print(f"{ident}: killed by {test}")
            verdicts.append(f"PASS mutant-{ident}")
        else:
            print(f"{ident}: survived {test}")
            verdicts.append(f"FAIL mutant-{ident}")
    with open(results, "a") as handle:
        for verdict in verdicts:
            handle.write(verdict + "\n")


if __name__ == "__main__":
    main()
