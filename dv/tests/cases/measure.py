#!/usr/bin/env python3
"""Figures read from a top-level run: true vectors, SAO use, S2 cycles and rate.

Run as a script, it prints the figures of finished runs:
measure.py motion|rate OUTDIR TEST_FILE [OUTDIR TEST_FILE ...]
or the cycle guard levels and the failed checks of one run, as the result line of make test
carries them:
measure.py guard|failed OUTDIR
"""
import os
import re
import sys

sys.dont_write_bytecode = True
import testfile  # noqa: E402
import vectors  # noqa: E402


def fields(line):
    """The named fields of a trace line: name -> list of the integers after it."""
    result = {}
    name = None
    for token in line.split()[1:]:
        if re.fullmatch(r"-?\d+", token):
            if name is not None:
                result[name].append(int(token))
        else:
            name = token
            result[name] = []
    return result


def pan_vector(keys):
    """The true vector of a pan source in quarter samples, or None for another source."""
    name, *rest = keys["source"].split(":")
    if name not in ("pan", "pan_hevc", "pan_cells"):
        return None
    params = dict(item.split("=", 1) for item in rest)
    return int(params.get("dx", 4)), int(params.get("dy", 0))


def sao_on(trace_lines):
    """CTUs whose SAO parameters turn SAO on for any component."""
    count = 0
    for line in trace_lines:
        if line.startswith("sao "):
            values = [int(v) for v in line.split()[1:]]
            if any(values[2 + 7 * c] != 0 for c in range(3) if 2 + 7 * c < len(values)):
                count += 1
    return count


def longest_cycles(pattern, log_text):
    """(most cycles, its CTU) over the lines that `pattern` matches as CTU then cycles, or None."""
    best = None
    for match in re.finditer(pattern, log_text):
        ctu, cycles = int(match.group(1)), int(match.group(2))
        if best is None or cycles > best[0]:
            best = (cycles, ctu)
    return best


def s0_cycles(log_text):
    """(longest S0 in cycles, its CTU) from alr_fetch's +fetch_cycles lines, or None."""
    return longest_cycles(r"fetch_cycles ctu (\d+) cycles (\d+)", log_text)


def s2_cycles(log_text):
    """(longest S2 in cycles, its CTU) from the +md_cycles lines, or None."""
    return longest_cycles(r"md_cycles ctu (\d+) cycles (\d+)", log_text)


def s4_cycles(log_text):
    """(longest S4 in cycles, its CTU) from alr_cabac's +alr_cycle_log lines, or None."""
    return longest_cycles(r"alr_cabac: ctu (\d+) cycles (\d+)", log_text)


def carry_run(log_path):
    """(longest outstanding run, longest run ended by a carry) in bits, from the model's log,
    or None."""
    if not os.path.exists(log_path):
        return None
    match = re.search(r"cabac longest_outstanding (\d+) longest_carried (\d+)",
                      open(log_path).read())
    return (int(match.group(1)), int(match.group(2))) if match else None


GUARD_LEVELS = 7


def guard_levels(trace_lines):
    """CUs at each cycle guard level 0 to 6 in a decision trace."""
    counts = [0] * GUARD_LEVELS
    for line in trace_lines:
        if line.startswith("cu ") and not line.startswith("cu missing"):
            counts[fields(line)["guard"][0]] += 1
    return counts


def picture_field(log_path, name):
    """(frame, value of field `name`) of every picture line of the model's log, or None without
    a log."""
    if not os.path.exists(log_path):
        return None
    return [(int(m.group(1)), int(m.group(2))) for m in re.finditer(
        rf"^picture (\d+) \S+ .* {name} (\d+)\b", open(log_path).read(), re.M)]


def ctu_charges(log_path):
    """(cycle guard charge, NxN CUs in the CU list) of every CTU in coding order, from the
    model's log, or None without a log."""
    if not os.path.exists(log_path):
        return None
    return [(int(m.group(1)), int(m.group(2))) for m in re.finditer(
        r"^ctu \d+ charge (\d+) nxn (\d+)$", open(log_path).read(), re.M)]


def frames_done(log_text):
    """(frame, coded bits from LAST_FRAME_BITS, stream bytes) of every picture done."""
    return [(int(m.group(1)), int(m.group(2)), int(m.group(3))) for m in re.finditer(
        r"frame (\d+) done at cycle \d+: FRAME_COUNT \d+ POC 0x[0-9a-f]+ bits (\d+) "
        r"stream bytes (\d+)", log_text)]


