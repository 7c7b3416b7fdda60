#!/usr/bin/env python3
"""Motion figure of the model alone over many cell texture pans: pan_sweep.py MODEL OUTDIR [SEED...]"""
import concurrent.futures
import os
import subprocess
import sys

sys.dont_write_bytecode = True
import testfile  # noqa: E402
import vectors  # noqa: E402

CASES = os.path.dirname(os.path.abspath(__file__))

# (dx, dy, qp) in quarter samples: the whole-sample pans first, then the quarter-sample ones
PANS = [
    (12, -12, 28), (4, -12, 22), (20, -16, 23), (-24, -4, 28), (-12, 8, 22), (-20, -8, 24),
    (4, -8, 26), (4, 8, 24), (4, -8, 22), (4, -8, 30),
    (15, 3, 27), (-19, -1, 25), (13, 5, 23), (15, 4, 26), (-5, 2, 26), (5, 6, 28),
    (21, -9, 30), (-9, 10, 26), (-19, -1, 22), (-19, -1, 30),
]
SEEDS = [41, 42, 43, 44, 45]


def run(model, outdir, dx, dy, qp, seed):
    """(hits, counted) of one pan, or None when a step fails."""
    folder = os.path.join(outdir, f"pan_{dx}_{dy}_qp{qp}_seed{seed}")
    os.makedirs(folder, exist_ok=True)
    test = os.path.join(folder, "pan.test")
    with open(test, "w") as handle:
        handle.write(f"width = 192\nheight = 96\nformat = nv12\nframes = 3\nqp = {qp}\n"
                     f"source = pan_cells:dx={dx}:dy={dy}\ntrue_vector = 95\nseed = {seed}\n")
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
        return vectors.motion(trace.read().splitlines(), testfile.load(test))


def main():
    if len(sys.argv) < 3:
        print(__doc__, file=sys.stderr)
        return 2
    model, outdir = os.path.abspath(sys.argv[1]), os.path.abspath(sys.argv[2])
    seeds = [int(seed) for seed in sys.argv[3:]] or SEEDS
    jobs = [(dx, dy, qp, seed) for seed in seeds for dx, dy, qp in PANS]
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        results = list(pool.map(lambda job: run(model, outdir, *job), jobs))
    hits = counted = met = 0
    status = 0
    for (dx, dy, qp, seed), result in zip(jobs, results):
        if result is None:
            print(f"({dx}, {dy}) QP {qp} seed {seed}: FAILED (a step did not run)")
            status = 1
            continue
        share = 100 * result[0] / result[1] if result[1] else 0.0
        ok = result[1] > 0 and share >= 95
        met += ok
        hits, counted = hits + result[0], counted + result[1]
        print(f"({dx}, {dy}) QP {qp} seed {seed}: {result[0]} of {result[1]} ({share:.1f}%)"
              f"{'' if ok else ' below 95%'}")
    share = 100 * hits / counted if counted else 0.0
    print(f"{hits} of {counted} counted inter PUs ({share:.1f}%), {met} of {len(jobs)} pans at 95% "
          "or more")
    return status


if __name__ == "__main__":
    sys.exit(main())
