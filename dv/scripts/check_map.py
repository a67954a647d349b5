#!/usr/bin/env python3
"""Check maps written by the block against a double-precision NumPy periodogram.

Usage: check_map.py PREFIX COUNT. The testbench leaves PREFIX_f<n>_meta.txt,
_samples.bin, _refs.bin and _dut.txt for each checked frame, and COUNT frames
must be there. A frame with the channel map also leaves _chan_model.bin, the
model's channel spectra that the testbench checked the channel map against.
"""
import glob
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_tlm  # noqa: E402

N = check_tlm.N
ROWS = check_tlm.ROWS
CHANNELS = check_tlm.CHANNELS
TOLERANCE_DB = check_tlm.TOLERANCE_DB
CHANNEL_TOLERANCE = 1e-9


def check_frame(prefix):
    meta = check_tlm.read_meta(prefix + "_meta.txt")
    symbols = int(meta["symbols"][0])
    start = int(meta["range_start"][0])
    targets = [(int(row), int(column)) for row, column in meta["targets"].reshape(-1, 2)]

    raw = np.fromfile(prefix + "_samples.bin", dtype="<i2").astype(np.float64)
    x = (raw[0::2] + 1j * raw[1::2]).reshape(symbols, CHANNELS, N)
    refs = np.fromfile(prefix + "_refs.bin", dtype="<u2").astype(np.int64).reshape(symbols, N)
    level_i = check_tlm.signed6(refs & 63)
    level_q = check_tlm.signed6((refs >> 6) & 63)
    code = refs >> 12
    usable = (code != 0) & (level_i % 2 == 1) & (level_q % 2 == 1)
    levels = np.where(usable, level_i + 1j * level_q, 1.0)
    dut = np.loadtxt(prefix + "_dut.txt")
    failures = []

    spectrum = np.fft.fft(x, axis=2)

    # Exact map cell and the scoreboard bound of the error budget
    gain = meta["scale"][code] / 1024.0
    divided = np.where(usable, np.conj(levels) / np.abs(levels) ** 2 * gain, 0.0)
    profiles = N * np.fft.ifft(spectrum * divided[:, None, :], axis=2)[:, :, start:start + ROWS]
    exact = (np.abs(np.fft.fft(profiles, axis=0)) ** 2).sum(axis=1).T
    bound = exact.max() / 4096.0 + exact / 256.0
    outside = int((np.abs(dut - exact) > bound).sum())
    print(f"{prefix}: largest difference {np.abs(dut - exact).max() / exact.max():.2e} "
          f"of the largest cell, {outside} cells outside the bound")
    if outside:
        failures.append(f"{outside} cells outside the error bound")

    # Channel spectra of the model, channel by kept bin by Doppler bin
    if int(meta.get("chan_en", [0])[0]):
        spectra = np.fft.fft(profiles, axis=0).transpose(1, 2, 0)
        model = np.fromfile(prefix + "_chan_model.bin", dtype="<f8")
        if model.size != 2 * spectra.size:
            failures.append(f"{model.size // 2} model channel cells, expected {spectra.size}")
        else:
            model = (model[0::2] + 1j * model[1::2]).reshape(spectra.shape)
            error = np.abs(model - spectra).max() / np.abs(spectra).max()
            print(f"{prefix}: channel spectra of the model within {error:.2e} of the largest")
            if error > CHANNEL_TOLERANCE:
                failures.append(f"model channel spectra {error:.2e} from NumPy")

    # Periodogram of the reference thesis, equation 2.31, summed over channels
    norm = np.sqrt(np.where(usable, 2.0 * (4.0 ** code - 1.0) / 3.0, 1.0))
    sent = levels / norm
    ratio = np.where(usable[:, None, :], spectrum / sent[:, None, :], 0.0)
    per = np.abs(N * np.fft.ifft(np.fft.fft(ratio, axis=0), axis=2)) ** 2 / (N * symbols)
    per = per.sum(axis=1).T[start:start + ROWS, :]

    dut_noise = check_tlm.noise_floor(dut, targets)
    per_noise = check_tlm.noise_floor(per, targets)
    for number, (row, column) in enumerate(targets):
        dut_peak = check_tlm.strongest_near(dut, row, column)
        per_peak = check_tlm.strongest_near(per, row, column)
        dut_db = 10 * np.log10(dut[dut_peak] / dut_noise)
        per_db = 10 * np.log10(per[per_peak] / per_noise)
        print(f"target {number}: block peak {dut_peak} {dut_db:.3f} dB, "
              f"periodogram peak {per_peak} {per_db:.3f} dB, expected {(row, column)}")
        if dut_peak != per_peak:
            failures.append(f"target {number} peak position")
        if abs(dut_db - per_db) > TOLERANCE_DB:
            failures.append(f"target {number} peak-to-noise")
    return failures


def main(prefix, count):
    frames = sorted(glob.glob(prefix + "_f*_dut.txt"))
    failures = []
    if len(frames) != count:
        failures.append(f"{len(frames)} frame maps found, expected {count}")
    for path in frames:
        failures += check_frame(path[:-len("_dut.txt")])
    for failure in failures:
        print("check_map: FAIL", failure)
    if failures:
        return 1
    print(f"check_map: PASS {prefix}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], int(sys.argv[2])))
