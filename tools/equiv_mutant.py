#!/usr/bin/env python3
"""Checks a one-line mutant of mutants.tsv for equivalence with the unchanged RTL.

usage: tools/equiv_mutant.py [--netlists] [--extra FILE ...] TABLE ID MODULE WORK [NAME=VALUE ...]

Run from the top of the tree. The mutant is applied to a copy of rtl/ under WORK, MODULE is
synthesized from the copy with gatesyn and eqcheck proves the netlist against a gatesyn
reference of the unchanged RTL, with the parameters given as NAME=VALUE. A file given with
--extra is read on both sides, so MODULE can be a wrapper of the mutated module from it (one
that shows payloads only while they are valid, for example). With --netlists the unchanged
module is synthesized as well and the two netlists are compared byte for byte in place of the
eqcheck run, for modules whose proof against the RTL does not finish. The last line is
"EQUIVALENT", "IDENTICAL NETLISTS", "DIFFERENT" or "NO ANSWER" with the reason; only the first
two exit 0.
"""
import os
import shutil
import subprocess
import sys

MUTANT_WALL_S = 3600
VERDICTS = {0: "EQUIVALENT", 1: "DIFFERENT"}


def library_files():
    """The Liberty files of tools.mk, so the list is kept in one place."""
    rule = "print-libs:\n\t@echo $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)\n"
    out = subprocess.run(["make", "-s", "--no-print-directory", "-f", "tools/tools.mk", "-f", "-",
                          "print-libs"], input=rule, capture_output=True, text=True, check=True)
    libs = out.stdout.split()
    missing = [lib for lib in libs if not os.path.exists(lib)]
    if not libs or missing:
        raise SystemExit(f"NO ANSWER: Liberty files missing: {missing or 'none listed'}")
    return libs


def dont_use():
    rule = "print-dont-use:\n\t@echo '$(SYN_DONT_USE)'\n"
    out = subprocess.run(["make", "-s", "--no-print-directory", "-f", "tools/tools.mk", "-f", "-",
                          "print-dont-use"], input=rule, capture_output=True, text=True,
                         check=True)
    return out.stdout.split()


def write_job(job, module, netlist, hints, libs, wall_s, boxes=True, settings=None):
    """Job of a check from reset against the reference in/ref.v, netlist and hints below job.
    Without boxes the black boxes of the reference are cells of the Liberty files. settings are
    further job keys with their values, such as unset_registers, and take the place of the
    defaults below where they name the same key. A key set to None is left out."""
    box_file = ", 'in/ref.v.boxes'" if boxes else ""
    keys = {"verilog_design1_top": f"'{module}'",
            "verilog_design2_top": f"'{module}'",
            "liberty_files": f"[{', '.join(repr(lib) for lib in libs)}]",
            "mode": "reset",
            "reset": "{rst_ni: 0}",
            "reset_cycles": 2,
            "golden_x": "free",
            "coarse_cells": "true",
            "clock": "['clk_i']",
            "hints": f"['{hints}']"}
    keys.update(settings or {})
    keys.update({"budget_wall_s": wall_s,
                 "report_json": "report.json",
                 "trace_vcd": "difference.vcd"})
    with open(os.path.join(job, "job.yaml"), "w") as handle:
        handle.write("input_paths:\n"
                     f"  - ['in/ref.v'{box_file}]\n"
                     f"  - ['{netlist}'{box_file}]\n")
        for key, value in keys.items():
            if value is not None:
                handle.write(f"{key}: {value}\n")


def job_key(pair):
    """KEY=VALUE from the command line as a job setting; KEY= leaves the key out."""
    key, value = pair.split("=", 1)
    return key, value if value else None


def prove(job):
    """eqcheck on the job file of write_job, in its own folder; the exit code."""
    boxes = os.path.join(job, "in", "ref.v.boxes")
    if not os.path.exists(boxes):
        open(boxes, "w").close()
    return run(["eqcheck", "--config", "job.yaml"], os.path.join(job, "eqcheck.log"), job)


