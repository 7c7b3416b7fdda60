#!/usr/bin/env python3
"""Makes the source frames of a top-level test in NV12 or P010 layout."""
import subprocess
import sys

import numpy as np

sys.dont_write_bytecode = True
import testfile  # noqa: E402


def lavfi(name, width, height, frames, p010):
    pix_fmt = "p010le" if p010 else "nv12"
    result = subprocess.run(
        ["ffmpeg", "-v", "error", "-f", "lavfi",
         "-i", f"{name}=size={width}x{height}:rate=30",
         "-frames:v", str(frames), "-pix_fmt", pix_fmt, "-f", "rawvideo", "-"],
        stdout=subprocess.PIPE, check=True)
    return result.stdout


def pack(luma, cb, cr, p010):
    """Planes as floats in 0..1 to one frame in memory layout."""
    peak = 1023 if p010 else 255
    planes = [np.clip(np.rint(plane * peak), 0, peak) for plane in (luma, cb, cr)]
    chroma = np.empty((cb.shape[0], cb.shape[1] * 2))
    chroma[:, 0::2] = planes[1]
    chroma[:, 1::2] = planes[2]
    if p010:
        return (np.concatenate([planes[0].ravel(), chroma.ravel()]).astype("<u2") << 6).tobytes()
    return np.concatenate([planes[0].ravel(), chroma.ravel()]).astype(np.uint8).tobytes()


