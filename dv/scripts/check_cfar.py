#!/usr/bin/env python3
"""Recompute the detections of dumped CFAR frames and compare them with the dump.

Usage: check_cfar.py FILE...  where FILE is a frame dump, or a .list file that
names one dump per line (paths relative to the working directory). Exits 1 on
the first difference, and also when no frame was checked.

A dump is plain text, one item per line, '#' starts a comment:

    lh_cfar_dump                 first line
    m 128                        Doppler bins (128, 256 or 512)
    frame_exp -3                 signed frame exponent E
    mode 1                       CFAR_CFG fields, decimal
    k 4
    guard_r 2
    train_r 4
    guard_d 4
    train_d 8
    alpha_r 512                  CFAR_ALPHA fields, decimal
    alpha_d 256
    min_range 0                  CFAR_RANGE fields, decimal
    max_range 255
    det_cap 256
    fill 3f800000                optional: every cell starts as this binary32
    row 17 <m hex words>         cells of one row, Doppler 0 first
    cell 17 5 42c80000           one cell, row and Doppler index
    found 3                      number of detections that follow
    det 0 0 42c80000 40800000 40800000
                                 row, Doppler, power, SR and SD as binary32 hex
    end

Every cell must be set by fill, row or cell. The detections are those of the
dumping model in raster order, all of them, the cap only being recorded.
"""
import sys

import numpy as np

ROWS = 256
FIELDS = ("m", "frame_exp", "mode", "k", "guard_r", "train_r", "guard_d", "train_d",
          "alpha_r", "alpha_d", "min_range", "max_range", "det_cap")


class DumpError(Exception):
    pass


def read_dump(path):
    settings = {}
    cells = None
    filled = None
    dets = []
    found = None
    ended = False
    with open(path) as f:
        lines = [line.split("#")[0].split() for line in f]
    lines = [words for words in lines if words]
    if not lines or lines[0] != ["lh_cfar_dump"]:
        raise DumpError("not a CFAR dump")
    for words in lines[1:]:
        key = words[0]
        if key in FIELDS:
            settings[key] = int(words[1])
            if key == "m":
                cells = np.zeros((ROWS, settings["m"]), dtype=np.uint32)
                filled = np.zeros((ROWS, settings["m"]), dtype=bool)
        elif key in ("fill", "row", "cell") and cells is None:
            raise DumpError("cells before m")
        elif key == "fill":
            cells[:, :] = int(words[1], 16)
            filled[:, :] = True
        elif key == "row":
            row = int(words[1])
            values = [int(w, 16) for w in words[2:]]
            if len(values) != cells.shape[1]:
                raise DumpError(f"row {row} has {len(values)} cells")
            cells[row, :] = values
            filled[row, :] = True
        elif key == "cell":
            row, doppler = int(words[1]), int(words[2])
            cells[row, doppler] = int(words[3], 16)
            filled[row, doppler] = True
        elif key == "found":
            found = int(words[1])
        elif key == "det":
            dets.append((int(words[1]), int(words[2]), int(words[3], 16), int(words[4], 16),
                         int(words[5], 16)))
        elif key == "end":
            ended = True
        else:
            raise DumpError(f"unknown line '{' '.join(words)}'")
    missing = [name for name in FIELDS if name not in settings]
    if missing:
        raise DumpError("missing " + ", ".join(missing))
    if not ended:
        raise DumpError("no end line")
    if not filled.all():
        raise DumpError("cells left unset")
    if found is None or found != len(dets):
        raise DumpError(f"found {found} with {len(dets)} detections listed")
    return settings, cells, dets


def check_settings(s):
    if s["m"] not in (128, 256, 512):
        raise DumpError(f"M = {s['m']}")
    if not (0 <= s["guard_r"] <= 2 and 1 <= s["train_r"] <= 4 and 0 <= s["guard_d"] <= 4
            and 1 <= s["train_d"] <= 8 and 1 <= s["k"] <= 2 * s["train_d"]
            and 1 <= s["det_cap"] <= 1024):
        raise DumpError("settings outside the register limits")


# Fixed-point form X = floor(P x 2^(4 - 2E)). A binary32 widens to binary64
# exactly, and scaling by a power of two stays exact for every legal cell.
def fixed_point(cells, frame_exp):
    power = cells.view(np.float32).astype(np.float64)
    if not np.all(np.isfinite(power)) or np.any(np.signbit(power)):
        raise DumpError("negative, infinite or NaN cell")
    scaled = np.floor(np.ldexp(power, 4 - 2 * frame_exp))
    if np.any(scaled >= 2.0 ** 63):
        raise DumpError("cell past 63 bits")
    return scaled.astype(np.int64)


