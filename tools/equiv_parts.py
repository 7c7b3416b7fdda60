#!/usr/bin/env python3
"""Checks the submodules of a unit one by one, each synthesized alone, against their RTL.

usage: tools/equiv_parts.py WORK MODULE[:NAME=VALUE,...] ... [-- KEY=VALUE ...]

Run from the top of the tree. Each MODULE, with the parameters after its colon, is synthesized
alone with the options of equiv_mutant.py and proved against a gatesyn reference of its RTL
in its own folder under WORK, in mode replace with unset registers chosen after the reset, as
the routed netlists of the units with unreset datapath registers are. KEY=VALUE pairs after
"--" set further job keys, such as budget_wall_s=600, and KEY= leaves a key out. This finds
the part of a unit whose check has no answer. It proves the parts' own netlists, not the
unit's routed netlist, and leaves out the logic of the unit's top module. One verdict line
per part, then the count.
"""
import os
import shutil
import sys

from equiv_layout import LAYOUT_THREADS, LAYOUT_WALL_S, REPLACE, write_reference
from equiv_mutant import VERDICTS, job_key, library_files, prove, synthesize_module, write_job


def check_part(work, spec, libs, settings, wall_s):
    module, _, params = spec.partition(":")
    overrides = []
    for param in filter(None, params.split(",")):
        overrides += ["-G", param]
    label = "_".join([module] + [p.replace("=", "") for p in filter(None, params.split(","))])
    job = os.path.realpath(os.path.join(work, label))
    shutil.rmtree(job, ignore_errors=True)
    os.makedirs(os.path.join(job, "in"))

    if not write_reference(module, job, overrides):
        return f"NO ANSWER: {label}: the reference failed, see ref.log", 2
    if not synthesize_module(os.getcwd(), module, overrides, libs, job, "net"):
        return f"NO ANSWER: {label}: synthesis failed, see synth_net.log", 2

    # As in the layout's check, the macros are cells of their Liberty files on both sides
    write_job(job, module, "in/net.v", "in/net_st", libs, wall_s, boxes=False,
              settings=settings)
    code = prove(job)
    return f"{VERDICTS.get(code, 'NO ANSWER')}: {label} (exit {code}, eqcheck.log in {label})", code


def main():
    args = sys.argv[1:]
    extra = args[args.index("--") + 1:] if "--" in args else []
    parts = args[:args.index("--")] if "--" in args else args
    if len(parts) < 2 or any("=" not in pair for pair in extra):
        raise SystemExit(__doc__)
    work, specs = parts[0], parts[1:]
    settings = {"threads": LAYOUT_THREADS, **REPLACE}
    settings.update(job_key(pair) for pair in extra)
    wall_s = int(settings.pop("budget_wall_s", LAYOUT_WALL_S))
    libs = library_files()

    passed = 0
    for spec in specs:
        line, code = check_part(work, spec, libs, settings, wall_s)
        print(line, flush=True)
        passed += code == 0
    print(f"{passed} passed, {len(specs) - passed} failed")
    return 0 if passed == len(specs) else 1


if __name__ == "__main__":
    sys.exit(main())
