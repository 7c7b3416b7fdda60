#!/usr/bin/env python3
"""Reads the sign-off reports of each unit's layout and fails on any violation.

usage: flow/check_layout.py PNR_DIR UNIT...

For each unit it reads 6_signoff.txt (written by flow/signoff.tcl), the router's DRC report
5_route_drc.rpt and the verdict of the equivalence check in equiv.txt. A missing report, a
line it does not understand, a figure it expects and does not find, or a violation fails the
unit. One line per unit, then PASS or FAIL for the whole.
"""
import os
import re
import sys

CORNERS = ("WC", "BC")
SLACKS = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")]
COUNTS = ["cells", "macros", "unrouted_nets", "max_slew_violations",
          "max_capacitance_violations"]
FIGURE = re.compile(r"^(\w+) (-?\d+(?:\.\d+)?)$")


def read_figures(path, problems):
    figures = {}
    for number, line in enumerate(open(path).read().splitlines(), 1):
        match = FIGURE.match(line.strip())
        if not match or match.group(1) in figures:
            problems.append(f"line {number} of 6_signoff.txt not understood: '{line}'")
            continue
        figures[match.group(1)] = float(match.group(2))
    for name in SLACKS + COUNTS + ["area"]:
        if name not in figures:
            problems.append(f"no {name} in 6_signoff.txt")
    return figures


def count_drc(path, problems):
    """The router writes one 'violation type' line per violation, and nothing else counts."""
    count = 0
    for line in open(path).read().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t")):
            problems.append(f"line of 5_route_drc.rpt not understood: '{line}'")
    return count


def check_unit(pnr_dir, unit):
    problems = []
    reports = os.path.join(pnr_dir, unit, "flow", "reports", "asap7", "alr_venc", unit)
    paths = {name: os.path.join(reports, name) for name in ("6_signoff.txt", "5_route_drc.rpt")}
    paths["equiv.txt"] = os.path.join(pnr_dir, unit, "equiv.txt")
    missing = [name for name, path in paths.items() if not os.path.isfile(path)]
    if missing:
        return [f"missing {', '.join(missing)}"], {}

    figures = read_figures(paths["6_signoff.txt"], problems)
    figures["drc"] = count_drc(paths["5_route_drc.rpt"], problems)
    for name in SLACKS:
        if figures.get(name, 0) < 0:
            problems.append(f"{name} {figures[name]:.1f} ps")
    for name in ("unrouted_nets", "max_slew_violations", "max_capacitance_violations", "drc"):
        if figures.get(name, 0) > 0:
            problems.append(f"{name} {figures[name]:.0f}")

    verdict = open(paths["equiv.txt"]).read().strip().splitlines()
    if not verdict or not verdict[-1].startswith("EQUIVALENT:"):
        problems.append(f"equivalence: {verdict[-1] if verdict else 'no verdict'}")
    return problems, figures


def main():
    if len(sys.argv) < 3:
        raise SystemExit(__doc__)
    pnr_dir, units = sys.argv[1], sys.argv[2:]
    failed = False
    for unit in units:
        problems, figures = check_unit(pnr_dir, unit)
        summary = ""
        if figures and not any(name not in figures for name in SLACKS + COUNTS + ["area"]):
            summary = (f" cells {figures['cells']:.0f}, macros {figures['macros']:.0f}, "
                       f"area {figures['area']:.0f} um2, setup/hold WC "
                       f"{figures['setup_slack_WC']:.1f}/{figures['hold_slack_WC']:.1f} ps, BC "
                       f"{figures['setup_slack_BC']:.1f}/{figures['hold_slack_BC']:.1f} ps, "
                       f"DRC {figures['drc']:.0f};")
        if problems:
            failed = True
            print(f"FAIL {unit}:{summary} {'; '.join(problems)}")
        else:
            print(f"PASS {unit}:{summary} routed, equivalent")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
