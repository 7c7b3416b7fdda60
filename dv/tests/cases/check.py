#!/usr/bin/env python3
"""Checks of a top-level run: model and RTL streams, traces, decoding and status."""
import importlib.util
import os
import re
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
import measure  # noqa: E402
import recovery  # noqa: E402
import testfile  # noqa: E402
import vectors  # noqa: E402

SLOT_LIMIT = 3200

# The decision trace's cover points come from the coverage report's own script, loaded by its
# path because a Python package of the same name may be installed
_spec = importlib.util.spec_from_file_location(
    "cover_points", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                                 "coverage.py"))
cover_points = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(cover_points)


def read_bytes(path):
    with open(path, "rb") as handle:
        return handle.read()


def split_nals(data):
    """(start, end, type, first_slice) of every NAL unit, start code included."""
    starts = []
    i = 0
    while True:
        i = data.find(b"\x00\x00\x01", i)
        if i < 0:
            break
        starts.append(i - 1 if i > 0 and data[i - 1] == 0 else i)
        i += 3
    nals = []
    for index, start in enumerate(starts):
        end = starts[index + 1] if index + 1 < len(starts) else len(data)
        head = data.find(b"\x00\x00\x01", start) + 3
        nal_type = (data[head] >> 1) & 0x3F if head < end else -1
        first = bool(data[head + 2] & 0x80) if head + 2 < end else False
        nals.append((start, end, nal_type, first))
    return nals


def access_units(data):
    """Frame number of every NAL unit: VPS or a first slice after no VPS starts a frame."""
    frames = []
    frame = -1
    previous = None
    for start, end, nal_type, first in split_nals(data):
        if nal_type == 32 or (nal_type in (1, 19) and first and previous not in (32, 33, 34)):
            frame += 1
        frames.append((max(frame, 0), start, end, nal_type))
        previous = nal_type
    return frames


def without_frames(data, skip):
    return b"".join(data[s:e] for f, s, e, _ in access_units(data) if f not in skip)


def trace_frames(lines, skip):
    kept = []
    frame = -1
    for line in lines:
        if line.startswith("ctu 0 "):
            frame += 1
        if frame not in skip:
            kept.append(line)
    return kept


class Checks:
    def __init__(self):
        self.failed = 0

    def verdict(self, name, ok, detail):
        print(f"{name}: {'PASS' if ok else 'FAILED'} ({detail})")
        if not ok:
            self.failed += 1


def frame_geometry(keys):
    width, height = int(keys["width"]), int(keys["height"])
    sample = 2 if keys["format"] == "p010" else 1
    return width, height, sample


