#!/usr/bin/env python3
"""Proves a submodule's netlist equal to its RTL with the open tools, for parts where eqcheck
has no answer.

usage: tools/equiv_dsec.py WORK MODULE[:NAME=VALUE,...] [--netlist FILE] [--budget SECONDS]

Run from the top of the tree. Without --netlist the module is synthesized alone with the
options of equiv_mutant.py. Yosys reads the RTL (read_slang, SYNTHESIS defined) and the netlist
with the cells of the Liberty files of tools.mk, flattens both, turns asynchronous resets into
synchronous ones and writes each as an AIGER file, and ABC's dsec compares the two by their
port names. Every register starts at 0 on both sides. The ASAP7 flip-flops hold the inverse of
their data input, so the netlist's registers start at 1 there, which is 0 at their output. The
proof therefore holds from that one power-up state on, not from every one. Modules with RAM
macros are refused, since a box would be free on each side. The last line is "EQUIVALENT",
"DIFFERENT" or "NO ANSWER", and only the first exits 0.
"""
import os
import re
import shutil
import subprocess
import sys

from equiv_mutant import library_files, run, synthesize_module

DSEC_BUDGET_S = 1800

# Common to both sides once the design is read
LOWER = """hierarchy -top {top}
proc
flatten
delete t:$scopeinfo
async2sync
opt -fast
techmap
opt -fast
dfflegalize -cell $_DFF_P_ 01
setundef -init {init}
opt_clean
aigmap
write_aiger -zinit -symbols {aig}
"""


def macro_names():
    return [os.path.splitext(name)[0] for name in os.listdir("rtl/macros")]


def gold_script(job, module, params):
    words = " ".join(f"-G {param}" for param in params)
    # The filters' loops unroll further than the reader allows by default
    return (f"read_slang -D SYNTHESIS --unroll-limit=1000000 {words} "
            f"-F {os.path.abspath('rtl/alr_venc.f')} "
            f"--top {module}\n" +
            LOWER.format(top=module, init="-zero", aig=os.path.join(job, "gold.aig")))


def gate_script(job, module, netlist, libs):
    reads = "".join(f"read_liberty -ignore_miss_func {lib}\n"
                    for lib in libs if not os.path.basename(lib).startswith("fake"))
    return (reads + f"read_verilog {netlist}\n" +
            LOWER.format(top=module, init="-one", aig=os.path.join(job, "gate.aig")))


def main():
    args = sys.argv[1:]
    netlist = None
    budget = DSEC_BUDGET_S
    while "--netlist" in args or "--budget" in args:
        flag = "--netlist" if "--netlist" in args else "--budget"
        at = args.index(flag)
        value = args[at + 1]
        del args[at:at + 2]
        if flag == "--netlist":
            netlist = os.path.abspath(value)
        else:
            budget = int(value)
    if len(args) != 2:
        raise SystemExit(__doc__)
    work, spec = args
    module, _, given = spec.partition(":")
    params = [param for param in given.split(",") if param]
    label = "_".join([module] + [param.replace("=", "") for param in params])
    job = os.path.realpath(os.path.join(work, label))
    shutil.rmtree(job, ignore_errors=True)
    os.makedirs(os.path.join(job, "in"))
    libs = library_files()

    if netlist is None:
        overrides = [word for param in params for word in ("-G", param)]
        if not synthesize_module(os.getcwd(), module, overrides, libs, job, "net"):
            print(f"NO ANSWER: {label}: synthesis failed, see synth_net.log")
            return 2
        netlist = os.path.join(job, "in", "net.v")
    text = open(netlist).read()
    boxes = [name for name in macro_names() if re.search(rf"\b{name}\b", text)]
    if boxes:
        print(f"NO ANSWER: {label}: the netlist holds RAM macros ({', '.join(boxes)})")
        return 2

    env = dict(os.environ, TMPDIR="/tmp")
    for side, script in (("gold", gold_script(job, module, params)),
                         ("gate", gate_script(job, module, netlist, libs))):
        path = os.path.join(job, f"{side}.ys")
        with open(path, "w") as handle:
            handle.write(script)
        with open(os.path.join(job, f"{side}.log"), "w") as log:
            code = subprocess.run(["yosys", "-q", path], cwd=job, env=env, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
        if code != 0:
            print(f"NO ANSWER: {label}: yosys failed on the {side} side, see {side}.log")
            return 2

    command = ["yosys-abc", "-c", f"dsec -T {budget} gold.aig gate.aig"]
    code = run(command, os.path.join(job, "dsec.log"), job)
    verdict = open(os.path.join(job, "dsec.log")).read()
    if code == 0 and "Networks are equivalent" in verdict:
        print(f"EQUIVALENT: {label} (dsec from all registers at 0, dsec.log in {label})")
        return 0
    if code == 0 and "NOT EQUIVALENT" in verdict:
        print(f"DIFFERENT: {label} (dsec from all registers at 0, dsec.log in {label})")
        return 1
    print(f"NO ANSWER: {label} (dsec gave no verdict in {budget} s, dsec.log in {label})")
    return 2


if __name__ == "__main__":
    sys.exit(main())
