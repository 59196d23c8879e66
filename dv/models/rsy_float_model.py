#!/usr/bin/env python3
import sys

import numpy as np


def read_section(tokens, pos, header, count):
    if tokens[pos:pos + len(header)] != header:
        raise ValueError(f"expected '{' '.join(header)}' at token {pos}")
    pos += len(header)
    values = tokens[pos:pos + count]
    if len(values) != count:
        raise ValueError(f"section '{' '.join(header)}' is short")
    return values, pos + count


def count(token):
    value = int(token)
    if value < 0:
        raise ValueError(f"negative value {token}")
    return value


def load(path):
    with open(path) as dump:
        tokens = dump.read().split()
    if tokens[:3] != ["rsy_float_check", "1", "harmonics"] or tokens[4:5] != ["nbins"]:
        raise ValueError("not a float check dump")
    harmonics = count(tokens[3])
    nbins = count(tokens[5])
    levels = harmonics.bit_length() - 1
    if harmonics not in (16, 32) or nbins < 1:
        raise ValueError(f"harmonics {harmonics}, nbins {nbins}")

    values, pos = read_section(tokens, 6, ["power"], nbins)
    power = np.array([count(v) for v in values], dtype=np.int64)
    if power.max() > 0xFFFF:
        raise ValueError("power outside Q8.8")

    sums = []
    for level in range(1, levels + 1):
        values, pos = read_section(tokens, pos, ["sums", str(level)], nbins)
        sums.append(np.array([-1 if v == "x" else count(v) for v in values], dtype=np.int64))
    if tokens[pos:] != ["end"]:
        raise ValueError("trailing data or missing end")
    return harmonics, levels, power, sums


def float_sums(harmonics, levels, power):
    nbins = len(power)
    k = np.arange(nbins, dtype=np.int64)
    top = {}
    for h in range(1, harmonics + 1):
        index = k * h
        whole = index >> levels
        frac = (index & (harmonics - 1)).astype(np.float64)
        high = power[np.minimum(whole + 1, nbins - 1)]
        top[h] = ((harmonics - frac) * power[whole] + frac * high) / harmonics
    result = []
    for level in range(1, levels + 1):
        step = harmonics >> level
        result.append(sum(top[h] for h in range(step, harmonics + 1, step)))
    return result


def main():
    if len(sys.argv) != 2:
        print("usage: rsy_float_model.py DUMP")
        return 1
    try:
        harmonics, levels, power, observed = load(sys.argv[1])
    except (OSError, ValueError, IndexError) as error:
        print(f"FAIL {sys.argv[1]}: {error}")
        return 1

    expected = float_sums(harmonics, levels, power)
    checked = 0
    violations = 0
    worst = []
    for level in range(1, levels + 1):
        seen = observed[level - 1] >= 0
        error = np.abs(observed[level - 1][seen] - expected[level - 1][seen])
        checked += int(seen.sum())
        violations += int((error > (1 << level) / 2).sum())
        worst.append(f"N={1 << level}:{error.max() if error.size else 0:.4f}")

    status = "PASS" if violations == 0 and checked > 0 else "FAIL"
    print(f"{status} {checked} sums checked, {violations} over N/2, worst error {' '.join(worst)}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