def decode(stream_path, out_path, keys):
    """ffmpeg's decode; returns (ok, message)."""
    pix_fmt = "p010le" if keys["format"] == "p010" else "nv12"
    result = subprocess.run(
        ["ffmpeg", "-y", "-v", "error", "-i", stream_path, "-f", "rawvideo",
         "-pix_fmt", pix_fmt, out_path],
        stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    errors = result.stderr.strip()
    if result.returncode != 0 or errors:
        first = errors.splitlines()[0] if errors else f"exit code {result.returncode}"
        return False, f"ffmpeg: {first}"
    return True, ""


def compare_decoded(decoded_path, rec_path, keys, skip):
    """Decoded frames against the reconstruction, both cropped by the conformance window."""
    width, height, sample = frame_geometry(keys)
    crop_w = width - int(keys["conf_right"])
    crop_h = height - int(keys["conf_bottom"])
    rec = np.frombuffer(read_bytes(rec_path), np.uint8)
    dec = np.frombuffer(read_bytes(decoded_path), np.uint8)
    rec_frame = width * height * 3 // 2 * sample
    dec_frame = crop_w * crop_h * 3 // 2 * sample
    rec_count, dec_count = len(rec) // rec_frame, len(dec) // dec_frame
    if rec_count != dec_count or len(rec) % rec_frame or len(dec) % dec_frame:
        return False, f"{dec_count} decoded frames, {rec_count} reconstructed"
    for frame in range(rec_count):
        if frame in skip:
            continue
        r = rec[frame * rec_frame:(frame + 1) * rec_frame]
        d = dec[frame * dec_frame:(frame + 1) * dec_frame]
        planes = (
            ("luma", r[:width * height * sample].reshape(height, width * sample),
             d[:crop_w * crop_h * sample].reshape(crop_h, crop_w * sample), crop_h),
            ("chroma", r[width * height * sample:].reshape(height // 2, width * sample),
             d[crop_w * crop_h * sample:].reshape(crop_h // 2, crop_w * sample), crop_h // 2),
        )
        for plane, rec_plane, dec_plane, rows in planes:
            diff = np.argwhere(rec_plane[:rows, :crop_w * sample] != dec_plane)
            if len(diff):
                y, x = diff[0]
                return False, (f"frame {frame} {plane} differs at byte x {x} y {y}: "
                               f"decoder {dec_plane[y, x]}, memory {rec_plane[y, x]}, "
                               f"{len(diff)} bytes in all")
    return True, f"{rec_count} frames equal"


def first_difference(a, b):
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return i
    return min(len(a), len(b))


def compare_streams(rtl, model):
    if rtl == model:
        return True, f"{len(rtl)} bytes equal"
    at = first_difference(rtl, model)
    where = ""
    for frame, start, end, nal_type in access_units(rtl):
        if start <= at < end:
            where = f", frame {frame} NAL type {nal_type} byte {at - start}"
            break
    return False, f"mismatch at byte {at}{where}; RTL {len(rtl)} bytes, model {len(model)}"


def compare_traces(rtl, model):
    if rtl == model:
        return True, f"{len(rtl)} lines equal"
    at = first_difference(rtl, model)
    seen = rtl[at] if at < len(rtl) else "(end)"
    expected = model[at] if at < len(model) else "(end)"
    return False, f"mismatch at line {at + 1}: RTL '{seen}', model '{expected}'"


def forced_near_band(lines, keys):
    """CUs that the frame-bit guard forced in refresh band CTUs and in the refreshed column
    next to the band, over the P pictures with refresh active."""
    band = edge = 0
    width = int(keys["refresh_width"])
    for (_, column), ctus in zip(vectors.picture_plan(keys), vectors.pictures(lines)):
        if column is None:
            continue
        for ctu_x, _, cus in ctus:
            forced = sum(cu["frame"][0] for cu in cus)
            if column <= ctu_x < column + width:
                band += forced
            elif ctu_x == column - 1:
                edge += forced
    return band, edge


def trace_points(text):
    """Cover point names of the decision trace. A last word of several values separated by
    slashes stands for one name per value."""
    names = []
    for item in text.split(","):
        words = item.split()
        if words:
            names += [" ".join(words[:-1] + [value]) for value in words[-1].split("/")]
    return names


def read_status(path):
    status = {}
    errors = []
    if os.path.exists(path):
        for line in open(path):
            if "=" in line:
                key, value = (part.strip() for part in line.split("=", 1))
                if key == "error_frame":
                    errors.append(int(value.split()[0]))
                else:
                    status[key] = value
    return status, errors


def same_outputs(outdir, other, test_path):
    """The second simulator's outputs against Verilator's. Frames with an error response are
    left out, because the memory model answers their reads with random data of its own."""
    keys = testfile.load(test_path)
    skip = set(testfile.error_frames(keys))
    width, height, sample = frame_geometry(keys)
    frame_bytes = width * height * 3 // 2 * sample
    kept = {
        "rtl.hevc": lambda data: without_frames(data, skip),
        "rtl.trace": lambda data: "\n".join(
            trace_frames(data.decode(errors="replace").splitlines(), skip)).encode(),
        "rtl.yuv": lambda data: b"".join(
            data[start:start + frame_bytes] for frame, start in
            enumerate(range(0, len(data), frame_bytes)) if frame not in skip),
    }
    status = 0
    note = f" without frames {sorted(skip)}" if skip else ""
    for name, cut in kept.items():
        first, second = (os.path.join(folder, name) for folder in (outdir, other))
        if not (os.path.exists(first) and os.path.exists(second)):
            print(f"simulator_{name}: FAILED (missing)")
            status = 1
        elif cut(read_bytes(first)) == cut(read_bytes(second)):
            print(f"simulator_{name}: PASS (equal to the Verilator run{note})")
        else:
            print(f"simulator_{name}: FAILED (differs from the Verilator run{note})")
            status = 1
    return status


def testbench_verdict(outdir, checks):
    """The testbench's own pass, with no error line and exit code 0; returns its log."""
    path = lambda name: os.path.join(outdir, name)
    log = read_bytes(path("rtl.log")).decode(errors="replace") if os.path.exists(
        path("rtl.log")) else ""
    errors = [line for line in log.splitlines() if "ERROR" in line or "%Error" in line
              or "Assertion failed" in line or "FATAL" in line]
    exit_code = open(path("rtl.exit")).read().strip() if os.path.exists(
        path("rtl.exit")) else "missing"
    passed = "TEST PASSED" in log and not errors and exit_code == "0"
    if passed:
        detail = "TEST PASSED"
    elif errors:
        detail = errors[0].strip()
    else:
        detail = f"no verdict in rtl.log, exit code {exit_code}"
    checks.verdict("tb", passed, detail)
    return log


def main():
    if sys.argv[1] == "--same":
        sys.exit(same_outputs(sys.argv[2], sys.argv[3], sys.argv[4]))
    outdir, test_path, model_state = sys.argv[1], sys.argv[2], sys.argv[3]
    keys = testfile.load(test_path)
    skip = set(testfile.error_frames(keys))
    checks = Checks()
    path = lambda name: os.path.join(outdir, name)

    # The model alone
    model_files = [path(n) for n in ("model.hevc", "model.trace", "model.yuv")]
    model_ok = model_state == "ran" and all(os.path.exists(p) for p in model_files)
    if model_ok:
        ok, message = decode(path("model.hevc"), path("model_decoded.yuv"), keys)
        if ok:
            ok, message = compare_decoded(path("model_decoded.yuv"), path("model.yuv"), keys,
                                          set())
        checks.verdict("model_decode", ok, message)
    else:
        checks.verdict("model_decode", False, f"model {model_state}")

    log = testbench_verdict(outdir, checks)

    rtl_stream = read_bytes(path("rtl.hevc")) if os.path.exists(path("rtl.hevc")) else b""
    rtl_trace = open(path("rtl.trace")).read().splitlines() if os.path.exists(
        path("rtl.trace")) else []

    model_trace = open(path("model.trace")).read().splitlines() if model_ok else []

    # RTL against the model
    if model_ok:
        model_stream = read_bytes(path("model.hevc"))
        ok, message = compare_streams(without_frames(rtl_stream, skip),
                                      without_frames(model_stream, skip))
        checks.verdict("stream", ok, message)
        ok, message = compare_traces(trace_frames(rtl_trace, skip),
                                     trace_frames(model_trace, skip))
        checks.verdict("trace", ok, message)
    else:
        checks.verdict("stream", False, f"no model stream, model {model_state}")
        checks.verdict("trace", False, f"no model trace, model {model_state}")

    # Every coded vector inside the picture padding and, in refreshed CTUs, the refresh limit
    figures = {}
    for name, lines, missing in (("model_vectors", model_trace, f"model {model_state}"),
                                 ("rtl_vectors", rtl_trace, "no RTL trace")):
        if lines:
            ok, message, figures = vectors.check(lines, keys)
        else:
            ok, message, figures = False, missing, {}
        checks.verdict(name, ok, message)

    # RTL stream against its own reconstruction
    if not rtl_stream:
        checks.verdict("rtl_decode", False, "no RTL stream")
    else:
        ok, message = decode(path("rtl.hevc"), path("rtl_decoded.yuv"), keys)
        if ok:
            ok, message = compare_decoded(path("rtl_decoded.yuv"), path("rtl.yuv"), keys, skip)
        checks.verdict("rtl_decode", ok, message)

    # The refreshed area must decode alike without the pictures before the refresh start
    if int(keys["refresh_recovery"]):
        if rtl_stream:
            ok, message = recovery.check(rtl_stream, access_units(rtl_stream), outdir, keys,
                                         path("rtl_decoded.yuv"))
        else:
            ok, message = False, "no RTL stream"
        checks.verdict("refresh_recovery", ok, message)

    # Status registers and measured targets
    status, error_frames = read_status(path("rtl.status"))
    max_slot = int(status.get("max_slot", "-1"))
    checks.verdict("max_slot", 0 < max_slot <= SLOT_LIMIT,
                   f"MAX_SLOT {max_slot}, limit {SLOT_LIMIT}" if max_slot >= 0
                   else "MAX_SLOT not read")
    if int(keys["row_sync"]) and int(keys["row_pacing"]) > 0:
        worst = int(status.get("max_row_latency", "-1"))
        bound = int(status.get("latency_bound", "0"))
        checks.verdict("latency", 0 <= worst <= bound and status.get("latency_failures") == "0",
                       f"worst row {worst} cycles, bound {bound}" if worst >= 0
                       else "no row latency measured")
    # Feature figures asked for by the test file
    target = int(keys["true_vector"])
    if target:
        vector = measure.pan_vector(keys)
        try:
            hits, total = vectors.motion(rtl_trace, keys) if vector else (0, 0)
            share = 100 * hits / total if total else 0.0
            checks.verdict("true_vector", total > 0 and share >= target,
                           f"{hits} of {total} inter PUs with their true reference inside the "
                           f"picture carry {vector} ({share:.1f}%), target {target}%"
                           if vector else "the source is not a pan")
        except (ValueError, KeyError, IndexError) as error:
            checks.verdict("true_vector", False, f"unreadable trace: {error}")
    target = int(keys["edge_vectors"])
    if target:
        count = figures.get("true_past_edge", 0)
        checks.verdict("edge_vectors", count >= target,
                       f"{count} inter PUs of rtl.trace carry the pan's true vector and reach "
                       f"past a picture edge, at least {target} required")
    if int(keys["refresh_motion"]):
        count = figures.get("held", 0)
        checks.verdict("refresh_motion", count > 0,
                       f"{count} CUs of refreshed CTUs in rtl.trace whose true vector reads "
                       f"past the refresh limit")
    target = int(keys["carry_run"])
    if target:
        run = measure.carry_run(path("model.log"))
        checks.verdict("carry_run", run is not None and run[1] >= target,
                       f"longest outstanding run {run[0]} bits, longest carried {run[1]} bits, "
                       f"at least {target} required" if run
                       else "no cabac line in model.log")
    if int(keys["guard_reserve"]):
        pictures = measure.picture_field(path("model.log"), "reserve")
        reached = [(frame, count) for frame, count in pictures or [] if frame > 0 and count]
        checks.verdict("guard_reserve", bool(reached),
                       ", ".join(f"frame {frame} {count} CTUs" for frame, count in reached)
                       + " coded in their reserved forced form" if reached
                       else "no CTU after the first picture was forced as a whole"
                       if pictures else "no picture line in model.log")
    if int(keys["forced_refresh"]):
        band, edge = forced_near_band(rtl_trace, keys) if rtl_trace else (0, 0)
        checks.verdict("forced_refresh", band > 0 and edge > 0,
                       f"{band} forced CUs in band CTUs and {edge} in the refreshed column "
                       f"next to the band" if rtl_trace else "no RTL trace")
    if int(keys["bin_drops"]):
        pictures = measure.picture_field(path("model.log"), "bin_drops")
        drops = sum(count for _, count in pictures or [])
        checks.verdict("bin_drops", drops > 0,
                       f"the bin guard dropped {drops} blocks in the model's stream"
                       if pictures else "no picture line in model.log")
    charges = measure.ctu_charges(path("model.log")) or []
    target = int(keys["nxn_cus"])
    if target:
        most = max((nxn for _, nxn in charges), default=-1)
        checks.verdict("nxn_cus", most >= target,
                       f"at most {most} CUs with NxN in the CU list of one CTU, at least "
                       f"{target} required" if charges else "no CTU line in model.log")
    if int(keys["s2_charge"]):
        measured = [int(cycles) for cycles in re.findall(r"md_cycles ctu \d+ cycles (\d+)", log)]
        over = [(index, cycles, charge) for index, (cycles, (charge, _)) in
                enumerate(zip(measured, charges)) if cycles > charge]
        ok = bool(measured) and len(measured) == len(charges) and not over
        if not measured or not charges:
            detail = "no md_cycles lines in rtl.log" if not measured else "no CTU line in model.log"
        else:
            detail = ", ".join(f"CTU {index} {cycles} of {charge} cycles" for index, (cycles, (
                charge, _)) in enumerate(zip(measured, charges)))
            detail = f"S2 measured against the charge: {detail}"
            if len(measured) != len(charges):
                detail += f"; {len(measured)} CTUs measured, {len(charges)} in the model"
        checks.verdict("s2_charge", ok, detail)
    if keys["trace_points"]:
        wanted = trace_points(keys["trace_points"])
        bins = cover_points.trace_bins()
        unknown = [name for name in wanted if name not in bins]
        problem = f"no such cover point: {', '.join(unknown)}" if unknown else None
        if problem is None and not os.path.exists(path("rtl.trace")):
            problem = "no RTL trace"
        if problem is None:
            try:
                cover_points.count_trace(path("rtl.trace"), bins)
            except (ValueError, KeyError, IndexError) as error:
                problem = f"trace not understood: {error}"
        missed = [name for name in wanted if not bins.get(name)]
        detail = problem or f"{len(wanted) - len(missed)} of {len(wanted)} points hit" + (
            f", not hit: {', '.join(missed)}" if missed else "")
        checks.verdict("trace_points", problem is None and not missed, detail)
    if keys["cover_properties"]:
        wanted = [name.strip() for name in keys["cover_properties"].split(",") if name.strip()]
        data = path("coverage.dat")
        # Verilator writes the file at the end of its run, so one older than this run's source
        # is left from an earlier run
        if os.path.exists(data) and os.path.getmtime(data) >= os.path.getmtime(path("source.yuv")):
            hits = {}
            for (_, local), count in cover_points.read_cover_points(data, os.getcwd()).items():
                hits[local] = hits.get(local, 0) + count
            unknown = [name for name in wanted if name not in hits]
            missed = [name for name in wanted if not hits.get(name)]
            detail = f"no such cover property: {', '.join(unknown)}" if unknown else \
                f"{len(wanted) - len(missed)} of {len(wanted)} hit" + (
                    f", not hit: {', '.join(missed)}" if missed else "")
            checks.verdict("cover_properties", not missed, detail)
        else:
            checks.verdict("cover_properties", False, "no coverage.dat from this Verilator run")
    if int(keys["sao_used"]):
        count = measure.sao_on(rtl_trace)
        checks.verdict("sao_used", count > 0, f"{count} CTUs with SAO on")
    if int(keys["report_s2"]):
        longest = measure.s2_cycles(log)
        checks.verdict("s2_reported", longest is not None,
                       f"longest S2 {longest[0]} cycles at CTU {longest[1]}, MAX_SLOT {max_slot}"
                       if longest else "no md_cycles lines in rtl.log")
    if int(keys["report_s0"]):
        longest = measure.s0_cycles(log)
        budget = int(keys["s0_budget"])
        checks.verdict("s0_reported", longest is not None and (budget == 0 or longest[0] <= budget),
                       f"longest S0 {longest[0]} cycles at CTU {longest[1]}"
                       + (f", budget {budget}" if budget else "")
                       if longest else "no fetch_cycles lines in rtl.log")
    if int(keys["report_s4"]):
        longest = measure.s4_cycles(log)
        checks.verdict("s4_reported", longest is not None,
                       f"longest S4 {longest[0]} cycles at CTU {longest[1]}"
                       if longest else "no alr_cabac cycle lines in rtl.log")
    if keys["rc_mode"] == "cbr":
        figures = measure.rate(keys, log)
        if figures is None:
            checks.verdict("rate", False, "no picture finished")
        else:
            worst, worst_frame, fullest, fullest_frame, _ = figures
            checks.verdict("rate", worst <= 1.0 and fullest <= 1.0,
                           f"largest picture after the first {100 * worst:.0f}% of 1.25 F "
                           f"(frame {worst_frame}), fullest buffer {100 * fullest:.0f}% of F "
                           f"(frame {fullest_frame})")

    if skip:
        missing = sorted(skip - set(error_frames))
        checks.verdict("error_reported", not missing,
                       f"ERR_STATUS set in frames {sorted(error_frames)}, expected {sorted(skip)}")

    print(f"{checks.failed} checks failed")
    sys.exit(1 if checks.failed else 0)


if __name__ == "__main__":
    main()