# Raster-order peak test over the eight neighbours, Doppler circular
def peaks(x):
    m = x.shape[1]
    doppler = np.arange(m)[None, :]
    result = np.ones(x.shape, dtype=bool)
    for row_step in (-1, 0, 1):
        shifted = np.full(x.shape, -1, dtype=np.int64)
        if row_step == -1:
            shifted[1:, :] = x[:-1, :]
        elif row_step == 1:
            shifted[:-1, :] = x[1:, :]
        else:
            shifted[:, :] = x
        for doppler_step in (-1, 0, 1):
            if row_step == 0 and doppler_step == 0:
                continue
            neighbour = np.roll(shifted, -doppler_step, axis=1)
            if row_step != 0:
                earlier = np.full(x.shape, row_step < 0)
            else:
                neighbour_index = (doppler + doppler_step) % m
                earlier = np.broadcast_to(neighbour_index < doppler, x.shape)
            result &= np.where(earlier, x > neighbour, x >= neighbour)
    return result


def binary32(value, scale):
    """value x 2^scale to binary32, nearest even, overflow to infinity."""
    if value == 0:
        return 0
    top = value.bit_length() - 1
    quantum = max(top + scale, -126) - 23
    shift = scale - quantum
    if shift >= 0:
        mantissa = value << shift
    else:
        mantissa = value >> -shift
        remainder = value - (mantissa << -shift)
        half = 1 << (-shift - 1)
        if remainder > half or (remainder == half and mantissa & 1):
            mantissa += 1
    if mantissa >> 24:
        mantissa >>= 1
        quantum += 1
    if quantum + 23 > 127:
        return 0x7F800000
    if mantissa < 1 << 23:
        return mantissa
    return ((quantum + 23 + 127) << 23) | (mantissa & 0x7FFFFF)


def detections(s, cells):
    m = s["m"]
    x = fixed_point(cells, s["frame_exp"])
    candidates = peaks(x)
    candidates[:s["min_range"], :] = False
    candidates[s["max_range"] + 1:, :] = False
    reach_r = s["guard_r"] + s["train_r"]
    range_rows = range(s["guard_r"] + 1, reach_r + 1)
    doppler_offsets = range(s["guard_d"] + 1, s["guard_d"] + s["train_d"] + 1)
    scale = 2 * s["frame_exp"] - 4
    found = []
    for row, doppler in zip(*np.nonzero(candidates)):
        row, doppler = int(row), int(doppler)
        column = [int(v) for v in x[:, doppler]]
        below = sum(column[row - j] for j in range_rows) if row - reach_r >= 0 else None
        above = sum(column[row + j] for j in range_rows) if row + reach_r < ROWS else None
        range_sum = 2 * above if below is None else 2 * below if above is None else below + above
        line = x[row]
        training = [int(line[(doppler - j) % m]) for j in doppler_offsets]
        training += [int(line[(doppler + j) % m]) for j in doppler_offsets]
        statistic = sorted(training)[s["k"] - 1] if s["mode"] else sum(training)
        cut = 256 * int(x[row, doppler])
        if cut > s["alpha_r"] * range_sum and cut > s["alpha_d"] * statistic:
            found.append((row, doppler, int(cells[row, doppler]), binary32(range_sum, scale),
                          binary32(statistic, scale)))
    return found


def check(path):
    settings, cells, dumped = read_dump(path)
    check_settings(settings)
    expected = detections(settings, cells)
    for index, (mine, theirs) in enumerate(zip(expected, dumped)):
        if mine != theirs:
            raise DumpError("detection %d: expected %s, dump has %s" % (
                index, " ".join(f"{v:x}" if i > 1 else str(v) for i, v in enumerate(mine)),
                " ".join(f"{v:x}" if i > 1 else str(v) for i, v in enumerate(theirs))))
    if len(expected) != len(dumped):
        raise DumpError(f"{len(expected)} detections expected, dump has {len(dumped)}")
    return len(expected)


def main(args):
    paths = []
    for arg in args:
        if arg.endswith(".list"):
            with open(arg) as f:
                paths += [line.strip() for line in f if line.strip()]
        else:
            paths.append(arg)
    if not paths:
        print("check_cfar: no frame to check")
        return 1
    total = 0
    for path in paths:
        try:
            total += check(path)
        except (DumpError, OSError, ValueError, IndexError) as error:
            print(f"check_cfar: {path}: {error}")
            return 1
    print(f"check_cfar: {len(paths)} frames, {total} detections agree")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
