"""Intra refresh recovery: the stream decoded without the pictures before the refresh start."""
import os
import subprocess

import numpy as np


def band_columns(nal_frames, ctu_cols, refresh_width):
    """refresh_col of every frame, None for IDR pictures, as the Interface page's rule gives it."""
    columns = []
    following = 0
    for is_idr in nal_frames:
        if is_idr:
            columns.append(None)
            following = 0
            continue
        columns.append(following)
        following = following + refresh_width
        if following >= ctu_cols:
            following = 0
    return columns


def idr_flags(units):
    """One flag per frame of an access_units() list: the frame's slices are IDR."""
    flags = {}
    for frame, _, _, nal_type in units:
        if nal_type in (1, 19, 20):
            flags.setdefault(frame, nal_type in (19, 20))
    return [flags[frame] for frame in sorted(flags)]


def refresh_start(idr, columns, ctu_cols, refresh_width):
    """The latest picture with the band at column 0 whose cycle reaches the last column before
    the stream ends or the next IDR picture. A start after a P picture is the stronger case,
    because the decoder then lacks motion as well as samples."""
    chosen = None
    for start in range(1, len(idr)):
        if idr[start] or columns[start] != 0:
            continue
        for frame in range(start, len(idr)):
            if idr[frame]:
                break
            if columns[frame] + refresh_width >= ctu_cols:
                chosen = start
                break
    return chosen


def decode_tolerant(stream_path, out_path, pix_fmt):
    """ffmpeg's decode of a stream that starts without its reference pictures. It reports the
    missing references as errors, so only the exit code and the frame count are judged."""
    result = subprocess.run(
        ["ffmpeg", "-y", "-v", "error", "-f", "hevc", "-i", stream_path, "-f", "rawvideo", "-pix_fmt",
         pix_fmt, out_path], stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    return result.returncode == 0, result.stderr.strip()


def check(stream, units, outdir, keys, full_decoded):
    """Returns (ok, message) for the refresh recovery of an RTL stream."""
    width, height = int(keys["width"]), int(keys["height"])
    crop_w = width - int(keys["conf_right"])
    crop_h = height - int(keys["conf_bottom"])
    sample = 2 if keys["format"] == "p010" else 1
    pix_fmt = "p010le" if keys["format"] == "p010" else "nv12"
    ctu_cols = (width + 31) // 32
    refresh_width = int(keys["refresh_width"])
    if refresh_width == 0:
        return False, "refresh_width is 0, nothing to recover"
    if not os.path.exists(full_decoded):
        return False, "no decode of the full stream"

    idr = idr_flags(units)
    columns = band_columns(idr, ctu_cols, refresh_width)
    start = refresh_start(idr, columns, ctu_cols, refresh_width)
    if start is None:
        return False, "no refresh cycle runs to the last column"

    # Parameter sets stay, every other unit of the earlier frames goes
    kept = b"".join(stream[s:e] for f, s, e, t in units if f >= start or t in (32, 33, 34))
    cut_path = os.path.join(outdir, "recovery.hevc")
    out_path = os.path.join(outdir, "recovery_decoded.yuv")
    with open(cut_path, "wb") as handle:
        handle.write(kept)
    ok, errors = decode_tolerant(cut_path, out_path, pix_fmt)
    if not ok:
        return False, f"ffmpeg failed on the cut stream: {errors.splitlines()[0] if errors else ''}"

    frame_bytes = crop_w * crop_h * 3 // 2 * sample
    full = np.frombuffer(open(full_decoded, "rb").read(), np.uint8)
    cut = np.frombuffer(open(out_path, "rb").read(), np.uint8)
    expected = len(idr) - start
    if len(cut) != expected * frame_bytes:
        return False, f"{len(cut) // frame_bytes} frames decoded from the cut stream, {expected} expected"

    # Clean columns of each frame: the refreshed area, or all from the picture whose band
    # reaches the last column, or from an IDR picture, on
    compared = 0
    clean_all = False
    notes = []
    for frame in range(start, len(idr)):
        if idr[frame] or columns[frame] + refresh_width >= ctu_cols:
            clean_all = True
        clean = crop_w if clean_all else min(crop_w, 32 * columns[frame])
        if clean == 0:
            continue
        a = full[frame * frame_bytes:(frame + 1) * frame_bytes]
        b = cut[(frame - start) * frame_bytes:(frame - start + 1) * frame_bytes]
        luma_a = a[:crop_w * crop_h * sample].reshape(crop_h, crop_w * sample)
        luma_b = b[:crop_w * crop_h * sample].reshape(crop_h, crop_w * sample)
        chroma_a = a[crop_w * crop_h * sample:].reshape(crop_h // 2, crop_w * sample)
        chroma_b = b[crop_w * crop_h * sample:].reshape(crop_h // 2, crop_w * sample)
        for plane, pa, pb in (("luma", luma_a, luma_b), ("chroma", chroma_a, chroma_b)):
            diff = np.argwhere(pa[:, :clean * sample] != pb[:, :clean * sample])
            if len(diff):
                y, x = diff[0]
                return False, (f"frame {frame} {plane} differs inside the {clean} clean "
                               f"columns at byte x {x} y {y}: {len(diff)} bytes")
        compared += 1
        notes.append(f"{frame}:{clean}")
    if compared == 0:
        return False, "no frame had a refreshed area to compare"
    return True, (f"frames before {start} removed, clean columns per frame "
                  f"{' '.join(notes)} equal")
