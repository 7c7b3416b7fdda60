#!/usr/bin/env python3
"""Draws the keys of a random top-level test from its seed."""
import random
import sys

# Features that the draw turns on
BUILT = {"sao", "dbk", "amp", "tmvp", "roi", "qg_depth", "aq", "cbr", "vbr", "roi_map", "refresh"}

SOURCES = ["testsrc2", "mandelbrot", "smptehdbars", "pan", "noise", "mosaic"]
CTU = 32


def size(rng, largest):
    """A multiple of 8 from 8 up to `largest`, one CTU or less a quarter of the time."""
    if rng.random() < 0.25:
        return rng.choice([8, 16, 24, 32])
    return 8 * rng.randint(5, largest // 8)


def source(rng, frames):
    name = rng.choice(SOURCES)
    if name == "pan":
        return f"pan:dx={rng.randint(-12, 12)}:dy={rng.randint(-12, 12)}"
    if name == "mosaic":
        return f"mosaic:size={rng.choice([8, 16])}:cut={rng.randint(0, frames - 1)}"
    return name


def geometry(keys):
    width, height = int(keys["width"]), int(keys["height"])
    sample = 2 if keys["format"] == "p010" else 1
    row_bytes = width * sample
    stride = ((row_bytes + 63) // 64) * 64 + 64
    return width, height, row_bytes, stride


def buffers(keys, frame):
    """Source and reconstruction buffer of a frame. A frame cut by a reset is encoded again from
    the next camera frame, and the reconstruction buffers start again from 0 after it."""
    reset = None
    for name in ("soft_reset", "hard_reset"):
        if name in keys:
            reset = int(keys[name].split(":")[0])
    camera = frame + (1 if reset is not None and frame >= reset else 0)
    rec = (frame - reset) % 2 if reset is not None and frame >= reset else frame % 2
    return camera % 2, rec


def error_range(rng, keys, frame):
    """One range that the frame surely reads or writes, SLVERR or DECERR."""
    width, height, row_bytes, stride = geometry(keys)
    source_buffer, rec_buffer = buffers(keys, frame)
    columns, rows = -(-width // CTU), -(-height // CTU)
    targets = ["src", "rec", "mv"]
    if keys.get("roi") == "1":
        targets.append("roi")
    if keys.get("ring") == "1":
        targets.append("ring")
    target = rng.choice(targets)
    decode = "d" if rng.random() < 0.5 else ""
    if target == "roi":
        roi_stride = -(-columns // 16) * 16
        return f"roi+{rng.randrange(rows) * roi_stride:#x}:0x10:{decode}r@{frame}"
    if target == "ring":
        # Every ring line of the frame fails, so the first one of the frame does
        return f"ring+0x0:{int(keys['ring_size']):#x}:{decode}w@{frame}"
    plane = rng.choice(["y", "c"])
    lines = height if plane == "y" else height // 2
    if target == "mv":
        lines = (height + 15) // 16
        row_bytes = ((width + 15) // 16) * 8
        stride = ((row_bytes + 15) // 16) * 16
        region = f"mv{rec_buffer}"
    else:
        region = f"{target}{source_buffer if target == 'src' else rec_buffer}_{plane}"
    y = rng.randrange(lines)
    x = 16 * rng.randrange(max(1, row_bytes // 16))
    length = 16 * rng.randint(1, 16)
    kind = "r" if target == "src" else "w"
    return f"{region}+{y * stride + x:#x}:{length:#x}:{decode}{kind}@{frame}"


def rate_control(rng, keys, width, height):
    """CBR or capped VBR at 4 to 20 Mbit/s of a 1080p60 stream, scaled to the picture."""
    ctus = -(-width // CTU) * -(-height // CTU)
    rows = -(-height // CTU)
    rate = rng.randint(4, 20) * 1_000_000
    frame_bits = rate * width * height // (60 * 1920 * 1080) + 80 * rows
    keys["rc_mode"] = rng.choice([mode for mode in ("cbr", "vbr") if mode in BUILT])
    keys["rc_frame_bits"] = str(frame_bits)
    keys["rc_ctu_bits"] = str(frame_bits // ctus)
    if keys["rc_mode"] == "vbr":
        keys["rc_peak_bits"] = str(frame_bits * rng.randint(3, 6) // 2)
    low = int(keys["min_qp"])
    keys["min_qp"] = str(rng.randint(low, 30))
    keys["max_qp"] = str(rng.randint(int(keys["min_qp"]) + 10, 51))
    keys["qp"] = str(rng.randint(int(keys["min_qp"]), int(keys["max_qp"])))


def refresh(late, keys, width):
    """A band of 1 to half the CTU columns, now and then up to one column past the picture. The
    register is written before the first picture, which is IDR, and again only after a block
    reset, so the width changes only together with an IDR picture (Search window, Intra
    refresh)."""
    columns = -(-width // CTU)
    if late.random() < 0.75:
        keys["refresh_width"] = str(late.randint(1, max(1, columns // 2)))
    else:
        keys["refresh_width"] = str(late.randint(1, columns + 1))


def recovery_runs(keys, width):
    """Whether the refresh recovery check has a cycle to judge: no picture but the first is
    IDR, and the band of picture 1 or 2 reaches the last column."""
    columns = -(-width // CTU)
    band = int(keys.get("refresh_width", "0"))
    idr_events = ("idr_period", "force_idr", "soft_reset", "hard_reset", "error_ranges")
    return band > 0 and not any(name in keys for name in idr_events) and 2 * band >= columns


def config(seed):
    rng = random.Random(seed)
    # Features that joined the draw later take their own generator, so every key drawn before
    # them stays as it was for every seed
    late = random.Random(f"late-{seed}")
    frames = 3
    keys = {"seed": str(seed), "frames": str(frames), "sim": "both"}
    keys["width"] = str(size(rng, 256))
    keys["height"] = str(size(rng, 192))
    keys["format"] = rng.choice(["nv12", "p010"])
    low = -12 if keys["format"] == "p010" else 0
    keys["min_qp"] = str(low)
    keys["qp"] = str(rng.randint(low, 51))
    width, height = int(keys["width"]), int(keys["height"])
    if rng.random() < 0.3:
        keys["conf_right"] = str(2 * rng.randint(0, min(4, (width - 8) // 2)))
        keys["conf_bottom"] = str(2 * rng.randint(0, min(4, (height - 8) // 2)))

    # Coding options
    for name in ("sao", "dbk", "amp", "tmvp", "roi", "aq"):
        keys[name] = str(rng.randint(0, 1)) if name in BUILT else "0"
    keys["qg_depth"] = str(rng.randint(0, 2)) if "qg_depth" in BUILT else "0"
    if keys["roi"] == "1" and "roi_map" in BUILT and late.random() < 0.7:
        keys["roi_map"] = late.choice(["random:-128:127", "random:-8:8", "const:-51", "const:51"])
    if rng.random() < 0.4 and BUILT & {"cbr", "vbr"}:
        rate_control(rng, keys, width, height)
    if "refresh" in BUILT and late.random() < 0.4:
        refresh(late, keys, width)
    if rng.random() < 0.2:
        keys["idr_period"] = str(rng.randint(1, 3))
    if rng.random() < 0.2:
        keys["force_idr"] = str(rng.randint(1, frames - 1))
    keys["source"] = source(rng, frames)

    # Memory, stream and camera
    keys["read_latency_max"] = str(rng.randint(1, 150))
    keys["resp_delay_max"] = str(rng.randint(0, 8))
    keys["axis_backpressure"] = str(rng.randint(0, 30))
    keys["row_sync"] = "1" if rng.random() < 0.8 else "0"
    if keys["row_sync"] == "1" and rng.random() < 0.5:
        keys["row_pacing"] = str(rng.randint(1000, 20000))

    # Events: a reset, an error response, both, or the stream ring. Both resets return the ring
    # pointers to 0, so a reset runs with the stream port alone.
    ctus = -(-width // CTU) * -(-height // CTU)
    event = rng.choice(["none", "error", "soft_reset", "hard_reset", "ring", "reset_error",
                        "ring_error"])
    if event in ("ring", "ring_error"):
        keys["ring"] = "1"
        keys["stream"] = "0" if event == "ring" and rng.random() < 0.3 else "1"
        keys["ring_size"] = str(16 * rng.randint(64, 4096))
        keys["ring_poll"] = str(rng.randint(200, 3000))
    if event in ("soft_reset", "hard_reset", "reset_error"):
        kind = event if event != "reset_error" else rng.choice(["soft_reset", "hard_reset"])
        keys[kind] = f"{rng.randint(0, frames - 1)}:{rng.randint(20, (ctus + 4) * 500)}"
    if event in ("error", "reset_error", "ring_error"):
        error_frame = rng.randint(0, frames - 1)
        if event == "ring_error":
            keys["error_ranges"] = f"ring+0x0:{int(keys['ring_size']):#x}:" \
                f"{'d' if rng.random() < 0.5 else ''}w@{error_frame}"
        else:
            keys["error_ranges"] = error_range(rng, keys, error_frame)

    if recovery_runs(keys, width):
        keys["refresh_recovery"] = "1"

    # Watchdog: twice the longest slots of every frame, plus camera pacing
    rows = -(-height // CTU)
    per_frame = (ctus + 6) * 3200 * 2 + int(keys.get("row_pacing", "0")) * (rows + 1)
    keys["max_cycles"] = str((frames + 2) * per_frame + 100000)
    return keys


if __name__ == "__main__":
    for key, value in sorted(config(int(sys.argv[1])).items()):
        print(f"{key} = {value}")
