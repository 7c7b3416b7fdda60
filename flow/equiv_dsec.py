#!/usr/bin/env python3
"""Sequential equivalence of a netlist and its RTL with Yosys and ABC's dsec.

usage: flow/equiv_dsec.py MODULE NETLIST WORK [NAME=VALUE ...] [--wall SECONDS]

Run from the top of the tree. Both sides are flattened to AIGER in WORK: the RTL of MODULE
(with the parameters NAME=VALUE) by Yosys's own synthesis, the NETLIST with the functions of
the ASAP7 Liberty files. The RAM macros are cut out on both sides, so their outputs become
inputs and their inputs outputs, compared at their pins. Both start from the state that two
cycles of rst_ni low leave, with every register that no reset sets at zero. The last line is
"EQUIVALENT", "DIFFERENT" or "NO ANSWER", and only the first exits 0.
"""
import glob
import os
import re
import subprocess
import sys

WALL_S = 3600
MACROS = "fakeram* fakeregfile*"
# Physical cells without function that a routed netlist may still hold
PHYSICAL = "TAPCELL* FILLER* DECAP* FILLERxp5*"

# After the reset, the registers without one start at zero. The netlist's flip-flops drive
# QN only and keep the complement inside, so their own state starts at one.
PREPARE = """\
expose -evert {macros}
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 2 -w
async2sync
dffunmap
setundef -zero -undriven
setundef -{inside} -init
aigmap
opt_clean
write_aiger -zinit -map {name}.map {name}.aig
stat
"""


def liberty_files():
    """Standard cell and macro Liberty files of the synthesis settings."""
    rule = "print-libs:\n\t@echo $(SYN_STD_LIBS)\n\t@echo $(SYN_MACRO_LIBS)\n"
    out = subprocess.run(["make", "-s", "--no-print-directory", "-f", "tools/tools.mk", "-f", "-",
                          "print-libs"], input=rule, capture_output=True, text=True, check=True)
    cells, macros = (line.split() for line in out.stdout.splitlines()[:2])
    return cells, macros


def unpacked(path, work):
    """Yosys reads Liberty text only, so a packed file is unpacked into WORK."""
    if not path.endswith(".gz"):
        return path
    target = os.path.join(work, os.path.basename(path)[:-3])
    if not os.path.exists(target):
        with open(target, "wb") as handle:
            subprocess.run(["gzip", "-dc", path], stdout=handle, check=True)
    return target


# ABC inside Yosys was seen to hang where TMPDIR is a long path, so it gets /tmp
def yosys(script, name, work):
    path = os.path.join(work, f"{name}.ys")
    open(path, "w").write(script)
    with open(os.path.join(work, f"{name}.log"), "w") as log:
        return subprocess.run(["yosys", "-q", "-l", f"{name}.full.log", f"{name}.ys"], cwd=work,
                              stdout=log, stderr=subprocess.STDOUT,
                              env={**os.environ, "TMPDIR": "/tmp"}).returncode


def ports(map_path):
    return [line.split()[0] + " " + " ".join(line.split()[2:]) for line in open(map_path)
            if line.startswith(("input", "output"))]


def main():
    args = sys.argv[1:]
    wall_s = WALL_S
    if "--wall" in args:
        at = args.index("--wall")
        wall_s = int(args[at + 1])
        args = args[:at] + args[at + 2:]
    if len(args) < 3 or any("=" not in pair for pair in args[3:]):
        raise SystemExit(__doc__)
    module, netlist, work = args[0], os.path.abspath(args[1]), os.path.realpath(args[2])
    params = " ".join(f"-G {pair}" for pair in args[3:])
    os.makedirs(work, exist_ok=True)
    root = os.getcwd()
    cells, macro_libs = liberty_files()
    cells = [unpacked(path, work) for path in cells]
    macros_sv = " ".join(sorted(glob.glob(os.path.join(root, "rtl/macros/*.sv"))))

    golden = (f"read_slang --top {module} {params} {macros_sv} -F {root}/rtl/alr_venc.f\n"
              f"hierarchy -top {module}\n"
              f"blackbox {MACROS}\n"
              f"synth -flatten -top {module}\n"
              + PREPARE.format(macros=f"t:{MACROS.replace(' ', ' t:')}", inside="zero",
                               name="golden"))
    candidate = "".join(f"read_liberty -ignore_miss_func {path}\n" for path in cells)
    candidate += "".join(f"read_liberty -lib {path}\n" for path in macro_libs)
    candidate += (f"read_verilog {netlist}\n"
                  f"hierarchy -top {module}\n"
                  f"delete t:{PHYSICAL.replace(' ', ' t:')}\n"
                  "flatten\n"
                  "opt_clean\n"
                  + PREPARE.format(macros=f"t:{MACROS.replace(' ', ' t:')}", inside="one",
                                   name="netlist"))

    # Only flip-flops with a QN output keep the complement that the start state assumes
    flops = set(re.findall(r"^\s*(DFF\w+)\s", open(netlist).read(), re.M))
    other = sorted(flop for flop in flops if "QN" not in flop)
    if other:
        print(f"NO ANSWER: {module}: flip-flops without QN in the netlist: {', '.join(other)}")
        return 2

    for script, name in ((golden, "golden"), (candidate, "netlist")):
        if yosys(script, name, work) != 0:
            print(f"NO ANSWER: {module}: Yosys failed on the {name}, see {name}.log")
            return 2
    if ports(os.path.join(work, "golden.map")) != ports(os.path.join(work, "netlist.map")):
        print(f"NO ANSWER: {module}: the two sides have different inputs or outputs")
        return 2

    try:
        result = subprocess.run(["yosys-abc", "-c", "dsec golden.aig netlist.aig"], cwd=work,
                                capture_output=True, text=True, timeout=wall_s)
        text = result.stdout
    except subprocess.TimeoutExpired:
        text = f"stopped after {wall_s} s"
    open(os.path.join(work, "dsec.log"), "w").write(text)
    if "Networks are equivalent" in text:
        print(f"EQUIVALENT: {module} netlist against its RTL (dsec, from the reset state with "
              "unreset registers at zero)")
        return 0
    if "NOT EQUIVALENT" in text:
        print(f"DIFFERENT: {module} netlist against its RTL (dsec, dsec.log)")
        return 1
    print(f"NO ANSWER: {module} (dsec, {text.strip().splitlines()[-1] if text.strip() else 'no output'})")
    return 2


if __name__ == "__main__":
    sys.exit(main())
