#!/usr/bin/env python3
"""Check a transaction-level model map against NumPy in double precision."""
import sys

import numpy as np

N = 1024
ROWS = 256
CHANNELS = 4
PEAK_RADIUS = 1
NOISE_GUARD = 8
TOLERANCE_DB = 0.5
EXACT_TOLERANCE = 1e-9
TOP_PEAKS = 10


def read_meta(path):
    meta = {}
    with open(path) as f:
        for line in f:
            key, *values = line.split()
            meta[key] = np.array([int(v) for v in values], dtype=np.int64)
    return meta


def signed6(field):
    return np.where(field >= 32, field - 64, field)


def strongest_near(cells, row, column, radius=PEAK_RADIUS):
    symbols = cells.shape[1]
    best = (int(row), int(column))
    for r in range(max(row - radius, 0), min(row + radius, ROWS - 1) + 1):
        for d in range(column - radius, column + radius + 1):
            if cells[r, d % symbols] > cells[best]:
                best = (r, d % symbols)
    return best


# Mean of the cells more than NOISE_GUARD rows from every target row and more
# than NOISE_GUARD Doppler bins (circular) from every target column
def noise_floor(cells, targets):
    symbols = cells.shape[1]
    rows = np.arange(ROWS)[:, None]
    columns = np.arange(symbols)[None, :]
    keep = np.ones(cells.shape, dtype=bool)
    for row, column in targets:
        gap = np.abs(columns - column)
        gap = np.minimum(gap, symbols - gap)
        keep &= (np.abs(rows - row) > NOISE_GUARD) & (gap > NOISE_GUARD)
    return cells[keep].mean()


# Positions of the largest local maxima over 3 x 3 cells, circular in Doppler
def top_peaks(cells, count=TOP_PEAKS):
    padded = np.pad(cells, ((1, 1), (0, 0)), constant_values=-np.inf)
    peak = np.ones(cells.shape, dtype=bool)
    for dr in (-1, 0, 1):
        for dd in (-1, 0, 1):
            if dr or dd:
                neighbour = np.roll(padded, (-dr, -dd), axis=(0, 1))[1:-1, :]
                peak &= cells >= neighbour
    rows, columns = np.nonzero(peak)
    order = np.argsort(cells[rows, columns])[::-1][:count]
    return {(int(rows[i]), int(columns[i])) for i in order}


def main(prefix):
    meta = read_meta(prefix + "_meta.txt")
    symbols = int(meta["symbols"][0])
    start = int(meta["range_start"][0])
    clutter_en = bool(meta["clutter_en"][0])
    coef_en = bool(meta["coef_en"][0])
    win_en = bool(meta["win_en"][0])
    dropped = np.zeros(symbols, dtype=bool)
    dropped[meta["dropped"]] = True
    targets = [(int(row), int(column)) for row, column in meta["targets"].reshape(-1, 2)]

    raw = np.fromfile(prefix + "_samples.bin", dtype="<i2").astype(np.float64)
    x = (raw[0::2] + 1j * raw[1::2]).reshape(symbols, CHANNELS, N)
    refs = np.fromfile(prefix + "_refs.bin", dtype="<u2").astype(np.int64).reshape(symbols, N)
    level_i = signed6(refs & 63)
    level_q = signed6((refs >> 6) & 63)
    code = refs >> 12
    usable = (code != 0) & (level_i % 2 == 1) & (level_q % 2 == 1)
    levels = np.where(usable, level_i + 1j * level_q, 1.0)
    model = np.loadtxt(prefix + "_map.txt")
    failures = []

    spectrum = np.fft.fft(x, axis=2)

    # The map cell as the number formats define it
    gain = meta["scale"][code] / 1024.0
    if coef_en:
        gain = gain * meta["coef"][None, :] / 65536.0
    divided = np.where(usable, np.conj(levels) / np.abs(levels) ** 2 * gain, 0.0)
    profiles = N * np.fft.ifft(spectrum * divided[:, None, :], axis=2)[:, :, start:start + ROWS]
    live = usable & (meta["scale"][code] != 0)
    if coef_en:
        live &= meta["coef"][None, :] != 0
    processed = ~dropped & live.any(axis=1)
    mean = profiles[processed].mean(axis=0) if clutter_en and processed.any() else 0.0
    weight = meta["window"][:symbols] / 65536.0 if win_en else np.ones(symbols)
    slow = np.where(processed[:, None, None], weight[:, None, None] * (profiles - mean), 0.0)
    exact = (np.abs(np.fft.fft(slow, axis=0)) ** 2).sum(axis=1).T
    error = np.abs(model - exact).max() / exact.max()
    print(f"largest difference to the exact map: {error:.2e} of the largest cell")
    if error > EXACT_TOLERANCE:
        failures.append("map differs from the exact computation")

    # Periodogram of the reference thesis, equation 2.31, summed over channels
    if not (clutter_en or coef_en or win_en or dropped.any()):
        norm = np.sqrt(np.where(usable, 2.0 * (4.0 ** code - 1.0) / 3.0, 1.0))
        sent = levels / norm
        divided = np.where(usable[:, None, :], spectrum / sent[:, None, :], 0.0)
        doppler = np.fft.fft(divided, axis=0)
        per = np.abs(N * np.fft.ifft(doppler, axis=2)) ** 2 / (N * symbols)
        per = per.sum(axis=1).T[start:start + ROWS, :]

        if top_peaks(model) != top_peaks(per):
            failures.append(f"the {TOP_PEAKS} largest peaks differ")

        model_noise = noise_floor(model, targets)
        per_noise = noise_floor(per, targets)
        for number, (row, column) in enumerate(targets):
            model_peak = strongest_near(model, row, column)
            per_peak = strongest_near(per, row, column)
            model_db = 10 * np.log10(model[model_peak] / model_noise)
            per_db = 10 * np.log10(per[per_peak] / per_noise)
            print(f"target {number}: model peak {model_peak} {model_db:.3f} dB, "
                  f"periodogram peak {per_peak} {per_db:.3f} dB, expected {(row, column)}")
            if model_peak != per_peak:
                failures.append(f"target {number} peak position")
            if abs(model_db - per_db) > TOLERANCE_DB:
                failures.append(f"target {number} peak-to-noise")

    for failure in failures:
        print("check_tlm: FAIL", failure)
    if failures:
        return 1
    print(f"check_tlm: PASS {prefix}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
