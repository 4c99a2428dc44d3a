#!/usr/bin/env python3
import argparse
import importlib
import random
import subprocess
import sys
from fractions import Fraction

import numpy as np

import model_build
from test_fp import CANONICAL_NAN, decode, reference_mul


def import_ml_dtypes():
    # installed on first use, the same way the CI script installs numpy
    try:
        return importlib.import_module("ml_dtypes")
    except ImportError:
        subprocess.run([sys.executable, "-m", "pip", "install", "--quiet", "ml_dtypes"],
                       check=True)
        importlib.invalidate_caches()
        return importlib.import_module("ml_dtypes")


ml_dtypes = import_ml_dtypes()
E4M3 = ml_dtypes.float8_e4m3fn


def e4m3_exact(pattern):
    biased = (pattern >> 3) & 0xF
    fraction = pattern & 7
    if biased == 0:
        magnitude = Fraction(fraction, 512)
    else:
        magnitude = Fraction(8 + fraction) * Fraction(2) ** (biased - 10)
    return -magnitude if pattern & 0x80 else magnitude


# finite magnitudes in pattern order, 0x00 to 0x7E
MAGNITUDES = [e4m3_exact(pattern) for pattern in range(0x7F)]


def float_bits(value):
    with np.errstate(over="ignore"):
        return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def exact_to_bits(value, sign=0):
    # None when the value is no fp32 normal or zero
    if value == 0:
        return sign << 31
    bits = float_bits(float(value))
    return bits if decode(bits)[2] == value else None


def reference_narrow(value, sign, round_tz):
    # nearest finite magnitude by search over every pattern, never above 448
    magnitude = abs(value)
    below = max(p for p in range(0x7F) if MAGNITUDES[p] <= magnitude)
    if round_tz or below == 0x7E or MAGNITUDES[below] == magnitude:
        pattern = below
    else:
        above = below + 1
        low = magnitude - MAGNITUDES[below]
        high = MAGNITUDES[above] - magnitude
        if low < high or (low == high and below % 2 == 0):
            pattern = below
        else:
            pattern = above
    return (sign << 7) | pattern


def ml_narrow(value, sign):
    number = -float(abs(value)) if sign else float(abs(value))
    return int(np.array([number], dtype=np.float64).astype(E4M3).view(np.uint8)[0])


def reference_row_exp(row):
    finite = [decode(bits) for bits in row]
    peak = max((abs(v) for kind, _, v in finite if kind in ("finite", "zero")), default=Fraction(0))
    if peak == 0:
        return 0
    s = -200
    while peak * Fraction(2) ** -s > 448:
        s += 1
    while s > -200 and peak * Fraction(2) ** -(s - 1) <= 448:
        s -= 1
    return min(max(s, -126), 127)


