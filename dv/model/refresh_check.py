#!/usr/bin/env python3
"""Checks that column intra refresh recovers a decoder that holds other pictures.

usage: refresh_check.py MODEL CONFIG SOURCE.yuv OUT

OUT.hevc and OUT.yuv are the model's stream and reconstruction of CONFIG and
SOURCE.yuv. The script encodes a second stream from the source mirrored and
inverted, and splices its first pictures in front of the rest of OUT.hevc,
once after its IDR picture and once up to the first band wrap, so a decoder
joins holding other samples and, at the wrap, other motion. After ffmpeg has decoded each
spliced stream, every later picture must equal OUT.yuv left of the band's
right edge, less the four luma and two chroma columns that deblocking and SAO
take from the unrefreshed side. The first picture after the join must differ
right of the band, or the check would prove nothing.
"""
import os
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
from decode_check import crop, frames_of, read_keys  # noqa: E402

START = b"\x00\x00\x00\x01"
PARAMETER_TYPES = (32, 33, 34)


def nal_units(data):
    """The NAL units of an Annex B stream with their start codes, in order."""
    starts = []
    index = data.find(START)
    while index >= 0:
        starts.append(index)
        index = data.find(START, index + 4)
    return [data[a:b] for a, b in zip(starts, starts[1:] + [len(data)])]


def nal_type(unit):
    return (unit[4] >> 1) & 0x3F


def pictures(units):
    """The NAL units grouped by picture; parameter sets go with the picture after them."""
    groups, pending = [], []
    for unit in units:
        if nal_type(unit) in PARAMETER_TYPES:
            pending.append(unit)
        elif unit[6] >> 7:
            groups.append(pending + [unit])
            pending = []
        else:
            groups[-1].append(unit)
    return groups


def refresh_columns(frames, width, ctu_cols):
    """The band column of each picture in coding order, None for the IDR picture."""
    columns, position = [None], 0
    for _ in range(1, frames):
        columns.append(position)
        position = 0 if position + width >= ctu_cols else position + width
    return columns


def decode(path, p010):
    run = subprocess.run(
        ["ffmpeg", "-nostdin", "-v", "error", "-i", path, "-f", "rawvideo",
         "-pix_fmt", "p010le" if p010 else "nv12", "-"], capture_output=True)
    if run.returncode != 0 or run.stderr.strip():
        return None, "decode error: " + run.stderr.decode(errors="replace").strip()[:2000]
    return run.stdout, None


def main():
    if len(sys.argv) != 5:
        print(__doc__.strip())
        return 2
    model, config, source, out = sys.argv[1:]
    keys = read_keys(config)
    for key in ("idr_period", "force_idr"):
        if keys.get(key, "0") not in ("", "0"):
            print(f"{key} is set, and the check needs one IDR picture")
            return 1
    width, height = int(keys["width"]), int(keys["height"])
    out_w = width - int(keys["conf_right"])
    out_h = height - int(keys["conf_bottom"])
    p010 = keys["format"] == "p010"
    band = int(keys.get("refresh_width", "0"))
    frames = int(keys.get("frames", "2"))
    if band <= 0 or frames < 3:
        print("refresh_width and at least three frames are needed")
        return 1
    ctu_cols = (width + 31) // 32
    columns = refresh_columns(frames, band, ctu_cols)
    joins = [1] + [index for index in range(2, frames - 1) if columns[index] == 0][:1]

    # The same encode from the source mirrored left to right and inverted, so its
    # samples and its horizontal motion differ
    samples = np.fromfile(source, dtype="<u2" if p010 else np.uint8)
    frame_size = width * height * 3 // 2
    mirrored = samples.reshape(-1, frame_size).copy()
    luma = mirrored[:, :width * height].reshape(-1, height, width)
    chroma = mirrored[:, width * height:].reshape(-1, height // 2, width // 2, 2)
    mirrored[:, :width * height] = luma[:, :, ::-1].reshape(-1, width * height)
    mirrored[:, width * height:] = chroma[:, :, ::-1, :].reshape(-1, width * height // 2)
    inverted = ((1023 << 6) - mirrored) & 0xFFC0 if p010 else 255 - mirrored
    other = out + "_other"
    inverted.astype(samples.dtype).tofile(other + "_source.yuv")
    run = subprocess.run([model, config, other + "_source.yuv", other], capture_output=True)
    if run.returncode != 0:
        print("the model failed on the inverted source: " + run.stderr.decode(errors="replace"))
        return 1
    with open(out + ".hevc", "rb") as f:
        ours = pictures(nal_units(f.read()))
    with open(other + ".hevc", "rb") as f:
        theirs = pictures(nal_units(f.read()))
    with open(out + ".yuv", "rb") as f:
        recon = frames_of(f.read(), width, height, p010)
    if len(ours) != frames or len(theirs) != frames or recon is None or len(recon) != frames:
        print("a stream or the reconstruction does not hold one picture per frame")
        return 1

    compared = 0
    for join in joins:
        spliced = f"{other}_join{join}.hevc"
        with open(spliced, "wb") as f:
            f.write(b"".join(b"".join(group) for group in theirs[:join] + ours[join:]))
        data, error = decode(spliced, p010)
        decoded = frames_of(data, out_w, out_h, p010) if data is not None else None
        if decoded is None or len(decoded) != frames:
            print(error or f"the stream spliced at frame {join} decodes to another frame count")
            return 1
        os.remove(spliced)

        for index in range(join, frames):
            right = min(32 * (columns[index] + band), out_w)
            clean = out_w if right == out_w else right - 4
            got = decoded[index]
            expected = crop(recon[index], width, height, out_w, out_h)
            luma = (got[:out_w * out_h].reshape(out_h, out_w),
                    expected[:out_w * out_h].reshape(out_h, out_w))
            # Cb and Cr alternate, so chroma column c of a plane is row index 2c or 2c + 1
            chroma = (got[out_w * out_h:].reshape(out_h // 2, out_w),
                      expected[out_w * out_h:].reshape(out_h // 2, out_w))
            if index == join and not np.any(luma[0][:, right:] != luma[1][:, right:]):
                print(f"the foreign pictures changed nothing right of the band in frame {join}, "
                      "so the check proves nothing")
                return 1
            compared += 1
            for plane, (decoded_plane, expected_plane) in (("luma", luma), ("chroma", chroma)):
                bad = np.argwhere(decoded_plane[:, :clean] != expected_plane[:, :clean])
                if bad.size:
                    y, x = bad[0]
                    where = (f"luma x {x}" if plane == "luma"
                             else f"{'Cr' if x % 2 else 'Cb'} x {x // 2}")
                    print(f"joined at frame {join}: frame {index} differs at {where} y {y}, "
                          f"{len(bad)} {plane} samples (band at CTU column {columns[index]})")
                    return 1
    os.remove(other + "_source.yuv")
    print(f"{compared} pictures recover left of the band, joined at frames "
          f"{', '.join(str(join) for join in joins)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
