"""Bounds of the coded vectors in a decision trace: picture padding and refresh limit."""
import measure
import testfile

PADDING = 64
PRED_SKIP, PRED_INTRA = 0, 2

# PUs of a CU of size s as (x, y, width, height), by PartMode
PARTS = {
    0: lambda s: [(0, 0, s, s)],
    1: lambda s: [(0, 0, s, s // 2), (0, s // 2, s, s // 2)],
    2: lambda s: [(0, 0, s // 2, s), (s // 2, 0, s // 2, s)],
    4: lambda s: [(0, 0, s, s // 4), (0, s // 4, s, 3 * s // 4)],
    5: lambda s: [(0, 0, s, 3 * s // 4), (0, 3 * s // 4, s, s // 4)],
    6: lambda s: [(0, 0, s // 4, s), (s // 4, 0, 3 * s // 4, s)],
    7: lambda s: [(0, 0, 3 * s // 4, s), (3 * s // 4, 0, s // 4, s)],
}


def picture_plan(keys):
    """(idr, refresh_col) of every frame, as the Interface specification's picture sequence
    gives them; refresh_col is None where refresh is not active."""
    frames = int(keys["frames"])
    columns = -(-int(keys["width"]) // 32)
    band = int(keys["refresh_width"])
    period = int(keys["idr_period"])
    forced = set(testfile.model_idr_frames(keys)) | {0}
    plan = []
    poc = 0
    following = 0
    for frame in range(frames):
        idr = frame in forced or (period > 0 and ((poc + 1) & 0xFFFF) == period)
        poc = 0 if idr else (poc + 1) & 0xFFFF
        if idr:
            following = 0
            plan.append((True, None))
            continue
        column = following
        following = 0 if column + band >= columns else column + band
        plan.append((False, column if band > 0 else None))
    return plan


def pictures(lines):
    """CTUs of every picture of a trace: lists of (ctu_x, ctu_y, [cu fields])."""
    result = []
    for line in lines:
        if line.startswith("ctu "):
            values = line.split()
            if values[1] == "0":
                result.append([])
            if not result:
                raise ValueError("the trace does not start at CTU 0")
            result[-1].append((int(values[3]), int(values[5]), []))
        elif line.startswith("cu ") and not line.startswith("cu missing"):
            if not result:
                raise ValueError("a CU line comes before the first CTU line")
            cu = measure.fields(line)
            cu["place"] = [int(value) for value in line.split()[1:4]]
            result[-1][-1][2].append(cu)
    return result


def prediction_units(ctu_x, ctu_y, cu):
    """(x, y, width, height, mv) in picture luma samples of every inter PU of one CU."""
    pred = cu["pred"][0]
    if pred == PRED_INTRA:
        return []
    x8, y8, log2 = cu["place"]
    size = 1 << log2
    part = 0 if pred == PRED_SKIP else cu["part"][0]
    if part not in PARTS:
        raise ValueError(f"inter CU with PartMode {part}")
    mv = cu["mv"]
    return [(32 * ctu_x + 8 * x8 + x, 32 * ctu_y + 8 * y8 + y, width, height,
             (mv[2 * index], mv[2 * index + 1]))
            for index, (x, y, width, height) in enumerate(PARTS[part](size))]


def outside_padding(x, y, width, height, mv, picture_width, picture_height):
    """The first bound that the block with its interpolation taps breaks, or None. Luma reads
    reach 3 samples left and above and 4 right and below, chroma 1 and 2."""
    luma_x, luma_y = x + (mv[0] >> 2), y + (mv[1] >> 2)
    if luma_x - 3 < -PADDING or luma_x + width + 3 > picture_width + PADDING - 1:
        return "luma x"
    if luma_y - 3 < -PADDING or luma_y + height + 3 > picture_height + PADDING - 1:
        return "luma y"
    chroma_x, chroma_y = x // 2 + (mv[0] >> 3), y // 2 + (mv[1] >> 3)
    if (chroma_x - 1 < -PADDING // 2
            or chroma_x + width // 2 + 1 > picture_width // 2 + PADDING // 2 - 1):
        return "chroma x"
    if (chroma_y - 1 < -PADDING // 2
            or chroma_y + height // 2 + 1 > picture_height // 2 + PADDING // 2 - 1):
        return "chroma y"
    return None


def refresh_margin(x, width, mv, limit):
    """Columns left between the last column that the block reads, luma or chroma, and the
    refresh limit; negative when the block reads past it."""
    luma_last = x + (mv[0] >> 2) + width + 3
    chroma_last = 2 * (x // 2 + (mv[0] >> 3) + width // 2 + 1) + 1
    return limit - 1 - max(luma_last, chroma_last)


def past_edge(x, y, width, height, mv, picture_width, picture_height):
    """The block itself, without taps, lies partly outside the picture."""
    left, top = 4 * x + mv[0], 4 * y + mv[1]
    return (left < 0 or top < 0 or left + 4 * width > 4 * picture_width
            or top + 4 * height > 4 * picture_height)


def true_reference_inside(x, y, width, height, vector, picture_width, picture_height):
    """The block at the true vector, with the 3 samples before and 4 after that the luma filter
    reads along a fractional component, lies inside the picture."""
    for start, size, component, extent in ((x, width, vector[0], picture_width),
                                           (y, height, vector[1], picture_height)):
        first, last = start + (component >> 2), start + (component >> 2) + size - 1
        if component & 3:
            first, last = first - 3, last + 4
        if first < 0 or last > extent - 1:
            return False
    return True


def motion(lines, keys, misses=False):
    """(inter PUs carrying the pan's true vector, inter PUs counted) over every picture of a
    trace, and with misses the PUs without it. A PU counts only when its true reference block
    lies inside the picture."""
    vector = measure.pan_vector(keys)
    picture_width, picture_height = int(keys["width"]), int(keys["height"])
    hits = total = 0
    missed = []
    for frame, ctus in enumerate(pictures(lines)):
        for ctu_x, ctu_y, cus in ctus:
            for cu in cus:
                for x, y, width, height, mv in prediction_units(ctu_x, ctu_y, cu):
                    if not true_reference_inside(x, y, width, height, vector, picture_width,
                                                 picture_height):
                        continue
                    total += 1
                    hits += mv == vector
                    if mv != vector:
                        missed.append(f"picture {frame} PU ({x}, {y}) {width}x{height} pred "
                                      f"{cu['pred'][0]} guard {cu.get('guard', ['?'])[0]} mv "
                                      f"({mv[0]}, {mv[1]})")
    return (hits, total, missed) if misses else (hits, total)


def check(lines, keys):
    """(ok, message, figures) for one trace. figures holds the counts that the requirement
    keys of a test ask for."""
    picture_width, picture_height = int(keys["width"]), int(keys["height"])
    plan = picture_plan(keys)
    try:
        coded = pictures(lines)
    except (ValueError, KeyError, IndexError) as error:
        return False, f"unreadable trace: {error}", {}
    if len(coded) != len(plan):
        return False, f"{len(coded)} pictures in the trace, {len(plan)} expected", {}
    pan = measure.pan_vector(keys)
    figures = {"pus": 0, "past_edge": 0, "true_past_edge": 0, "refreshed": 0, "held": 0}
    closest = None
    for frame, ((idr, column), ctus) in enumerate(zip(plan, coded)):
        for ctu_x, ctu_y, cus in ctus:
            limited = column is not None and ctu_x < column
            limit = 32 * column - 8 if limited else None
            for cu in cus:
                try:
                    units = prediction_units(ctu_x, ctu_y, cu)
                except (ValueError, KeyError, IndexError) as error:
                    return False, f"frame {frame} CTU ({ctu_x}, {ctu_y}): {error}", figures
                if units and idr:
                    return False, f"inter CU in IDR frame {frame} CTU ({ctu_x}, {ctu_y})", figures
                if limited and pan:
                    x8, y8, log2 = cu["place"]
                    if refresh_margin(32 * ctu_x + 8 * x8, 1 << log2, pan, limit) < 0:
                        figures["held"] += 1
                for x, y, width, height, mv in units:
                    where = (f"frame {frame} PU at ({x}, {y}) {width}x{height} mv "
                             f"({mv[0]}, {mv[1]})")
                    figures["pus"] += 1
                    broken = outside_padding(x, y, width, height, mv, picture_width,
                                             picture_height)
                    if broken:
                        return False, f"{where} reads outside the padding ({broken})", figures
                    if past_edge(x, y, width, height, mv, picture_width, picture_height):
                        figures["past_edge"] += 1
                        if mv == pan:
                            figures["true_past_edge"] += 1
                    if limited:
                        margin = refresh_margin(x, width, mv, limit)
                        if margin < 0:
                            return False, (f"{where} reads past the refresh limit {limit} by "
                                           f"{-margin} columns"), figures
                        figures["refreshed"] += 1
                        closest = margin if closest is None else min(closest, margin)
    message = (f"{figures['pus']} inter PUs inside the padding, {figures['past_edge']} "
               f"reaching past a picture edge")
    if pan:
        message += f" ({figures['true_past_edge']} with the true vector)"
    if closest is not None:
        message += (f", {figures['refreshed']} in refreshed CTUs inside the limit, the closest "
                    f"{closest} columns from it")
    if figures["held"]:
        message += f", {figures['held']} refreshed CUs whose true vector reads past it"
    return True, message, figures
