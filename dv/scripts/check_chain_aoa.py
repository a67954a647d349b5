#!/usr/bin/env python3
"""Check the estimator results of the array chain against a NumPy beamscan of the channel maps.

The map file holds the element map and calibration of the job, the scene's
targets, every result entry with its list word and the four channel maps as
they stand in memory. We take each entry's 16 elements from the maps through
the element map ourselves and judge the result with the bounds of check_aoa.
"""
import os
import sys

import numpy as np

# The import leaves no byte code beside the scripts in the checkout
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_aoa  # noqa: E402

GRID = 16


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def cell_fields(word):
    return signed(word, 12), signed(word >> 12, 12), signed(word >> 24, 8)


def read_file(path):
    frame = None
    elements = {}
    targets = []
    results = []
    rows = {}
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words:
                continue
            if words[0] == "frame":
                frame = [int(w) for w in words[1:4]]
            elif words[0] == "element":
                e, source, channel, cal_re, cal_im = (int(w) for w in words[1:6])
                elements[e] = (source, channel, cal_re, cal_im)
            elif words[0] == "target":
                targets.append((int(words[1]), int(words[2]), float(words[3]), float(words[4])))
            elif words[0] == "result":
                results.append([int(words[1])] + [int(w, 16) for w in words[2:7]])
            elif words[0] == "row":
                source, channel, row = (int(w) for w in words[1:4])
                rows[(source, channel, row)] = [int(w, 16) for w in words[4:]]
            else:
                raise ValueError(f"unparsed line: {line.strip()[:60]}")
    return frame, elements, targets, results, rows


# Double-precision grid maximum and parabolic fit, as a direction
def numpy_direction(x):
    power = check_aoa.beams(x)
    p, q = np.unravel_index(np.argmax(power), power.shape)
    offset_u, _ = check_aoa.fit(power[p, q], power[(p - 1) % GRID, q], power[(p + 1) % GRID, q])
    offset_v, _ = check_aoa.fit(power[p, q], power[p, (q - 1) % GRID], power[p, (q + 1) % GRID])
    u = -1.0 + p / 8.0 + offset_u / 32768.0
    v = -1.0 + q / 8.0 + offset_v / 32768.0
    return u, v


def alias_distance(a, b):
    return abs((a - b + 1.0) % 2.0 - 1.0)


def main():
    if len(sys.argv) != 2:
        print("usage: check_chain_aoa.py <chain_aoa_maps.txt>")
        return 1
    try:
        frame, elements, targets, results, rows = read_file(sys.argv[1])
    except (OSError, ValueError) as error:
        print("ERROR:", error)
        return 1

    errors = []
    if frame is None or len(elements) != 16 or len(targets) == 0:
        print("ERROR: map file without its frame, elements or targets")
        return 1
    m, cal_en, count = frame
    if len(rows) != 16 * 256 or any(len(r) != m for r in rows.values()):
        errors.append(f"{len(rows)} map rows, {16 * 256} of {m} cells expected")
    if len(results) != count or count == 0:
        errors.append(f"{len(results)} result entries for a list of {count}")

    directions = {}
    checked = 0
    for index, list_word, word0, word1, word2, word3 in results:
        label = f"entry {index}"
        if word0 != list_word:
            errors.append(f"{label}: word 0 {word0:08x}, list entry {list_word:08x}")
        row, doppler = word0 & 0xFFFF, word0 >> 16
        if row >= 256 or doppler >= m:
            errors.append(f"{label}: cell ({row}, {doppler}) outside the map")
            continue
        if (word3 >> 24) & 0x1F or word3 & 0xE:
            errors.append(f"{label}: flags {word3:08x}")

        cells = []
        cal = []
        for e in range(16):
            source, channel, cal_re, cal_im = elements[e]
            key = (source, channel, row)
            if key not in rows:
                errors.append(f"{label}: no map row for source {source} channel {channel} row {row}")
                break
            cells += cell_fields(rows[key][doppler])
            cal += [cal_re, cal_im]
        else:
            exponent = max(cells[2::3]) - 4
            p, q = (word3 >> 16) & 0xF, (word3 >> 20) & 0xF
            u, v = signed(word1, 16), signed(word1 >> 16, 16)
            fields = [0, index, cal_en] + cells + cal + [p, q, u, v, word2, exponent]
            errors += check_aoa.check_cell(fields)

            x = np.array([complex(cells[3 * e], cells[3 * e + 1]) * 2.0 ** cells[3 * e + 2]
                          for e in range(16)])
            if cal_en:
                x = x * np.array([complex(cal[2 * e], cal[2 * e + 1]) for e in range(16)]) / 32768.0
            directions[index] = (u / 32768.0, v / 32768.0) + numpy_direction(x)
            checked += 1

    # Targets: the design, the beamscan and the scene side by side
    for target, entry, true_u, true_v in targets:
        if entry not in directions:
            errors.append(f"target {target}: no result entry")
            continue
        u, v, numpy_u, numpy_v = directions[entry]
        print(f"target {target}: design ({u:+.5f}, {v:+.5f}), NumPy ({numpy_u:+.5f}, {numpy_v:+.5f}), "
              f"scene ({true_u:+.3f}, {true_v:+.3f})")
        print(f"MEASURE chain_aoa_numpy_u_difference_target{target} "
              f"{alias_distance(u, numpy_u):.5f}")
        print(f"MEASURE chain_aoa_numpy_v_difference_target{target} "
              f"{alias_distance(v, numpy_v):.5f}")
        print(f"MEASURE chain_aoa_numpy_scene_error_target{target} "
              f"{max(alias_distance(numpy_u, true_u), alias_distance(numpy_v, true_v)):.5f}")

    for error in errors[:20]:
        print("ERROR:", error)
    print(f"check_chain_aoa: {checked} entries against the NumPy beamscan, {len(errors)} errors")
    if errors or checked == 0:
        return 1
    print("NumPy check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
