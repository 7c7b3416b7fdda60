#!/usr/bin/env python3
"""Reads a top-level test file and turns it into testbench and model settings."""
import random
import sys

sys.dont_write_bytecode = True
import draw  # noqa: E402

DEFAULTS = {
    "width": "64", "height": "64", "conf_right": "0", "conf_bottom": "0",
    "format": "nv12", "frames": "2", "qp": "32", "min_qp": "0", "max_qp": "51",
    "qg_depth": "0", "rc_mode": "fixed", "rc_frame_bits": "0", "rc_ctu_bits": "0",
    "rc_peak_bits": "0", "aq": "0", "roi": "0", "sao": "1", "dbk": "1", "amp": "1",
    "tmvp": "1", "idr_period": "0", "refresh_width": "0", "force_idr": "",
    "source": "testsrc2", "seed": "1",
    "read_latency_min": "1", "read_latency_max": "20", "read_rate": "1/1",
    "resp_delay_max": "4", "error_ranges": "",
    "axis_backpressure": "0", "row_sync": "1", "row_pacing": "0", "camera_lead": "0",
    "stream": "1", "ring": "0", "ring_size": "65536", "ring_poll": "1000", "soft_reset": "",
    "hard_reset": "", "sim": "verilator", "max_cycles": "2000000", "progress": "0", "draw": "0",
    "true_vector": "0", "sao_used": "0", "report_s2": "0", "refresh_recovery": "0",
    "report_s4": "0", "report_s0": "0", "s0_budget": "0", "roi_map": "zero", "aligned": "1",
    "edge_vectors": "0", "refresh_motion": "0", "carry_run": "0", "guard_reserve": "0",
    "forced_refresh": "0", "bin_drops": "0", "nxn_cus": "0", "s2_charge": "0",
    "trace_points": "", "cover_properties": "",
    "reset_when": "",
    "changes": "",
    "tready_hold": "", "wready_percent": "100", "write_stalls": "", "reset_repeat": "0",
}

ENCODER_KEYS = [
    "width", "height", "conf_right", "conf_bottom", "format", "frames", "qp", "min_qp",
    "max_qp", "qg_depth", "rc_mode", "rc_frame_bits", "rc_ctu_bits", "rc_peak_bits", "aq",
    "roi", "sao", "dbk", "amp", "tmvp", "idr_period", "refresh_width", "force_idr", "source",
    "seed",
]

ROI_FILE = "roi.bin"

# Memory map of the testbench: one 16 MB region per buffer above 4 GB
REGIONS = ["src0_y", "src0_c", "src1_y", "src1_c", "rec0_y", "rec0_c", "rec1_y", "rec1_c",
           "mv0", "mv1", "roi", "ring"]
MAP_BASE = 0x10_0000_0000
RC_MODES = {"fixed": 0, "cbr": 1, "vbr": 2}
ERROR_KINDS = {"r": 1, "w": 2, "rw": 3, "dr": 5, "dw": 6, "drw": 7}
RESET_TRAFFIC = {"reads": 1, "writes": 2, "packet": 4, "rec_data": 8}


def load(path):
    """The keys of a test file. With draw = 1 the seed draws every key the file leaves out."""
    given = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            if "=" not in line:
                raise ValueError(f"{path}:{number}: not a key = value line")
            key, value = (part.strip() for part in line.split("=", 1))
            if key not in DEFAULTS:
                raise ValueError(f"{path}:{number}: unknown key '{key}'")
            given[key] = value
    keys = dict(DEFAULTS)
    if given.get("draw", "0") == "1":
        drawn = draw.config(int(given.get("seed", DEFAULTS["seed"]), 0))
        unknown = set(drawn) - set(DEFAULTS)
        if unknown:
            raise ValueError(f"the draw made unknown keys {sorted(unknown)}")
        keys.update(drawn)
    keys.update(given)
    return keys


def frame_list(text):
    return [int(item) for item in text.replace(" ", "").split(",") if item]


def error_ranges(keys):
    """Yields (start, length, kind, frame) for every entry of error_ranges."""
    for entry in (item.strip() for item in keys["error_ranges"].split(",")):
        if not entry:
            continue
        where, frame = entry.split("@")
        region_offset, length, kind = where.split(":")
        region, offset = region_offset.split("+")
        base = MAP_BASE + (REGIONS.index(region.strip()) << 24)
        yield base + int(offset, 0), int(length, 0), ERROR_KINDS[kind.strip()], int(frame)


def reset_frame(keys):
    for name in ("soft_reset", "hard_reset"):
        if keys[name]:
            return int(keys[name].split(":")[0])
    return None


def error_frames(keys):
    return sorted({frame for _, _, _, frame in error_ranges(keys)})


def model_idr_frames(keys):
    """IDR frames the model must produce: forced ones, after a reset, after an error."""
    frames = set(frame_list(keys["force_idr"]))
    if reset_frame(keys) is not None:
        frames.add(reset_frame(keys))
    frames.update(frame + 1 for frame in error_frames(keys))
    return sorted(frame for frame in frames if frame < int(keys["frames"]))


# Keys that a test may change between pictures, and the ones the model takes
CHANGE_KEYS = ["sao", "dbk", "amp", "tmvp", "qg_depth", "ring_size"]
MODEL_CHANGE_KEYS = ["sao", "dbk", "amp", "tmvp", "qg_depth"]


