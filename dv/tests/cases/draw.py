#!/usr/bin/env python3
"""Draws the keys of a random top-level test from its seed."""
import random
import sys

# Coding features that are built. The others stay off in the draw until they land, because
# the model would code them and the RTL would not (Verification, Test plan).
BUILT = {"dbk", "amp", "tmvp", "roi", "qg_depth"}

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


def error_range(rng, keys, frame):
    """One range inside the picture that the frame surely reads or writes, SLVERR or DECERR."""
    width, height = int(keys["width"]), int(keys["height"])
    sample = 2 if keys["format"] == "p010" else 1
    row_bytes = width * sample
    stride = ((row_bytes + 63) // 64) * 64 + 64
    kind = rng.choice(["read", "write"])
    plane = rng.choice(["y", "c"])
    rows = height if plane == "y" else height // 2
    if kind == "read":
        region = f"src{frame % 2}_{plane}"
    elif rng.random() < 0.25:
        region = f"mv{frame % 2}"
        mv_stride = ((((width + 15) // 16) * 8 + 15) // 16) * 16
        rows, row_bytes, stride = (height + 15) // 16, ((width + 15) // 16) * 8, mv_stride
    else:
        region = f"rec{frame % 2}_{plane}"
    y = rng.randrange(rows)
    x = 16 * rng.randrange(max(1, row_bytes // 16))
    length = 16 * rng.randint(1, 16)
    letter = ("d" if rng.random() < 0.5 else "") + ("r" if kind == "read" else "w")
    return f"{region}+{y * stride + x:#x}:{length:#x}:{letter}@{frame}"


def config(seed):
    rng = random.Random(seed)
    frames = 3
    keys = {"seed": str(seed), "frames": str(frames), "sim": "verilator"}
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
    for name in ("sao", "dbk", "amp", "tmvp", "roi"):
        keys[name] = str(rng.randint(0, 1)) if name in BUILT else "0"
    keys["qg_depth"] = str(rng.randint(0, 2)) if "qg_depth" in BUILT else "0"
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

    # At most one of: an error response, a reset, the stream ring
    ctus = -(-width // CTU) * -(-height // CTU)
    event = rng.choice(["none", "error", "soft_reset", "hard_reset", "ring"])
    if event == "error":
        keys["error_ranges"] = error_range(rng, keys, rng.randint(0, frames - 1))
    elif event in ("soft_reset", "hard_reset"):
        keys[event] = f"{rng.randint(0, frames - 1)}:{rng.randint(20, (ctus + 4) * 500)}"
    elif event == "ring":
        keys["ring"] = "1"
        keys["stream"] = "0" if rng.random() < 0.3 else "1"
        keys["ring_size"] = str(16 * rng.randint(64, 4096))
        keys["ring_poll"] = str(rng.randint(200, 3000))

    # Watchdog: twice the longest slots of every frame, plus camera pacing
    rows = -(-height // CTU)
    per_frame = (ctus + 6) * 3200 * 2 + int(keys.get("row_pacing", "0")) * (rows + 1)
    keys["max_cycles"] = str((frames + 1) * per_frame + 100000)
    return keys


if __name__ == "__main__":
    for key, value in sorted(config(int(sys.argv[1])).items()):
        print(f"{key} = {value}")