def synthesize_module(base, module, overrides, libs, job, name, extras=()):
    """MODULE synthesized from the tree at base into job/in/NAME.v, with its stages as hints
    in job/in/NAME_st; true when synthesis ended well."""
    inputs = os.path.join(job, "in")
    macros = sorted(os.path.join("rtl/macros", entry) for entry in os.listdir("rtl/macros"))
    command = ["gatesyn", "--top", module] + list(overrides)
    for lib in libs:
        command += ["--lib", lib]
    for pattern in dont_use():
        command += ["--dont-use", pattern]
    command += ["--period", "2500", "--same-polarity", "--threads", "2",
                "--stages", os.path.join(inputs, f"{name}_st"),
                "-o", os.path.join(inputs, f"{name}.v")]
    command += macros + ["-F", "rtl/alr_venc.f"] + list(extras)
    return run(command, os.path.join(job, f"synth_{name}.log"), base) == 0


def mutant_row(table, ident):
    for raw in open(table):
        if raw.startswith("#") or not raw.strip():
            continue
        fields = raw.rstrip("\n").split("\t")
        if fields[0] == ident:
            return fields
    raise SystemExit(f"NO ANSWER: {ident} is not in {table}")


def apply(tree, path, old, new):
    """The row's line is found by its text, as the mutant runner finds it."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv",
                                    "mutants"))
    from run import find_line
    target = os.path.join(tree, path)
    lines = open(target).read().split("\n")
    index, problem = find_line(lines, old)
    if problem:
        raise SystemExit(f"NO ANSWER: {problem} in {path}")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    open(target, "w").write("\n".join(lines))


def run(command, log, cwd):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode


def main():
    args = sys.argv[1:]
    extras = []
    netlists = False
    while args and args[0] in ("--extra", "--netlists"):
        if args[0] == "--netlists":
            netlists = True
            args = args[1:]
            continue
        extras.append(os.path.abspath(args[1]))
        args = args[2:]
    if len(args) < 4:
        raise SystemExit(__doc__)
    table, ident, module, work = args[:4]
    params = args[4:]
    root = os.getcwd()
    fields = mutant_row(table, ident)
    path, old, new = fields[2], fields[6], fields[7]

    # The mutant on a copy of rtl/
    label = "_".join([ident, module] + [p.replace("=", "") for p in params])
    job = os.path.realpath(os.path.join(work, label))
    shutil.rmtree(job, ignore_errors=True)
    tree = os.path.join(job, "tree")
    inputs = os.path.join(job, "in")
    os.makedirs(inputs)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(tree, "rtl"))
    apply(tree, path, old, new)

    libs = library_files()
    macros = sorted(os.path.join("rtl/macros", name) for name in os.listdir("rtl/macros"))
    overrides = []
    for param in params:
        overrides += ["-G", param]

    # Reference of the unchanged RTL, and of the mutant for its findings alone
    for name, base in (("ref", root), ("mutant_ref", tree)):
        command = ["gatesyn", "ref", "--top", module] + overrides + \
            ["--findings", os.path.join(inputs, f"{name}.findings"),
             "-o", os.path.join(inputs, f"{name}.v")] + macros + ["-F", "rtl/alr_venc.f"] + extras
        if run(command, os.path.join(job, f"{name}.log"), base) != 0:
            print(f"NO ANSWER: the reference '{name}' failed, see {name}.log")
            return 2

    # Findings that the mutant adds, such as an x from a read past an array's end
    before = set(open(os.path.join(inputs, "ref.findings")).read().splitlines())
    added = [line for line in open(os.path.join(inputs, "mutant_ref.findings")).read().splitlines()
             if line not in before]
    for line in added:
        print(f"mutant finding: {line}")

    # Mutant synthesized from the copy, and with --netlists the unchanged module too
    def synthesize(base, name):
        return synthesize_module(base, module, overrides, libs, job, name, extras)

    if not synthesize(tree, "net"):
        print("NO ANSWER: synthesis of the mutant failed, see synth_net.log")
        return 2
    if netlists:
        if not synthesize(root, "unchanged"):
            print("NO ANSWER: synthesis of the unchanged module failed, see synth_unchanged.log")
            return 2
        same = open(os.path.join(inputs, "net.v"), "rb").read() == \
            open(os.path.join(inputs, "unchanged.v"), "rb").read()
        print(f"{'IDENTICAL NETLISTS' if same else 'DIFFERENT'}: {ident} {module} "
              f"{' '.join(params)} (synthesis of the mutant and of the unchanged module)")
        return 0 if same else 1

    write_job(job, module, "in/net.v", "in/net_st", libs, MUTANT_WALL_S)
    code = prove(job)
    print(f"{VERDICTS.get(code, 'NO ANSWER')}: {ident} {module} {' '.join(params)} "
          f"(exit {code}, eqcheck.log in {label})")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