def rate(keys, log_text):
    """Largest picture after the first against its cap and fullest virtual buffer against F.

    The cap is F + F/4 in CBR and the peak P in capped VBR.

    Returns (worst frame bits / cap, its frame, fullest V1 / F, its frame, pictures) or None
    when no picture finished. The frame size is its stream bytes, the buffer follows the
    Rate control document with the bits that the entropy coder reported.
    """
    done = frames_done(log_text)
    if not done:
        return None
    frame_bits, ctu_bits = int(keys["rc_frame_bits"], 0), int(keys["rc_ctu_bits"], 0)
    width, height = int(keys["width"]), int(keys["height"])
    ctus = -(-width // 32) * -(-height // 32)
    idr = set(testfile.model_idr_frames(keys)) | {0}
    period = int(keys["idr_period"])
    if keys["rc_mode"] == "vbr":
        cap = int(keys["rc_peak_bits"], 0)
    else:
        cap = frame_bits + (frame_bits >> 2)
    worst = (0.0, -1)
    fullest = (0.0, -1)
    level = 0
    previous_idr = True
    for frame, bits, stream_bytes in done:
        is_idr = frame in idr or bool(period and frame % period == 0)
        start = 0 if is_idr or previous_idr else level
        level = min(max(start + bits - ctu_bits * ctus, 0), 2 ** 32 - 1)
        previous_idr = is_idr
        if frame == 0:
            continue
        if cap and 8 * stream_bytes / cap > worst[0]:
            worst = (8 * stream_bytes / cap, frame)
        if frame_bits and level / frame_bits > fullest[0]:
            fullest = (level / frame_bits, frame)
    return worst[0], worst[1], fullest[0], fullest[1], len(done)


MOTION_TARGET = 95


def report(kind, outdir, test_path):
    """Prints one line of figures; False when a figure is missing or misses its target."""
    keys = testfile.load(test_path)
    name = os.path.basename(test_path).rsplit(".", 1)[0]
    log_path = os.path.join(outdir, "rtl.log")
    if kind == "motion":
        vector = pan_vector(keys)
        line = f"{name}: true vector {vector}"
        met = False
        for side in ("rtl", "model"):
            path = os.path.join(outdir, f"{side}.trace")
            if not os.path.exists(path):
                line += f", {side} trace missing"
                continue
            hits, total = vectors.motion(open(path).read().splitlines(), keys)
            share = 100 * hits / total if total else 0.0
            line += f", {side} {hits} of {total} inter PUs counted ({share:.1f}%)"
            if side == "rtl":
                met = total > 0 and share >= MOTION_TARGET
        print(f"{line}, target {MOTION_TARGET}% {'met' if met else 'missed'}")
        return met
    if not os.path.exists(log_path):
        print(f"{name}: no rtl.log")
        return False
    figures = rate(keys, open(log_path, errors="replace").read())
    if figures is None:
        print(f"{name}: no picture finished")
        return False
    worst, worst_frame, fullest, fullest_frame, count = figures
    # Capped VBR has only the peak as its target; its buffer is printed for information
    vbr = keys["rc_mode"] == "vbr"
    met = worst <= 1.0 and (vbr or fullest <= 1.0)
    print(f"{name}: {count} pictures, largest after the first {100 * worst:.0f}% of "
          f"{'P' if vbr else '1.25 F'} (frame {worst_frame}), fullest buffer "
          f"{100 * fullest:.0f}% of F (frame {fullest_frame}), {'met' if met else 'missed'}")
    return met


def failed_checks(log_lines):
    """Names of the checks that a runner log reports as FAILED. A check script that stops
    before its closing count, or whose count disagrees with its lines, adds checks_incomplete."""
    failed = []
    in_checks = False
    counted = None
    for line in log_lines:
        if line.startswith("== checks"):
            in_checks, counted = True, 0
            continue
        match = re.match(r"^([A-Za-z_][\w.]*): (PASS|FAILED)\b", line)
        if match:
            if match.group(2) == "FAILED":
                failed.append(match.group(1))
                if in_checks:
                    counted += 1
            continue
        match = re.match(r"^(\d+) checks failed$", line.strip())
        if match and in_checks:
            if int(match.group(1)) != counted:
                failed.append("checks_incomplete")
            in_checks = False
    if in_checks:
        failed.append("checks_incomplete")
    return list(dict.fromkeys(failed))


def main():
    kind, pairs = sys.argv[1], sys.argv[2:]
    if kind == "failed":
        path = os.path.join(pairs[0], "run.log")
        lines = open(path, errors="replace").read().splitlines() if os.path.exists(path) else []
        print("failed " + (",".join(failed_checks(lines)) or "none"))
        return
    if kind == "guard":
        path = os.path.join(pairs[0], "rtl.trace")
        if not os.path.exists(path):
            print("guard missing")
            return
        counts = guard_levels(open(path).read().splitlines())
        print("guard " + " ".join(str(count) for count in counts))
        return
    ok = True
    for index in range(0, len(pairs), 2):
        ok &= bool(report(kind, pairs[index], pairs[index + 1]))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
