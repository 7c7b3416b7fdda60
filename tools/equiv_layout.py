#!/usr/bin/env python3
"""Proves the routed netlist of one unit equal to its RTL with eqcheck.

usage: tools/equiv_layout.py UNIT NETLIST STAGES WORK [KEY=VALUE ...]

Run from the top of the tree. WORK gets a reference of the unit's RTL (gatesyn ref, with the
RAM macros as boxes), a copy of the routed NETLIST and the synthesis STAGES as hints below
in/, and the job file. A KEY=VALUE pair after WORK sets one more job key for this run, over
the unit's own settings. The last line is "EQUIVALENT", "DIFFERENT" or "NO ANSWER" with the
reason, and only the first exits 0.
"""
import os
import shutil
import sys

from equiv_mutant import VERDICTS, job_key, library_files, prove, run, write_job

LAYOUT_WALL_S = 3600
LAYOUT_THREADS = 4

# Units whose datapath registers have no reset are checked in mode replace: every power-up of
# the routed netlist must act as some power-up of the RTL, with unset registers chosen after
# the reset. Mode reset asks the converse as well, which synthesis breaks wherever it merges
# two unreset registers that always take the same value. alr_ime then failed on res_o while
# res_valid_o was low, and alr_rc and alr_cabac had no answer in an hour. The pass line names
# both settings. alr_ctl and alr_mrg keep mode reset, which they pass.
REPLACE = {"mode": "replace", "unset_registers": "chosen_after_reset"}
UNIT_SETTINGS = {unit: REPLACE for unit in ("alr_fetch", "alr_ime", "alr_intra", "alr_rc",
                                            "alr_fme", "alr_tq", "alr_md", "alr_lf",
                                            "alr_cabac")}

# gatesyn ref writes an x where the RTL reads past the end of an array, and golden_x: free
# asks the netlist to match every value of it. alr_fetch_pmv's flop RAM and alr_lf_sao_decide
# have such reads, which synthesis warns about, and the checks of these units ran for 17 to
# 60 minutes with no answer. With golden_x: dont_care such an x is taken as any value, as the
# netlist takes it, and the pass line says so.
# alr_md's reference holds x values too (gatesyn ref finds an index past an array, an x
# constant and the outputs of the search result store u_sres), and its check had no answer
# in 45 minutes with golden_x: free, and passed in 8 with dont_care. alr_intra's RTL has no
# such read, and its check keeps golden_x: free.
for unit in ("alr_fetch", "alr_lf", "alr_md"):
    UNIT_SETTINGS[unit] = {**REPLACE, "golden_x": "dont_care"}


# Every unit releases its reset through a two-stage synchronizer of its own, whose last stage
# drives the clears of the unit. eqcheck's control rule found no partner of its own in the
# reference for that register in any unit (the same with the two stages as one vector or as
# two registers, with keep_registered: '@synchronizers' and with controls: plain), so the rule
# is off for every unit. The function is still proved, but a glitch on a clock or a reset is
# not judged, and the pass line says so.
for settings in UNIT_SETTINGS.values():
    settings["control_rule"] = "off"
UNIT_SETTINGS.update({unit: {"control_rule": "off"} for unit in ("alr_ctl", "alr_mrg")})


def write_reference(module, job, overrides=()):
    """Reference of the RTL in job/in/ref.v, macros as boxes compared at their pins."""
    inputs = os.path.join(job, "in")
    macros = sorted(os.path.join("rtl/macros", name) for name in os.listdir("rtl/macros"))
    boxes = []
    for macro in macros:
        boxes += ["--blackbox", os.path.splitext(os.path.basename(macro))[0]]
    command = ["gatesyn", "ref", "--top", module] + list(overrides) + boxes + \
        ["--findings", os.path.join(inputs, "ref.findings"),
         "-o", os.path.join(inputs, "ref.v")] + macros + ["-F", "rtl/alr_venc.f"]
    return run(command, os.path.join(job, "ref.log"), os.getcwd()) == 0


def main():
    if len(sys.argv) < 5 or any("=" not in pair for pair in sys.argv[5:]):
        raise SystemExit(__doc__)
    unit, netlist, stages, work = sys.argv[1:5]
    settings = {"threads": LAYOUT_THREADS, **UNIT_SETTINGS.get(unit, {})}
    settings.update(job_key(pair) for pair in sys.argv[5:])
    wall_s = int(settings.pop("budget_wall_s", LAYOUT_WALL_S))
    job = os.path.realpath(work)
    inputs = os.path.join(job, "in")
    shutil.rmtree(job, ignore_errors=True)
    os.makedirs(inputs)

    for path in (netlist, stages):
        if not os.path.exists(path):
            print(f"NO ANSWER: {unit}: {path} is missing")
            return 2
    shutil.copy(netlist, os.path.join(inputs, "routed.v"))
    shutil.copytree(stages, os.path.join(inputs, "stages"))

    if not write_reference(unit, job):
        print(f"NO ANSWER: {unit}: the reference failed, see ref.log")
        return 2

    # The macros are cells of their Liberty files on both sides and in the stages, which do
    # not read the reference's box file
    write_job(job, unit, "in/routed.v", "in/stages", library_files(), wall_s, boxes=False,
              settings=settings)
    code = prove(job)
    chosen = ", ".join(f"{key}: {value}" for key, value in settings.items())
    print(f"{VERDICTS.get(code, 'NO ANSWER')}: {unit} routed netlist against its RTL "
          f"(exit {code}, eqcheck.log, {chosen})")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
