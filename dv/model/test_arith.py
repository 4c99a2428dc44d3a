#!/usr/bin/env python3
import argparse
import math
import random
import struct
import sys
from fractions import Fraction

import mpmath

import model_build
from test_fp import CANONICAL_NAN, decode, reference_add, reference_fma, reference_mul, round_exact

LOG2E = 0x3FB8AA3B
ONE = 0x3F800000


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def pattern_value(bits, width=32):
    fraction_bits = 23 if width == 32 else 7
    exponent_bits = width - 1 - fraction_bits
    sign = -1 if bits >> (width - 1) else 1
    biased = (bits >> fraction_bits) & ((1 << exponent_bits) - 1)
    fraction = bits & ((1 << fraction_bits) - 1)
    bias = (1 << (exponent_bits - 1)) - 1
    if biased == (1 << exponent_bits) - 1:
        return sign * Fraction(2) ** (bias + 1)
    if biased == 0:
        return sign * Fraction(fraction) * Fraction(2) ** (1 - bias - fraction_bits)
    return sign * Fraction(fraction | (1 << fraction_bits)) * Fraction(2) ** (biased - bias - fraction_bits)


def to_bits(value):
    if value == 0:
        return 0
    bits = round_exact(value)
    assert pattern_value(bits) == value, value
    return bits


