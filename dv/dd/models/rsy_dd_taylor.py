#!/usr/bin/env python3
import sys

import numpy as np

SAMPLE_MAX = 65535


def staircase(levels):
    """delay[ch, d] of channel ch in trial d after `levels` single steps.

    At level n the subband holding ch is split by bit n-1 of ch. The upper half
    is read ceil(d/2) samples later, and both halves continue with trial
    floor(d/2).
    """
    channels = 1 << levels
    ch = np.arange(channels)[:, None]
    trial = np.broadcast_to(np.arange(channels)[None, :], (channels, channels)).copy()
    delay = np.zeros((channels, channels), dtype=np.int64)
    for level in range(levels, 0, -1):
        upper = (ch >> (level - 1)) & 1
        delay += upper * ((trial + 1) // 2)
        trial //= 2
    return delay


def full_tree(filterbank, tout):
    channels, length = filterbank.shape
    levels = channels.bit_length() - 1
    delay = staircase(levels)
    if delay.max() + tout > length:
        raise ValueError(f"rows of {length} samples are too short for {tout} outputs")
    times = np.arange(tout)[None, :]
    total = np.zeros((channels, tout), dtype=np.int64)
    for ch in range(channels):
        total += filterbank[ch][delay[ch][:, None] + times]
    return total


def section(tokens, pos, name, count):
    if pos >= len(tokens) or tokens[pos] != name:
        raise ValueError(f"expected '{name}' at token {pos}")
    values = tokens[pos + 1:pos + 1 + count]
    if len(values) != count:
        raise ValueError(f"section '{name}' is short")
    return np.array([int(v) for v in values], dtype=np.int64), pos + 1 + count


def load(path):
    with open(path) as dump:
        tokens = dump.read().split()
    if tokens[:2] != ["rsy_dd_taylor", "1"]:
        raise ValueError("not a tree check dump")
    fields = {}
    pos = 2
    for name in ("channels", "length", "tout"):
        if tokens[pos] != name:
            raise ValueError(f"expected '{name}' at token {pos}")
        fields[name] = int(tokens[pos + 1])
        pos += 2
    channels, length, tout = fields["channels"], fields["length"], fields["tout"]
    if channels < 2 or channels & (channels - 1) or length < 1 or tout < 1:
        raise ValueError(f"channels {channels}, length {length}, tout {tout}")
    filterbank, pos = section(tokens, pos, "filterbank", channels * length)
    output, pos = section(tokens, pos, "output", channels * tout)
    pulse = None
    if pos < len(tokens):
        values, pos = section(tokens, pos, "pulse", 2)
        pulse = (int(values[0]), int(values[1]))
    if pos != len(tokens):
        raise ValueError(f"{len(tokens) - pos} tokens after the last section")
    if filterbank.min() < 0 or filterbank.max() > SAMPLE_MAX:
        raise ValueError("filterbank sample outside 16 bits")
    return filterbank.reshape(channels, length), output.reshape(channels, tout), pulse


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: rsy_dd_taylor.py DUMP")
    filterbank, output, pulse = load(sys.argv[1])
    channels, tout = output.shape
    expected = full_tree(filterbank, tout)
    problems = []

    # a chain of passes at shift 0 matches the tree only while nothing saturates
    if expected.max() > SAMPLE_MAX:
        problems.append(f"stimulus error: a tree sum reaches {expected.max()}")
    wrong = np.argwhere(expected != output)
    for row, time in wrong[:10]:
        problems.append(f"row {row} time {time}: {output[row, time]}, "
                        f"tree sum {expected[row, time]}")
    if len(wrong) > 10:
        problems.append(f"{len(wrong)} samples differ in all")

    if pulse is not None:
        trial, time = pulse
        peak = output.max()
        rows = np.unique(np.argwhere(output == peak)[:, 0])
        if output[trial, time] != peak or list(rows) != [trial]:
            problems.append(f"pulse at trial {trial} time {time}: peak {peak} in rows "
                            f"{[int(r) for r in rows[:8]]}, {output[trial, time]} at the pulse")

    if problems:
        print("FAIL " + "\n     ".join(problems))
        sys.exit(1)
    text = (f"PASS {channels} trials of {tout} samples equal the direct sums over "
            f"{channels} channels")
    if pulse is not None:
        text += f", peak at trial {pulse[0]} time {pulse[1]}"
    print(text)


if __name__ == "__main__":
    main()
