#!/usr/bin/env python3
"""Motion figure of the model alone over many cell texture pans: pan_sweep.py MODEL OUTDIR [SEED...]

For every seed we draw 16 whole-sample pans and 16 quarter-sample pans of each kind (made with
HEVC's filters and by bilinear interpolation), each at a QP from 22 to 30, of a 192x96 picture
cut from a texture 128 samples larger on every side. With MISSES=1 in the environment every PU
without the true vector is listed."""
import concurrent.futures
import os
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
import testfile  # noqa: E402
import vectors  # noqa: E402

CASES = os.path.dirname(os.path.abspath(__file__))
SEEDS = list(range(1, 9))
PANS_PER_KIND = 16
KINDS = ("whole", "quarter", "bilinear")


def draw_pans(seed):
    """(kind, dx, dy, qp) of the pans of one seed, vectors in quarter samples."""
    rng = np.random.default_rng(1000 + seed)
    pans = []
    for kind in KINDS:
        for _ in range(PANS_PER_KIND):
            qp = int(rng.integers(22, 31))
            while True:
                if kind == "whole":
                    dx, dy = 4 * int(rng.integers(-6, 7)), 4 * int(rng.integers(-4, 5))
                else:
                    dx, dy = int(rng.integers(-24, 25)), int(rng.integers(-16, 17))
                    if dx % 4 == 0 and dy % 4 == 0:
                        continue
                if (dx, dy) != (0, 0):
                    break
            pans.append((kind, dx, dy, qp))
    return pans


def run(model, outdir, number, kind, dx, dy, qp, seed):
    """(hits, counted, misses) of one pan, or None when a step fails. A seed can draw the same
    pan twice, so the folder carries the job's number."""
    folder = os.path.join(outdir, f"pan{number}_{kind}_{dx}_{dy}_qp{qp}_seed{seed}")
    interp = ":interp=bilinear" if kind == "bilinear" else ""
    os.makedirs(folder, exist_ok=True)
    test = os.path.join(folder, "pan.test")
    with open(test, "w") as handle:
        handle.write(f"width = 192\nheight = 96\nformat = nv12\nframes = 3\nqp = {qp}\n"
                     f"min_qp = -12\nsource = pan_cells:dx={dx}:dy={dy}:margin=128{interp}\n"
                     f"true_vector = 95\nseed = {seed}\n")
    source, roi, config = (os.path.join(folder, name) for name in ("source.yuv", "roi.bin", "model.test"))
    steps = [[sys.executable, os.path.join(CASES, "make_source.py"), test, source],
             [sys.executable, os.path.join(CASES, "testfile.py"), "roi-map", test, roi]]
    for step in steps:
        if subprocess.run(step, capture_output=True).returncode != 0:
            return None
    with open(config, "w") as handle:
        result = subprocess.run([sys.executable, os.path.join(CASES, "testfile.py"), "model-config",
                                 test, roi], stdout=handle)
    if result.returncode != 0:
        return None
    with open(os.path.join(folder, "model.log"), "w") as log:
        if subprocess.run([model, config, source, os.path.join(folder, "model")], stdout=log,
                          stderr=log).returncode != 0:
            return None
    with open(os.path.join(folder, "model.trace")) as trace:
        return vectors.motion(trace.read().splitlines(), testfile.load(test), misses=True)


def main():
    if len(sys.argv) < 3:
        print(__doc__, file=sys.stderr)
        return 2
    model, outdir = os.path.abspath(sys.argv[1]), os.path.abspath(sys.argv[2])
    seeds = [int(seed) for seed in sys.argv[3:]] or SEEDS
    jobs = [(kind, dx, dy, qp, seed) for seed in seeds for kind, dx, dy, qp in draw_pans(seed)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        results = list(pool.map(lambda item: run(model, outdir, item[0], *item[1]),
                                enumerate(jobs)))
    totals = {kind: [0, 0, 0, 0] for kind in KINDS}
    listing = os.environ.get("MISSES") == "1"
    status = 0
    for (kind, dx, dy, qp, seed), result in zip(jobs, results):
        if result is None:
            print(f"({dx}, {dy}) QP {qp} seed {seed}: FAILED (a step did not run)")
            status = 1
            continue
        if listing:
            for miss in result[2]:
                print(f"  miss {kind} ({dx}, {dy}) QP {qp} seed {seed}: {miss}")
        share = 100 * result[0] / result[1] if result[1] else 0.0
        ok = result[1] > 0 and share >= 95
        total = totals[kind]
        total[0], total[1], total[2], total[3] = (total[0] + result[0], total[1] + result[1],
                                                  total[2] + ok, total[3] + 1)
        print(f"{kind} ({dx}, {dy}) QP {qp} seed {seed}: {result[0]} of {result[1]} ({share:.1f}%)"
              f"{'' if ok else ' below 95%'}")
    for kind, (hits, counted, met, runs) in totals.items():
        share = 100 * hits / counted if counted else 0.0
        print(f"{kind} pans: {hits} of {counted} counted inter PUs ({share:.1f}%), {met} of "
              f"{runs} runs at 95% or more")
    return status


if __name__ == "__main__":
    sys.exit(main())
