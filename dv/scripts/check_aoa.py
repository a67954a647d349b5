#!/usr/bin/env python3
"""Check the estimator model's cells against a double-precision beamscan.

Each cell line holds the 16 channel map cells of one entry (I, Q, E), the
calibration and the model's grid maximum (p, q), refined (u, v), beam power
and snapshot exponent. The beamscan here uses none of the model's fixed-point
steps. Bounds, with Es the snapshot exponent and one unit 2^Es:

* Amplitude error of a beam: at most AMP_UNITS + AMP_REL x max|Z| units, from
  the alignment, calibration and stage roundings and the 18-bit twiddles.
* Grid maximum: the model's (p, q) is the double-precision maximum, or its
  double-precision amplitude is within twice the amplitude error of it.
* Beam power: the model's binary32 amplitude is within the amplitude error of
  the double-precision amplitude at the model's (p, q), and the clamps to 0
  and the largest binary32 happen only where the exact value is out of range.
* Refined direction: the fit offset along each axis is within FIT_UNITS Q1.15
  units (1/256 of a step) of the double-precision fit at the model's (p, q),
  widened by the power error; an axis whose curvature a + b is under
  FLAT_RATIO times the power error is flat and only needs an offset within
  half a step.
"""
import sys

import numpy as np

GRID = 16
STEP = 4096
AMP_UNITS = 32.0
AMP_REL = 3.5e-4
FIT_UNITS = 16.0
FLAT_RATIO = 10.0
FLOAT_MAX = float(np.finfo(np.float32).max)
FLOAT_MIN = 2.0 ** -126


def signed16(x):
    x &= 0xFFFF
    return x - 0x10000 if x >= 0x8000 else x


def beams(x):
    """Beam powers over the grid, B[p, q] toward (u_p, v_q)."""
    grid = -1.0 + np.arange(GRID) / 8.0
    n = np.arange(4)
    steer_u = np.exp(-1j * np.pi * np.outer(grid, n))  # [p, n]
    steer_v = np.exp(-1j * np.pi * np.outer(grid, n))  # [q, m]
    x = x.reshape(4, 4)  # [m, n]
    b = np.einsum("pn,qm,mn->pq", steer_u, steer_v, x)
    return np.abs(b) ** 2


def fit(s0, below, above):
    d = (s0 - below) + (s0 - above)
    if d <= 0.0:
        return 0.0, 0.0
    return 2048.0 * ((s0 - below) - (s0 - above)) / d, d


def check_cell(fields):
    job, entry, cal_en = fields[0:3]
    cells = np.array(fields[3:51]).reshape(16, 3)
    cal = np.array(fields[51:83]).reshape(16, 2)
    p, q, u, v, power_bits, exponent = fields[83:89]
    label = f"job {job} entry {entry}"
    errors = []

    # Double-precision snapshot and beamscan
    x = (cells[:, 0] + 1j * cells[:, 1]) * np.power(2.0, cells[:, 2].astype(float))
    if cal_en:
        x = x * (cal[:, 0] + 1j * cal[:, 1]) / 32768.0
    power = beams(x)
    unit = 2.0 ** exponent
    emax = int(cells[:, 2].max())
    if exponent != emax - 4:
        errors.append(f"{label}: snapshot exponent {exponent}, expected {emax - 4}")
    zmax = np.max(np.abs(x)) / unit
    amp_err = (AMP_UNITS + AMP_REL * zmax) * unit

    # Grid maximum
    best = np.unravel_index(np.argmax(power), power.shape)
    amp_best = np.sqrt(power[best])
    amp_model = np.sqrt(power[p, q])
    if (p, q) != tuple(best) and amp_model < amp_best - 2.0 * amp_err:
        errors.append(f"{label}: maximum at ({p}, {q}) with amplitude {amp_model:.6g}, "
                      f"NumPy at {tuple(int(i) for i in best)} with {amp_best:.6g}")

    # Beam power
    model_power = float(np.array([power_bits], dtype=np.uint32).view(np.float32)[0])
    exact = power[p, q]
    if power_bits == 0x7F7FFFFF:
        if (amp_model + amp_err) ** 2 < FLOAT_MAX:
            errors.append(f"{label}: power clamped to the largest binary32, NumPy {exact:.6g}")
    elif model_power == 0.0:
        if max(amp_model - amp_err, 0.0) ** 2 >= FLOAT_MIN and exact > 0.0:
            errors.append(f"{label}: power 0, NumPy {exact:.6g}")
    elif abs(np.sqrt(model_power) - amp_model) > amp_err:
        errors.append(f"{label}: power {model_power:.6g}, NumPy {exact:.6g}")

    # Refined direction along each axis
    power_err = 2.0 * amp_model * amp_err + amp_err ** 2
    offsets = (signed16(u - (-32768 + STEP * p)), signed16(v - (-32768 + STEP * q)))
    axes = ((power[(p - 1) % GRID, q], power[(p + 1) % GRID, q]),
            (power[p, (q - 1) % GRID], power[p, (q + 1) % GRID]))
    for name, offset, (below, above) in zip("uv", offsets, axes):
        expected, curvature = fit(power[p, q], below, above)
        if curvature < FLAT_RATIO * power_err:
            if abs(offset) > STEP // 2 + 8:
                errors.append(f"{label}: flat {name} axis with offset {offset}")
            continue
        bound = FIT_UNITS + 2048.0 * 4.0 * power_err / curvature
        if abs(offset - expected) > bound:
            errors.append(f"{label}: {name} offset {offset}, NumPy {expected:.1f} (bound {bound:.1f})")
    return errors


def main():
    if len(sys.argv) != 2:
        print("usage: check_aoa.py <cells.txt>")
        return 1
    checked = 0
    errors = []
    with open(sys.argv[1]) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] != "cell" or len(words) != 90:
                errors.append(f"unparsed line: {line.strip()[:60]}")
                continue
            errors += check_cell([int(w) for w in words[1:]])
            checked += 1
    for error in errors[:20]:
        print("ERROR:", error)
    if checked == 0:
        print("ERROR: no cell in", sys.argv[1])
        return 1
    print(f"check_aoa: {checked} cells, {len(errors)} errors")
    if errors:
        return 1
    print("NumPy check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