def edge_values():
    values = [Fraction(0), Fraction(448), Fraction(2) ** -6, Fraction(2) ** -9, Fraction(2) ** -10,
              Fraction(15, 2) * Fraction(2) ** -9, Fraction(7, 512), Fraction(1, 2048),
              Fraction(3, 2048)]
    ulp = Fraction(2) ** -30

    # midpoints and their neighbours
    for pattern in range(0x7E):
        middle = (MAGNITUDES[pattern] + MAGNITUDES[pattern + 1]) / 2
        values.append(middle)
        values.append(middle + middle * ulp)
        values.append(middle - middle * ulp)

    # subnormal boundary and half the smallest subnormal
    for base in (Fraction(2) ** -6, Fraction(2) ** -10, Fraction(448)):
        values.append(base + base * Fraction(2) ** -23)
        values.append(base - base * Fraction(2) ** -24)
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lib = model_build.load_library()
    failures = 0
    counts = {}

    def check(name, got, expected, operands):
        nonlocal failures
        counts[name] = counts.get(name, 0) + 1
        if got != expected:
            failures += 1
            if failures <= 50:
                text = " ".join(str(x) if isinstance(x, int) and x < 0 else f"{x:08x}"
                                for x in operands)
                print(f"MISMATCH {name}({text}) model {got:08x} expected {expected:08x}")

    # every widen pattern
    widened = np.arange(256, dtype=np.uint8).view(E4M3).astype(np.float32).view(np.uint32)
    for pattern in range(256):
        expected = int(widened[pattern])
        if (expected >> 23) & 0xFF == 0xFF and expected & 0x7FFFFF:
            expected = CANONICAL_NAN
        check("widen", lib.mel_model_fp8_widen(pattern), expected, (pattern,))
        if pattern & 0x7F != 0x7F:
            check("widen_exact", int(decode(expected)[2] == e4m3_exact(pattern)), 1, (pattern,))

    # input scaling against the exact fp32 multiply
    scales = [0x3F800000, 0x00000000, 0x80000000, 0x00000001, 0x00800000, 0x7F800000, 0xFF800000,
              0x7FC00000, 0x7F7FFFFF, 0x3B800000, 0x43E00000, 0x0C000000, 0x80800000]
    for _ in range(2000):
        scales.append((rng.getrandbits(1) << 31) | (rng.randint(1, 254) << 23)
                      | rng.getrandbits(23))
    for scale in scales:
        for pattern in rng.sample(range(256), 16) + [0x00, 0x80, 0x7F, 0x01, 0x7E]:
            check("input", lib.mel_model_fp8_input(pattern, scale),
                  reference_mul(int(widened[pattern]), scale), (pattern, scale))

    # narrowing, edge values then random ones, each at a random row exponent
    targets = edge_values()
    for _ in range(args.count):
        exponent = rng.randint(-14, 8)
        targets.append(Fraction(rng.getrandbits(24) | (1 << 23), 1 << 23) * Fraction(2) ** exponent)
    targets = [t for t in targets if t <= 448]
    for target in targets:
        for sign in (0, 1):
            value = -target if sign else target
            for s in (rng.randint(-100, 100), rng.choice((-126, 127, 0))):
                bits = exact_to_bits(value * Fraction(2) ** s, sign)
                if bits is None:
                    continue
                got_nearest = lib.mel_model_fp8_narrow(bits, s, 0)
                got_zero = lib.mel_model_fp8_narrow(bits, s, 1)
                check("narrow_ml_dtypes", got_nearest, ml_narrow(value, sign), (bits, s))
                check("narrow_nearest", got_nearest, reference_narrow(value, sign, 0), (bits, s))
                check("narrow_toward_zero", got_zero, reference_narrow(value, sign, 1), (bits, s))

    # non-finite outputs
    for bits, expected in ((0x7FC00000, 0x7F), (0xFFC00001, 0x7F), (0x7F800000, 0x7F),
                           (0xFF800000, 0xFF)):
        for mode in (0, 1):
            check("narrow_special", lib.mel_model_fp8_narrow(bits, 3, mode), expected, (bits, mode))

    # row exponents of random rows
    for _ in range(args.count // 20):
        length = rng.choice((1, 4, 64, 128))
        centre = rng.randint(1, 254)
        row = []
        for _ in range(length):
            roll = rng.random()
            if roll < 0.03:
                row.append(rng.choice((0x7FC00000, 0x7F800000, 0xFF800000, 0, 0x80000000)))
            else:
                biased = min(max(centre + rng.randint(-12, 0), 1), 254)
                row.append((rng.getrandbits(1) << 31) | (biased << 23) | rng.getrandbits(23))
        if rng.random() < 0.2:
            edge = rng.choice((0x43E00000, 0x43E00001, 0x43DFFFFF, 0x7F7FFFFF, 0x00800000,
                               0x3F600000, 0x3F600001))
            row[rng.randrange(length)] = edge | (rng.getrandbits(1) << 31)
        lib.mel_model_fp8_row_begin()
        for bits in row:
            lib.mel_model_fp8_row_add(bits)
        s = lib.mel_model_fp8_row_exp()
        check("row_exp", s & 0xFFFFFFFF, reference_row_exp(row) & 0xFFFFFFFF, (len(row), row[0]))

        # every element of the row narrows within range and to the exact reference
        for bits in row:
            kind, sign, value = decode(bits)
            if kind in ("finite", "zero"):
                expected = reference_narrow(value * Fraction(2) ** -s, sign, 0)
                check("row_narrow", lib.mel_model_fp8_narrow(bits, s, 0), expected, (bits, s))

    # empty, zero and non-finite rows
    for row in ([], [0, 0x80000000], [0x7FC00000, 0x7F800000], [0xFF800000, 0x80000000]):
        lib.mel_model_fp8_row_begin()
        for bits in row:
            lib.mel_model_fp8_row_add(bits)
        check("row_exp_empty", lib.mel_model_fp8_row_exp(), 0, (len(row),))

    # scale words
    for s in range(-126, 128):
        word = lib.mel_model_fp8_scale_word(s)
        check("scale_word", word, exact_to_bits(Fraction(2) ** s), (s,))

    summary = ", ".join(f"{name} {count}" for name, count in sorted(counts.items()))
    print(f"ml_dtypes {ml_dtypes.__version__}: {summary} cases, {failures} mismatches")
    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
