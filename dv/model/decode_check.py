#!/usr/bin/env python3
"""Decodes a stream with ffmpeg and compares it with reconstructed frames.

usage: decode_check.py CONFIG STREAM.hevc RECON.yuv
"""
import subprocess
import sys

import numpy as np


def read_keys(path):
    keys = {"width": "64", "height": "64", "conf_right": "0", "conf_bottom": "0",
            "format": "nv12"}
    with open(path) as f:
        for line in f:
            line = line.split("#", 1)[0].strip()
            if "=" in line:
                key, value = line.split("=", 1)
                keys[key.strip()] = value.strip()
    return keys


def frames_of(data, width, height, p010):
    samples = np.frombuffer(data, dtype="<u2" if p010 else np.uint8)
    size = width * height * 3 // 2
    if samples.size % size:
        return None
    return samples.reshape(-1, size)


def crop(frame, width, height, out_w, out_h):
    luma = frame[:width * height].reshape(height, width)[:out_h, :out_w]
    chroma = frame[width * height:].reshape(height // 2, width)[:out_h // 2, :out_w]
    return np.concatenate([luma.ravel(), chroma.ravel()])


def main():
    if len(sys.argv) != 4:
        print(__doc__.strip())
        return 2
    keys = read_keys(sys.argv[1])
    width, height = int(keys["width"]), int(keys["height"])
    out_w = width - int(keys["conf_right"])
    out_h = height - int(keys["conf_bottom"])
    p010 = keys["format"] == "p010"

    run = subprocess.run(
        ["ffmpeg", "-nostdin", "-v", "error", "-i", sys.argv[2], "-f", "rawvideo",
         "-pix_fmt", "p010le" if p010 else "nv12", "-"],
        capture_output=True)
    if run.returncode != 0 or run.stderr.strip():
        print("decode error: " + run.stderr.decode(errors="replace").strip()[:2000])
        return 1

    decoded = frames_of(run.stdout, out_w, out_h, p010)
    with open(sys.argv[3], "rb") as f:
        recon = frames_of(f.read(), width, height, p010)
    if decoded is None or recon is None:
        print("decoded output or reconstruction is not a whole number of frames")
        return 1
    if len(decoded) != len(recon):
        print(f"ffmpeg gave {len(decoded)} frames, the reconstruction holds {len(recon)}")
        return 1
    for index in range(len(recon)):
        expected = crop(recon[index], width, height, out_w, out_h)
        diff = np.nonzero(decoded[index] != expected)[0]
        if diff.size:
            pos = int(diff[0])
            if pos < out_w * out_h:
                where = f"luma x {pos % out_w} y {pos // out_w}"
            else:
                pos -= out_w * out_h
                where = (f"{'Cr' if pos % 2 else 'Cb'} x {(pos % out_w) // 2} "
                         f"y {pos // out_w}")
            print(f"frame {index}: {diff.size} samples differ, first at {where}: "
                  f"decoded {decoded[index][diff[0]]}, reconstruction {expected[diff[0]]}")
            return 1
    print(f"{len(recon)} frames decode to the reconstruction")
    return 0


if __name__ == "__main__":
    sys.exit(main())