def changes(keys):
    """(frame, key, value) for every entry of changes, FRAME:KEY=VALUE;KEY=VALUE, FRAME:..."""
    result = []
    for entry in (item.strip() for item in keys["changes"].split(",")):
        if not entry:
            continue
        frame, settings = entry.split(":", 1)
        frame = int(frame)
        if not 1 <= frame < int(keys["frames"]):
            raise ValueError(f"change at frame {frame}, outside 1 to frames - 1")
        for setting in (item.strip() for item in settings.split(";")):
            key, value = (part.strip() for part in setting.split("="))
            if key not in CHANGE_KEYS:
                raise ValueError(f"'{key}' cannot be changed between pictures")
            result.append((frame, key, int(value, 0)))
    return result


def roi_values(keys):
    """The ROI map as signed bytes in CTU raster order, or None for the all-zero map."""
    name, *rest = keys["roi_map"].split(":")
    if name == "zero":
        return None
    columns = -(-int(keys["width"]) // 32)
    rows = -(-int(keys["height"]) // 32)
    if name == "random":
        low, high = (int(value) for value in rest)
        rng = random.Random(int(keys["seed"]))
        return [rng.randint(low, high) for _ in range(columns * rows)]
    if name == "const":
        return [int(rest[0])] * (columns * rows)
    raise ValueError(f"unknown roi_map '{keys['roi_map']}'")


def plusargs(keys, source, out):
    args = [f"+source={source}", f"+out={out}"]
    if roi_values(keys) is not None:
        args.append(f"+roi_file={ROI_FILE}")
    for key in ("width", "height", "conf_right", "conf_bottom", "frames", "qp", "min_qp",
                "max_qp", "qg_depth", "rc_frame_bits", "rc_ctu_bits", "rc_peak_bits", "aq",
                "roi", "sao", "dbk", "amp", "tmvp", "idr_period", "refresh_width", "seed",
                "read_latency_min", "read_latency_max", "resp_delay_max", "axis_backpressure",
                "row_sync",
                "row_pacing", "camera_lead", "stream", "ring", "ring_size", "ring_poll",
                "max_cycles", "progress", "aligned"):
        args.append(f"+{key}={int(keys[key], 0)}")
    args.append(f"+p010={1 if keys['format'] == 'p010' else 0}")
    beats, cycles = (int(part, 0) for part in keys["read_rate"].split("/"))
    args += [f"+read_rate_beats={beats}", f"+read_rate_cycles={cycles}"]
    if int(keys["report_s2"]):
        args.append("+md_cycles")
    if int(keys["report_s4"]):
        args.append("+alr_cycle_log")
    if int(keys["report_s0"]):
        args.append("+fetch_cycles")
    args.append(f"+rc_mode={RC_MODES[keys['rc_mode']]}")
    if keys["force_idr"]:
        args.append("+force_idr=" + ",".join(str(f) for f in frame_list(keys["force_idr"])))
    for name in ("soft_reset", "hard_reset"):
        if keys[name]:
            args.append(f"+{name}={keys[name]}")
    if keys["reset_when"]:
        mask = 0
        for item in keys["reset_when"].split("+"):
            mask |= RESET_TRAFFIC[item.strip()]
        args.append(f"+reset_when={mask}")
    for index, (start, length, kind, frame) in enumerate(error_ranges(keys)):
        args.append(f"+error_range{index}={start:x}:{length:x}:{kind}:{frame}")
    if changes(keys):
        args.append("+changes=" + ",".join(f"{frame}:{key}:{value}"
                                           for frame, key, value in changes(keys)))
    if keys["tready_hold"]:
        frame, cycles = (int(part, 0) for part in keys["tready_hold"].split(":"))
        args.append(f"+tready_hold={frame}:{cycles}")
    args.append(f"+wready_percent={int(keys['wready_percent'], 0)}")
    if keys["write_stalls"]:
        windows = [entry.strip() for entry in keys["write_stalls"].split(",") if entry.strip()]
        for entry in windows:
            start, length = (int(part, 0) for part in entry.split(":"))
            if start < 0 or length <= 0:
                raise ValueError(f"write stall '{entry}' is not START:LENGTH")
        args.append("+write_stalls=" + ",".join(windows))
    args.append(f"+reset_repeat={int(keys['reset_repeat'], 0)}")
    return args


def model_config(keys, roi_path):
    lines = []
    for key in ENCODER_KEYS:
        value = keys[key]
        if key == "force_idr":
            value = ",".join(str(f) for f in model_idr_frames(keys))
        lines.append(f"{key} = {value}")
    # Rate control and the bin pressure treat a picture after a reset differently from a
    # forced IDR
    if reset_frame(keys) is not None and reset_frame(keys) < int(keys["frames"]):
        lines.append(f"reset_frames = {reset_frame(keys)}")
    if roi_values(keys) is not None:
        lines.append(f"roi_file = {roi_path}")
    model_changes = [f"{frame}:{key}={value}" for frame, key, value in changes(keys)
                     if key in MODEL_CHANGE_KEYS]
    if model_changes:
        lines.append("changes = " + ", ".join(model_changes))
    return "\n".join(lines) + "\n"


def main():
    command, path = sys.argv[1], sys.argv[2]
    keys = load(path)
    if command == "plusargs":
        print(" ".join(plusargs(keys, sys.argv[3], sys.argv[4])))
    elif command == "model-config":
        sys.stdout.write(model_config(keys, sys.argv[3]))
    elif command == "roi-map":
        values = roi_values(keys)
        if values is not None:
            with open(sys.argv[3], "wb") as handle:
                handle.write(bytes(value & 0xFF for value in values))
    elif command == "show":
        for key in sorted(keys):
            print(f"{key} = {keys[key]}")
    elif command == "get":
        print(keys[sys.argv[3]])
    else:
        raise SystemExit(f"unknown command {command}")


if __name__ == "__main__":
    main()