def smooth_texture(rng, height, width, scale):
    """Random texture with detail at every scale down to `scale` samples."""
    texture = np.zeros((height, width))
    size = scale
    while size < max(height, width):
        coarse = rng.random((height // size + 2, width // size + 2))
        up = np.kron(coarse, np.ones((size, size)))[:height, :width]
        texture += up * size
        size *= 2
    texture -= texture.min()
    return texture / max(texture.max(), 1e-9)


def pan(params, width, height, frames, p010, rng):
    """A still picture moved by dx, dy quarter samples a frame, made 4x larger and box-filtered.
    CTU column c moves down by step * c more, and by jump more in odd columns and less in even
    ones, so the columns' vectors and with them the search windows differ from column to column."""
    dx, dy = int(params.get("dx", 4)), int(params.get("dy", 0))
    step, jump = int(params.get("step", 0)), int(params.get("jump", 0))
    columns = -(-width // 32)
    moves = [dy + step * c + (jump if c % 2 else -jump) for c in range(columns)]
    margin = 4 * (abs(dx) + max(abs(m) for m in moves)) * frames // 4 + 64
    big_h, big_w = 4 * height + 2 * margin, 4 * width + 2 * margin
    planes = [smooth_texture(rng, big_h, big_w, 4) for _ in range(3)]
    out = bytearray()
    for frame in range(frames):
        left = margin + dx * frame
        crops = []
        for plane in planes:
            crop = np.empty((4 * height, 4 * width))
            for c, move in enumerate(moves):
                top = margin + move * frame
                crop[:, 128 * c:128 * (c + 1)] = \
                    plane[top:top + 4 * height, left + 128 * c:left + min(128 * (c + 1), 4 * width)]
            crops.append(crop)
        luma = crops[0].reshape(height, 4, width, 4).mean(axis=(1, 3))
        cb = crops[1].reshape(height // 2, 8, width // 2, 8).mean(axis=(1, 3))
        cr = crops[2].reshape(height // 2, 8, width // 2, 8).mean(axis=(1, 3))
        out += pack(luma, 0.25 + 0.5 * cb, 0.25 + 0.5 * cr, p010)
    return bytes(out)


LUMA_TAPS = np.array([[0, 0, 0, 64, 0, 0, 0, 0], [-1, 4, -10, 58, 17, -5, 1, 0],
                      [-1, 4, -11, 40, 40, -11, 4, -1], [0, 1, -5, 17, 58, -10, 4, -1]])
CHROMA_TAPS = np.array([[0, 64, 0, 0], [-2, 58, 10, -2], [-4, 54, 16, -2], [-6, 46, 28, -4],
                        [-4, 36, 36, -4], [-4, 28, 46, -6], [-2, 16, 54, -4], [-2, 10, 58, -2]])


def hevc_shift(plane, vx, vy, taps, precision, bit_depth):
    """HEVC's uni-prediction of a whole integer plane at vector (vx, vy), edges repeated."""
    count = taps.shape[1]
    half = count // 2 - 1
    ix, fx = vx // precision, vx % precision
    iy, fy = vy // precision, vy % precision
    pad = count + max(abs(ix), abs(iy))
    padded = np.pad(plane, pad, mode="edge")
    rows, cols = plane.shape
    top, left = pad + iy - half, pad + ix - half
    horizontal = sum(int(taps[fx][t]) * padded[top:top + rows + count - 1, left + t:left + t + cols]
                     for t in range(count)) >> (bit_depth - 8)
    vertical = sum(int(taps[fy][t]) * horizontal[t:t + rows] for t in range(count)) >> 6
    shift = 14 - bit_depth
    return np.clip((vertical + (1 << (shift - 1))) >> shift, 0, (1 << bit_depth) - 1)


def bilinear_shift(plane, vx, vy, precision, bit_depth):
    """A whole integer plane at vector (vx, vy) by bilinear interpolation, edges repeated, as a
    camera pan filtered by other means than HEVC's would be."""
    ix, fx = vx // precision, vx % precision
    iy, fy = vy // precision, vy % precision
    pad = 2 + max(abs(ix), abs(iy))
    padded = np.pad(plane, pad, mode="edge")
    rows, cols = plane.shape
    top, left = pad + iy, pad + ix
    corner = [[padded[top + r:top + r + rows, left + c:left + c + cols] for c in (0, 1)]
              for r in (0, 1)]
    weight_x, weight_y = (precision - fx, fx), (precision - fy, fy)
    total = sum(weight_y[r] * weight_x[c] * corner[r][c] for r in (0, 1) for c in (0, 1))
    scale = precision * precision
    return np.clip((total + scale // 2) // scale, 0, (1 << bit_depth) - 1)


def pan_hevc(params, width, height, frames, p010, rng):
    """The first picture of pan with the same keys, then each picture predicted from the one
    before at (dx, dy) with HEVC's luma and chroma filters, so the vector predicts it exactly."""
    dx, dy = int(params.get("dx", 4)), int(params.get("dy", 0))
    margin = 4 * (abs(dx) + abs(dy)) * frames // 4 + 64
    if margin % 8:
        raise SystemExit("pan_hevc needs a margin of whole chroma samples")
    big_h, big_w = 4 * height + 2 * margin, 4 * width + 2 * margin
    planes = [smooth_texture(rng, big_h, big_w, 4) for _ in range(3)]
    bit_depth = 10 if p010 else 8
    peak = (1 << bit_depth) - 1

    # Sample grid, widened by mirroring so that the repeated edges never reach the picture
    extra = 8 * frames
    luma = planes[0].reshape(big_h // 4, 4, big_w // 4, 4).mean(axis=(1, 3))
    chroma = [0.25 + 0.5 * plane.reshape(big_h // 8, 8, big_w // 8, 8).mean(axis=(1, 3))
              for plane in planes[1:]]
    luma = np.pad(np.clip(np.rint(luma * peak), 0, peak).astype(np.int64), extra, mode="reflect")
    chroma = [np.pad(np.clip(np.rint(plane * peak), 0, peak).astype(np.int64), extra // 2,
                     mode="reflect") for plane in chroma]

    top, ctop = margin // 4 + extra, margin // 8 + extra // 2
    out = bytearray()
    for frame in range(frames):
        if frame:
            luma = hevc_shift(luma, dx, dy, LUMA_TAPS, 4, bit_depth)
            chroma = [hevc_shift(plane, dx, dy, CHROMA_TAPS, 8, bit_depth) for plane in chroma]
        crop = [luma[top:top + height, top:top + width]] + \
            [plane[ctop:ctop + height // 2, ctop:ctop + width // 2] for plane in chroma]
        out += pack(*(plane / peak for plane in crop), p010)
    return bytes(out)


def cells(rng, height, width, largest):
    """Random texture of square cells of 1, 2, 4 ... `largest` samples, each scale weighted by
    its cell size."""
    texture = np.zeros((height, width))
    size = 1
    while size <= largest:
        coarse = rng.random((-(-height // size), -(-width // size)))
        texture += np.kron(coarse, np.ones((size, size)))[:height, :width] * size
        size *= 2
    texture -= texture.min()
    return texture / max(texture.max(), 1e-9)


def pan_cells(params, width, height, frames, p010, rng):
    """A texture of cells, picture i of it moved by i times (dx, dy) quarter samples straight
    from the texture with HEVC's luma and chroma filters, or by bilinear interpolation with
    interp=bilinear. The texture is `margin` samples larger than the picture on every side
    (even)."""
    dx, dy = int(params.get("dx", 4)), int(params.get("dy", 0))
    bilinear = params.get("interp", "hevc") == "bilinear"
    margin = int(params.get("margin", 2 * (-(-(frames - 1) * max(abs(dx), abs(dy)) // 8)) + 16))
    bit_depth = 10 if p010 else 8
    peak = (1 << bit_depth) - 1
    luma = np.rint(cells(rng, height + 2 * margin, width + 2 * margin, 32) * peak)
    chroma = [np.rint((0.25 + 0.5 * cells(rng, height // 2 + margin, width // 2 + margin, 32))
                      * peak) for _ in range(2)]
    luma = luma.astype(np.int64)
    chroma = [plane.astype(np.int64) for plane in chroma]

    out = bytearray()
    for frame in range(frames):
        if bilinear:
            moved = bilinear_shift(luma, frame * dx, frame * dy, 4, bit_depth)
        else:
            moved = hevc_shift(luma, frame * dx, frame * dy, LUMA_TAPS, 4, bit_depth)
        crop = [moved[margin:margin + height, margin:margin + width]]
        for plane in chroma:
            if bilinear:
                moved = bilinear_shift(plane, frame * dx, frame * dy, 8, bit_depth)
            else:
                moved = hevc_shift(plane, frame * dx, frame * dy, CHROMA_TAPS, 8, bit_depth)
            crop.append(moved[margin // 2:margin // 2 + height // 2,
                              margin // 2:margin // 2 + width // 2])
        out += pack(*(plane / peak for plane in crop), p010)
    return bytes(out)


def noise(params, width, height, frames, p010, rng):
    """Uniform noise, new every frame, from frame `cut` on; testsrc2 before it."""
    cut = int(params.get("cut", 0))
    out = bytearray()
    if cut > 0:
        out += lavfi("testsrc2", width, height, cut, p010)
    for _ in range(max(frames - cut, 0)):
        out += pack(rng.random((height, width)), rng.random((height // 2, width // 2)),
                    rng.random((height // 2, width // 2)), p010)
    return bytes(out)


def blocks(params, width, height, frames, p010, rng):
    """Blocks of `size` samples cut in two parts that move apart, each with its own whole-sample
    vector. With split=half the parts are the top and bottom halves, so an 8x8 CU wants two
    PUs. With split=quarter the top part is a quarter of the block, so a CU wants 2NxnU."""
    size = int(params.get("size", 8))
    top = size // 4 if params.get("split", "half") == "quarter" else size // 2
    margin = 8 * frames + 8
    planes = [smooth_texture(rng, height + 2 * margin, width + 2 * margin, 2) for _ in range(3)]
    parts = []
    for y in range(0, height, size):
        for x in range(0, width, size):
            for first, rows in ((y, top), (y + top, size - top)):
                if first >= height:
                    continue
                vector = (2 * rng.integers(-3, 4), 2 * rng.integers(-3, 4))
                parts.append((x, first, rows, vector))
    out = bytearray()
    for frame in range(frames):
        luma = np.zeros((height, width))
        cb = np.zeros((height // 2, width // 2))
        cr = np.zeros((height // 2, width // 2))
        for x, y, rows, (vx, vy) in parts:
            sy, sx = margin + y + vy * frame, margin + x + vx * frame
            luma[y:y + rows, x:x + size] = planes[0][sy:sy + rows, sx:sx + size][:height - y,
                                                                                  :width - x]
            cy, cx, crows, csize = y // 2, x // 2, max(rows // 2, 1), size // 2
            csy, csx = margin // 2 + cy + vy * frame // 2, margin // 2 + cx + vx * frame // 2
            cb[cy:cy + crows, cx:cx + csize] = planes[1][csy:csy + crows, csx:csx + csize][
                :height // 2 - cy, :width // 2 - cx]
            cr[cy:cy + crows, cx:cx + csize] = planes[2][csy:csy + crows, csx:csx + csize][
                :height // 2 - cy, :width // 2 - cx]
        out += pack(luma, 0.25 + 0.5 * cb, 0.25 + 0.5 * cr, p010)
    return bytes(out)


def mosaic(params, width, height, frames, p010):
    """Black and white squares, from frame `cut` on; testsrc2 before it."""
    size, cut = int(params.get("size", 8)), int(params.get("cut", 0))
    ys, xs = np.indices((height, width))
    luma = ((ys // size + xs // size) % 2).astype(float)
    grey = np.full((height // 2, width // 2), 0.5)
    out = bytearray()
    if cut > 0:
        out += lavfi("testsrc2", width, height, cut, p010)
    for _ in range(max(frames - cut, 0)):
        out += pack(luma, grey, grey, p010)
    return bytes(out)


ANGLES = [32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5, -9, -13, -17, -21, -26, -32,
          -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32]


def substitute(samples, present, peak):
    """HEVC's neighbour substitution, scanning from the bottom of the left column up and then
    along the top row."""
    if not present.any():
        return np.full(len(samples), (peak + 1) // 2, dtype=np.int64)
    out = samples.copy()
    last = out[np.argmax(present)]
    for index in range(len(out)):
        if present[index]:
            last = out[index]
        else:
            out[index] = last
    return out


def intra_predict(mode, left, corner, top):
    """HEVC planar, DC and angular prediction without neighbour filtering or edge filters.
    `left` and `top` hold 2N samples each, `corner` is p[-1][-1]."""
    size = len(left) // 2
    shift = size.bit_length()
    xs, ys = np.meshgrid(np.arange(size), np.arange(size))
    if mode == 0:
        return ((size - 1 - xs) * left[ys] + (xs + 1) * top[size] + (size - 1 - ys) * top[xs]
                + (ys + 1) * left[size] + size) >> shift
    if mode == 1:
        return np.full((size, size), (left[:size].sum() + top[:size].sum() + size) >> shift)
    angle = ANGLES[mode - 2]
    vertical = mode >= 18
    main, side = (top, left) if vertical else (left, top)
    ref = np.zeros(3 * size + 1, dtype=np.int64)
    base = size
    ref[base] = corner
    ref[base + 1:base + 2 * size + 1] = main
    if angle < 0 and (size * angle) >> 5 < -1:
        inverse = round(8192 / angle)
        for index in range((size * angle) >> 5, 0):
            ref[base + index] = side[((index * inverse + 128) >> 8) - 1]
    along, across = (ys, xs) if vertical else (xs, ys)
    step = (along + 1) * angle
    whole, fraction = step >> 5, step & 31
    first = ref[base + across + whole + 1]
    second = ref[np.minimum(base + across + whole + 2, len(ref) - 1)]
    pred = ((32 - fraction) * first + fraction * second + 16) >> 5
    return pred


def angular(params, width, height, frames, p010, rng):
    """Pictures whose CTUs are the exact prediction of chosen intra modes from the samples around
    them, with the neighbour rules of the rough intra search. `layout` gives one map per picture,
    maps separated by commas, CTU rows by slashes and CTUs by dots. A CTU is `t` for texture, a
    mode for one 32x32 PU, or four modes joined by dashes for its 16x16 PUs in z-order. The
    texture has detail down to `scale` samples (4 by default)."""
    maps = params["layout"].split(",")
    scale = int(params.get("scale", 4))
    peak = 1023 if p010 else 255
    out = bytearray()
    for frame in range(frames):
        luma = np.rint(smooth_texture(rng, height, width, scale) * peak).astype(np.int64)
        rows = maps[frame % len(maps)].split("/")
        for ctu_y, row in enumerate(rows):
            for ctu_x, entry in enumerate(row.split(".")):
                if entry == "t":
                    continue
                modes = [int(mode) for mode in entry.split("-")]
                size = 32 if len(modes) == 1 else 16
                for index, mode in enumerate(modes):
                    px, py = size * (index & 1), size * (index >> 1)
                    x, y = 32 * ctu_x + px, 32 * ctu_y + py
                    # Neighbours as p[-1][2N-1] up to p[-1][-1], then p[0..2N-1][-1]
                    samples = np.zeros(4 * size + 1, dtype=np.int64)
                    present = np.zeros(4 * size + 1, dtype=bool)
                    if x > 0:
                        samples[size:2 * size] = luma[y:y + size, x - 1][::-1]
                        present[size:2 * size] = True
                    if x > 0 and y > 0:
                        samples[2 * size] = luma[y - 1, x - 1]
                        present[2 * size] = True
                    if y > 0:
                        reach = min(2 * size if py == 0 else 32 - px, width - x)
                        samples[2 * size + 1:2 * size + 1 + reach] = luma[y - 1, x:x + reach]
                        present[2 * size + 1:2 * size + 1 + reach] = True
                    samples = substitute(samples, present, peak)
                    left, corner, top = samples[2 * size - 1::-1], samples[2 * size], \
                        samples[2 * size + 1:]
                    luma[y:y + size, x:x + size] = intra_predict(mode, left, corner, top)
        grey = np.full((height // 2, width // 2), 0.5)
        out += pack(luma / peak, grey, grey, p010)
    return bytes(out)


def bilevel(params, width, height, frames, p010, rng):
    """Two flat levels, `high` and `low` on the 8-bit scale, in blobs cut from a random texture
    with detail down to `scale` samples, new every frame and in every plane. Scales separated by
    dots apply to the frames in turn. At a middle QP the ringing around the sharp edges falls
    into the bands next to the two levels."""
    high, low = int(params.get("high", 244)) / 255, int(params.get("low", 10)) / 255
    scales = [int(scale) for scale in params.get("scale", "4").split(".")]
    out = bytearray()
    for frame in range(frames):
        scale = scales[frame % len(scales)]
        planes = [np.where(smooth_texture(rng, rows, columns, scale) > 0.5, high, low)
                  for rows, columns in ((height, width), (height // 2, width // 2),
                                        (height // 2, width // 2))]
        out += pack(*planes, p010)
    return bytes(out)


def main():
    keys = testfile.load(sys.argv[1])
    width, height = int(keys["width"]), int(keys["height"])
    frames, p010 = int(keys["frames"]), keys["format"] == "p010"
    name, *rest = keys["source"].split(":")
    params = dict(item.split("=", 1) for item in rest)
    rng = np.random.default_rng(int(keys["seed"]))
    if name in ("testsrc2", "mandelbrot", "smptehdbars"):
        data = lavfi(name, width, height, frames, p010)
    elif name == "pan":
        data = pan(params, width, height, frames, p010, rng)
    elif name == "pan_hevc":
        data = pan_hevc(params, width, height, frames, p010, rng)
    elif name == "pan_cells":
        data = pan_cells(params, width, height, frames, p010, rng)
    elif name == "noise":
        data = noise(params, width, height, frames, p010, rng)
    elif name == "blocks":
        data = blocks(params, width, height, frames, p010, rng)
    elif name == "mosaic":
        data = mosaic(params, width, height, frames, p010)
    elif name == "bilevel":
        data = bilevel(params, width, height, frames, p010, rng)
    elif name == "angular":
        data = angular(params, width, height, frames, p010, rng)
    else:
        raise SystemExit(f"unknown source '{name}'")
    expected = width * height * 3 // 2 * (2 if p010 else 1) * frames
    if len(data) != expected:
        raise SystemExit(f"source has {len(data)} bytes, expected {expected}")
    with open(sys.argv[2], "wb") as handle:
        handle.write(data)


if __name__ == "__main__":
    main()