def fp32_of_double(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def mp_fraction(value):
    mantissa, exponent = value.man, value.exp
    return Fraction(int(mantissa)) * Fraction(2) ** int(exponent)


def half_away(value):
    return math.floor(value + Fraction(1, 2)) if value >= 0 else -math.floor(-value + Fraction(1, 2))


# tables from their definitions at high precision
mpmath.mp.prec = 256
LN2 = mpmath.log(2)
EXP_TABLE = {}
for row in range(-32, 33):
    power = mpmath.power(2, mpmath.mpf(row) / 64)
    EXP_TABLE[row] = tuple(round_exact(mp_fraction(x)) for x in (power, LN2 * power, LN2 * LN2 / 2 * power))
SEED_TABLE = [round_exact(Fraction(2) / (1 + Fraction(2 * k + 1, 256))) & 0x7FFFFF for k in range(128)]


def binary64_table_agrees():
    for row in range(-32, 33):
        power = 2.0 ** (row / 64)
        ln2 = math.log(2)
        doubles = (power, ln2 * power, ln2 * ln2 / 2 * power)
        if tuple(fp32_of_double(x) for x in doubles) != EXP_TABLE[row]:
            return False
    return True


def reference_exp(x):
    y = reference_mul(x, LOG2E)
    if is_nan(y):
        return CANONICAL_NAN
    kind, _, value = decode(y)
    if kind == "inf":
        return 0x7F800000 if y == 0x7F800000 else 0
    if value >= 128:
        return 0x7F800000
    if value < -150:
        return 0
    n = half_away(value)
    f = value - n
    i = half_away(64 * f)
    t = to_bits(f - Fraction(i, 64))
    e0, e1, e2 = EXP_TABLE[i]
    p = reference_fma(reference_fma(e2, t, e1), t, e0)
    biased = ((p >> 23) & 0xFF) + n
    if biased <= 0:
        return 0
    if biased >= 255:
        return 0x7F800000
    return (p & 0x807FFFFF) | (biased << 23)


def reference_recip(d):
    sign = d & 0x80000000
    biased = (d >> 23) & 0xFF
    if is_nan(d):
        return CANONICAL_NAN
    if biased == 0:
        return sign | 0x7F800000
    if biased == 255:
        return sign
    seed_exp = 253 - biased
    y = sign if seed_exp <= 0 else sign | (seed_exp << 23) | SEED_TABLE[(d >> 16) & 0x7F]
    for _ in range(2):
        h = reference_fma(d ^ 0x80000000, y, ONE)
        y = reference_fma(y, h, y)
    return y


def reference_bf16(f, mode):
    if is_nan(f):
        return 0x7FC0
    low = f >> 16
    if mode == 1 or (f & 0xFFFF) == 0:
        return low
    magnitude = pattern_value(f & 0x7FFFFFFF)
    below = pattern_value(low & 0x7FFF, 16)
    above = pattern_value((low & 0x7FFF) + 1, 16)
    if magnitude - below < above - magnitude:
        return low
    if magnitude - below > above - magnitude:
        return low + 1
    return low + (low & 1)


def reference_fmap(x, kind, table):
    if is_nan(x):
        return CANONICAL_NAN
    positive = (x >> 31) == 0 and x != 0
    if kind == 0:
        return x
    if kind == 1:
        return x if positive else 0
    if kind == 2:
        return reference_add(x, ONE) if positive else reference_exp(x)
    if (x & 0x7FFFFFFF) == 0x7F800000:
        segment = 0 if x >> 31 else 63
    else:
        segment = min(max(math.floor(4 * pattern_value(x) + 32), 0), 63)
    t = reference_add(x, to_bits(8 - Fraction(segment, 4)))
    c0, c1, c2 = table[3 * segment:3 * segment + 3]
    return reference_fma(reference_fma(c2, t, c1), t, c0)


def random_pattern(rng, low, high):
    biased = rng.randint(low, high)
    return (rng.getrandbits(1) << 31) | (biased << 23) | rng.getrandbits(23)


SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000,
            0x7FC00000, 0xFFC00001, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
            0x00800000, 0x42FE0000, 0x43000000, 0xC3160000, 0xC3150000, 0x42B17218,
            0xC2CE8ED0, 0x3E800000, 0xBE800000, 0x41000000, 0xC1000000, 0x40FFFFFF]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=6000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lib = model_build.load_library()
    failures = 0

    def check(name, got, expected, operand):
        nonlocal failures
        if got != expected:
            failures += 1
            if failures <= 40:
                print(f"MISMATCH {name}({operand:08x}) model {got:08x} expected {expected:08x}")

    # tables
    if not binary64_table_agrees():
        print("MISMATCH exp table differs between binary64 and exact computation")
        failures += 1

    # bf16 widening, every pattern
    for h in range(1 << 16):
        expected = CANONICAL_NAN if is_nan(h << 16) else h << 16
        check("bf16_to_fp32", lib.mel_model_bf16_to_fp32(h), expected, h)

    # bf16 narrowing
    narrow_cases = SPECIALS + [0x7F7F8000, 0x7F7F7FFF, 0xFF7F8000, 0x3F808000, 0x3F818000, 0x3F80FFFF]
    narrow_cases += [rng.getrandbits(32) for _ in range(args.count)]
    for f in narrow_cases:
        for mode in (0, 1):
            check(f"fp32_to_bf16 mode {mode}", lib.mel_model_fp32_to_bf16(f, mode), reference_bf16(f, mode), f)

    # exp
    exp_cases = list(SPECIALS)
    exp_cases += [random_pattern(rng, 100, 134) for _ in range(args.count)]
    exp_cases += [rng.getrandbits(16) << 16 for _ in range(args.count // 2)]
    exp_cases += [round_exact(Fraction(k, 128) / Fraction(math.log2(math.e))) for k in range(-19200, 19200, 37) if k]
    for x in exp_cases:
        got = lib.mel_model_exp(x)
        check("exp", got, reference_exp(x), x)
    for x in (0x00000000, 0x80000000):
        check("exp", lib.mel_model_exp(x), ONE, x)
    check("exp", lib.mel_model_exp(0xFF800000), 0, 0xFF800000)

    # exp accuracy against 2^y for the rounded y, where the result is normal
    worst = 0.0
    for x in exp_cases:
        kind, _, value = decode(x)
        if kind != "finite" or not -87 < value < 88:
            continue
        y = float(decode(reference_mul(x, LOG2E))[2])
        got = float(decode(lib.mel_model_exp(x))[2])
        worst = max(worst, abs(got / 2.0 ** y - 1))
    if worst > 2.0 ** -21:
        print(f"MISMATCH exp relative error {worst:.3g}")
        failures += 1

    # reciprocal
    recip_cases = list(SPECIALS) + [0x7E800000, 0x7E000000, 0x7E7FFFFF, 0xFE800001]
    recip_cases += [random_pattern(rng, 1, 254) for _ in range(args.count)]
    recip_cases += [0x3F800000 | (k << 16) | rng.getrandbits(16) for k in range(128)]
    worst = 0
    for d in recip_cases:
        got = lib.mel_model_recip(d)
        check("recip", got, reference_recip(d), d)
        kind, _, value = decode(d)
        if kind == "finite" and 2.0 ** -125 < abs(value) < 2.0 ** 125:
            exact = 1 / value
            ulp = Fraction(2) ** (math.floor(math.log2(abs(float(exact)))) - 23)
            worst = max(worst, abs(decode(got)[2] - exact) / ulp)
    if worst > 1:
        print(f"MISMATCH recip error {float(worst):.3g} ulp")
        failures += 1

    # feature maps, quadratic on a random table
    table = [random_pattern(rng, 120, 130) for _ in range(192)]
    lib.mel_model_reset()
    lib.mel_model_profile_set(5, 3, 0x0C, 0x3727C5AC)
    for index, word in enumerate(table):
        lib.mel_model_profile_set_table(5, 3, index, word)
    fmap_cases = list(SPECIALS) + [0xBE7FFFFF, 0x3E7FFFFF, 0xC0FFFFFF, 0x80000001, 0x40F80000]
    fmap_cases += [rng.getrandbits(16) << 16 for _ in range(args.count // 2)]
    fmap_cases += [random_pattern(rng, 118, 131) for _ in range(args.count // 2)]
    for x in fmap_cases:
        for kind in range(4):
            check(f"fmap kind {kind}", lib.mel_model_fmap(x, kind, 5, 3), reference_fmap(x, kind, table), x)

    print(f"arithmetic: {failures} mismatches")
    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
