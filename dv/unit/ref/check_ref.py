#!/usr/bin/env python3
import os
import subprocess
import sys
from fractions import Fraction

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
FLOAT_MODEL = os.path.join(HERE, "..", "..", "models", "rsy_float_model.py")

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
    return condition


def read_dump(path):
    with open(path) as dump:
        tokens = dump.read().split()
    harmonics = int(tokens[3])
    nbins = int(tokens[5])
    levels = harmonics.bit_length() - 1
    power = np.array(tokens[7:7 + nbins], dtype=np.int64)
    sums = []
    pos = 7 + nbins
    for level in range(1, levels + 1):
        assert tokens[pos:pos + 2] == ["sums", str(level)]
        sums.append(np.array(tokens[pos + 2:pos + 2 + nbins], dtype=np.int64))
        pos += 2 + nbins
    return tokens, harmonics, levels, power, sums


# integer division by N with ties to even, written without shifts
def exact_sums(harmonics, levels, power):
    nbins = len(power)
    k = np.arange(nbins, dtype=np.int64)
    result = []
    for level in range(1, levels + 1):
        n = 1 << level
        total = np.zeros(nbins, dtype=np.int64)
        for h in range(1, n + 1):
            whole, frac = np.divmod(k * h, n)
            numerator = (n - frac) * power[whole] + frac * power[np.minimum(whole + 1, nbins - 1)]
            quotient, remainder = np.divmod(numerator, n)
            up = (2 * remainder > n) | ((2 * remainder == n) & (quotient % 2 == 1))
            total += quotient + up
        result.append(total)
    return result


def rational_term(power, k, h, level):
    n = 1 << level
    position = Fraction(k * h, n)
    whole = position.numerator // position.denominator
    frac = position - whole
    high = power[min(whole + 1, len(power) - 1)]
    return round((1 - frac) * int(power[whole]) + frac * int(high))


def window_candidates(sums, thresh, window):
    sums = [level_sums.tolist() for level_sums in sums]
    found = []
    nbins = len(sums[0])
    for k in range(nbins):
        for level, level_sums in enumerate(sums, start=1):
            value = level_sums[k]
            if value <= thresh[level - 1]:
                continue
            first = k - window // 2
            lower = level_sums[max(first, 0):k]
            upper = level_sums[k + 1:min(first + window, nbins)]
            if all(value > v for v in lower) and all(value >= v for v in upper):
                found.append((k, level, value))
    return found


def run_float_model(path):
    result = subprocess.run([sys.executable, FLOAT_MODEL, path], capture_output=True, text=True)
    return result.returncode, result.stdout.strip()


def write_tokens(path, tokens):
    with open(path, "w") as out:
        out.write("\n".join(tokens) + "\n")


def check_build(outdir, harmonics):
    prefix = os.path.join(outdir, f"h{harmonics}")
    dump_path = prefix + "_float.txt"
    tokens, harmonics, levels, power, sums = read_dump(dump_path)
    nbins = len(power)

    code, line = run_float_model(dump_path)
    print(f"H{harmonics} float model: {line}")
    check(code == 0, f"H{harmonics}: float model rejected the reference sums")

    for level, (got, want) in enumerate(zip(sums, exact_sums(harmonics, levels, power)), start=1):
        bad = np.flatnonzero(got != want)
        check(bad.size == 0, f"H{harmonics} level {level}: {bad.size} sums differ from the "
              f"exact model, first at bin {bad[:1]}")

    terms = 0
    with open(prefix + "_terms.txt") as term_file:
        for line in term_file:
            k, h, level, term = (int(v) for v in line.split())
            want = rational_term(power, k, h, level)
            check(term == want, f"H{harmonics} term k {k} h {h} L {level}: {term}, want {want}")
            terms += 1
    check(terms > 0, f"H{harmonics}: no terms to check")

    blocks = 0
    records = 0
    with open(prefix + "_cands.txt") as cand_file:
        lines = cand_file.read().splitlines()
    pos = 0
    while pos < len(lines):
        fields = lines[pos].split()
        window = int(fields[1])
        thresh = [int(v) for v in fields[3:3 + levels]]
        count = int(fields[-1])
        got = [tuple(int(v) for v in entry.split()) for entry in lines[pos + 1:pos + 1 + count]]
        want = window_candidates(sums, thresh, window)
        check(got == want, f"H{harmonics} W{window}: {len(got)} candidates, want {len(want)}")
        blocks += 1
        records += count
        pos += 1 + count
    check(blocks == 8, f"H{harmonics}: {blocks} candidate blocks, want 8")
    print(f"H{harmonics}: {nbins} bins exact, {terms} terms rational, "
          f"{records} candidates in {blocks} windows")

    # the float check must be able to fail
    start = 7 + nbins
    floats = []
    for level in range(1, levels + 1):
        k = np.arange(nbins)
        floats.append(sum(
            ((harmonics - f) * power[w] + f * power[np.minimum(w + 1, nbins - 1)]) / harmonics
            for w, f in ((k * h >> levels, k * h & (harmonics - 1))
                         for h in range(harmonics >> level, harmonics + 1, harmonics >> level))))
    bin_index = nbins // 2 + 1
    for level in range(1, levels + 1):
        position = start + (level - 1) * (nbins + 2) + 2 + bin_index
        edge = int(np.floor(floats[level - 1][bin_index] + (1 << level) / 2))
        for value, passes in ((edge, True), (edge + 1, False)):
            probe = list(tokens)
            probe[position] = str(value)
            write_tokens(prefix + "_probe.txt", probe)
            code, _ = run_float_model(prefix + "_probe.txt")
            check((code == 0) == passes, f"H{harmonics} level {level}: float model gave {code} "
                  f"for a sum {value - floats[level - 1][bin_index]:+.3f} from float64")

    broken = {
        "truncated": tokens[:-5],
        "garbage": tokens[:start + 3] + ["12z"] + tokens[start + 4:],
        "negative": tokens[:start + 3] + ["-4"] + tokens[start + 4:],
        "no end": tokens[:-1],
        "all unobserved": list(tokens),
    }
    for level in range(levels):
        first = start + level * (nbins + 2) + 2
        broken["all unobserved"][first:first + nbins] = ["x"] * nbins
    partial = list(tokens)
    for level in range(levels):
        first = start + level * (nbins + 2) + 2
        partial[first:first + nbins:2] = ["x"] * len(range(0, nbins, 2))
    write_tokens(prefix + "_probe.txt", partial)
    code, line = run_float_model(prefix + "_probe.txt")
    check(code == 0 and line.split()[1] == str(levels * (nbins // 2)),
          f"H{harmonics}: float model gave {code} for a half-observed dump: {line}")

    for name, probe in broken.items():
        write_tokens(prefix + "_probe.txt", probe)
        code, _ = run_float_model(prefix + "_probe.txt")
        check(code == 1, f"H{harmonics}: float model gave {code} for a {name} dump")
    code, _ = run_float_model(prefix + "_missing.txt")
    check(code == 1, f"H{harmonics}: float model gave {code} for a missing dump")
    os.remove(prefix + "_probe.txt")


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "build/ref"
    for harmonics in (32, 16):
        try:
            check_build(outdir, harmonics)
        except (OSError, ValueError, AssertionError, IndexError) as error:
            failures.append(f"H{harmonics}: {error!r}")
    for message in failures[:20]:
        print("FAIL", message)
    print(f"check_ref: {'PASS' if not failures else 'FAIL'}, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
