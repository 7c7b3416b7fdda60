#!/usr/bin/env python3
"""Draws one-line RTL mutants into mutants.tsv (these are deliberate test bugs).

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, across the units. Each line gets the first
operator of the fixed list that applies to it. Existing rows are kept; a new
draw only adds rows for lines not yet in the table.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["ctl", "fetch", "ime", "intra", "rc", "fme", "mrg", "tq", "md", "lf", "cabac"]
CONTROL_WORDS = re.compile(
    r"\b(\w*(state|valid|ready|done|start|busy|pending|last|first|count|cnt|ptr|credit|bank|grant|req|ack|idle|stall|flush)\w*)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|typedef|logic|end|begin|else\s*begin|case|endcase|default:\s*;|always|assign\s+\w+\s*=\s*'0;)")

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("shift-dir", r">>>", "<<<"),
    ("shr-shl", r"(?<![>])>>(?![>=])", "<<"),
]


def candidate_lines(root):
    control, data = [], []
    for unit in UNITS:
        folder = os.path.join(root, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(root, path)) as handle:
                text = handle.read()
            if "Placeholder with the final ports" in text:
                continue
            for number, line in enumerate(text.splitlines(), 1):
                code = line.split("//")[0]
                if not code.strip() or SKIP.match(code) or "ALR_" in code:
                    continue
                if mutate(code) is None:
                    continue
                entry = f"{path}:{number}"
                (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def mutate(code):
    for name, pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, code, count=1)
        if count:
            return name, new
    return None


def shuf(entries, seed):
    source = os.path.join(tempfile.gettempdir(), f"mutant-seed-{seed}")
    with open(source, "wb") as handle:
        block = b""
        counter = 0
        while len(block) < 1 << 20:
            block += hashlib.sha256(f"{seed}-{counter}".encode()).digest()
            counter += 1
        handle.write(block)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(entries),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="alrescha")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    taken = {f"{row[2]}:{row[3]}" for row in rows}
    # Rows whose line is gone leave the table with a comment naming them, and new ids continue
    # after the highest one ever used
    with open(args.table) as handle:
        used = [int(m.group(1)) for m in re.finditer(r"^#? ?M(\d+)\b", handle.read(), re.M)]
    next_id = max(used, default=0) + 1

    control, data = candidate_lines(".")
    control = [e for e in shuf(control, args.seed + "-control") if e not in taken]
    data = [e for e in shuf(data, args.seed + "-data") if e not in taken]
    # Keep the table half control: a later draw replaces the kinds of the rows that left it
    kept_control = sum(1 for row in rows if len(row) > 4 and row[4] == "control")
    want_control = min(args.count, max(0, (len(rows) + args.count) // 2 - kept_control))
    picks = [("control", e) for e in control[:want_control]]
    picks += [("data", e) for e in data[:args.count - len(picks)]]

    with open(args.table, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: one-line RTL mutants, applied to a copy of the tree only.\n")
            handle.write("# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for kind, entry in picks:
            path, number = entry.rsplit(":", 1)
            unit = path.split("/")[1]
            with open(path) as source:
                old = source.read().splitlines()[int(number) - 1]
            operator, new_code = mutate(old.split("//")[0])
            new = new_code.rstrip()
            test = f"unit-{unit}"
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{operator}\t{old.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1
    print(f"{len(picks)} mutants drawn into {args.table}")


if __name__ == "__main__":
    sys.exit(main())
