#!/usr/bin/env python3
import argparse
import os
import random
import subprocess
import sys
from fractions import Fraction

import model_build

CANONICAL_NAN = 0x7FC00000

SPECIAL_VALUES = [
    0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000,
    0x00800000, 0x80800000, 0x00800001, 0x3F800000, 0xBF800000,
    0x3F800001, 0x3FC00000, 0x3FFFFFFF, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFFFFFFF,
    0x1F800000, 0x5F800000, 0x20000000, 0x1F000000, 0x5F000000,
]


def decode(bits):
    sign = bits >> 31
    biased = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if biased == 0xFF:
        return ("nan", 0, None) if fraction else ("inf", sign, None)
    if biased == 0:
        return ("zero", sign, Fraction(0))
    value = Fraction(fraction | 0x800000) * Fraction(2) ** (biased - 150)
    return ("finite", sign, -value if sign else value)


def floor_log2(magnitude):
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    if Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    return exponent


def round_exact(value):
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = floor_log2(magnitude)
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    kept = scaled.numerator // scaled.denominator
    rest = scaled - kept
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and kept & 1):
        kept += 1
    if kept == 1 << 24:
        kept >>= 1
        exponent += 1
    if exponent >= 128:
        return (sign << 31) | 0x7F800000
    if exponent < -126:
        return sign << 31
    return (sign << 31) | ((exponent + 127) << 23) | (kept & 0x7FFFFF)


def sum_or_zero(x, y, x_sign, y_sign, x_zero, y_zero):
    total = x + y
    if total != 0:
        return round_exact(total)
    if x_zero and y_zero:
        return (x_sign & y_sign) << 31
    return 0


def reference_mul(a, b):
    kind_a, sign_a, value_a = decode(a)
    kind_b, sign_b, value_b = decode(b)
    sign = sign_a ^ sign_b
    if "nan" in (kind_a, kind_b):
        return CANONICAL_NAN
    if "inf" in (kind_a, kind_b):
        if "zero" in (kind_a, kind_b):
            return CANONICAL_NAN
        return (sign << 31) | 0x7F800000
    if "zero" in (kind_a, kind_b):
        return sign << 31
    return round_exact(value_a * value_b)


def reference_add(a, b):
    kind_a, sign_a, value_a = decode(a)
    kind_b, sign_b, value_b = decode(b)
    if "nan" in (kind_a, kind_b):
        return CANONICAL_NAN
    if kind_a == "inf" and kind_b == "inf":
        return CANONICAL_NAN if sign_a != sign_b else a
    if kind_a == "inf":
        return a
    if kind_b == "inf":
        return b
    return sum_or_zero(value_a, value_b, sign_a, sign_b, kind_a == "zero", kind_b == "zero")


def reference_fma(a, b, c):
    kind_a, sign_a, value_a = decode(a)
    kind_b, sign_b, value_b = decode(b)
    kind_c, sign_c, value_c = decode(c)
    product_sign = sign_a ^ sign_b
    if "nan" in (kind_a, kind_b, kind_c):
        return CANONICAL_NAN
    if "inf" in (kind_a, kind_b):
        if "zero" in (kind_a, kind_b):
            return CANONICAL_NAN
        if kind_c == "inf" and sign_c != product_sign:
            return CANONICAL_NAN
        return (product_sign << 31) | 0x7F800000
    if kind_c == "inf":
        return c
    product_zero = "zero" in (kind_a, kind_b)
    return sum_or_zero(value_a * value_b, value_c, product_sign, sign_c,
                       product_zero, kind_c == "zero")


def random_operand(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.choice(SPECIAL_VALUES)
    if choice < 0.35:
        biased = rng.randint(1, 254)
    elif choice < 0.65:
        biased = rng.randint(1, 40)
    elif choice < 0.85:
        biased = rng.randint(100, 154)
    else:
        biased = rng.randint(215, 254)
    fraction = rng.getrandbits(23)
    if rng.random() < 0.2:
        fraction = rng.choice([0, 1, 0x7FFFFF, 0x400000, 0x7FFFFE])
    return (rng.getrandbits(1) << 31) | (biased << 23) | fraction


def near_negation(bits, rng):
    if (bits >> 23) & 0xFF in (0, 0xFF):
        return bits ^ 0x80000000
    magnitude = (bits & 0x7FFFFFFF) + rng.randint(-3, 3)
    magnitude = min(max(magnitude, 0x00800000), 0x7F7FFFFF)
    return ((bits ^ 0x80000000) & 0x80000000) | magnitude


def tiny_product_pair(rng):
    total = rng.randint(120, 130)
    biased_a = rng.randint(1, min(total, 254))
    biased_b = max(1, min(254, total - biased_a + 1))
    a = (rng.getrandbits(1) << 31) | (biased_a << 23) | rng.getrandbits(23)
    b = (rng.getrandbits(1) << 31) | (biased_b << 23) | rng.getrandbits(23)
    return a, b


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40000)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lib = model_build.load_library()
    failures = 0
    checked = 0

    def check(name, got, expected, operands):
        nonlocal failures, checked
        checked += 1
        if got != expected:
            failures += 1
            if failures <= 50:
                text = " ".join(f"{x:08x}" for x in operands)
                print(f"MISMATCH {name}({text}) model {got:08x} expected {expected:08x}")

    # special operands
    for a in SPECIAL_VALUES:
        for b in SPECIAL_VALUES:
            check("mul", lib.mel_model_fp_mul(a, b), reference_mul(a, b), (a, b))
            check("add", lib.mel_model_fp_add(a, b), reference_add(a, b), (a, b))
            for c in SPECIAL_VALUES:
                check("fma", lib.mel_model_fp_fma(a, b, c), reference_fma(a, b, c), (a, b, c))

    # product ties broken by a distant addend
    for c in (0x0D800000, 0x8D800000, 0x00800000, 0x80800000, 0x26800000, 0xA6800000, 0x20000000):
        for a in (0x3F800003, 0xBF800003, 0x3F800001):
            check("fma", lib.mel_model_fp_fma(a, 0x3FC00000, c),
                  reference_fma(a, 0x3FC00000, c), (a, 0x3FC00000, c))

    # random operands
    for _ in range(args.count):
        a = random_operand(rng)
        b = random_operand(rng)
        c = random_operand(rng)
        style = rng.random()
        if style < 0.2:
            b = near_negation(a, rng)
        elif style < 0.4:
            a, b = tiny_product_pair(rng)
        if rng.random() < 0.3:
            c = near_negation(reference_mul(a, b), rng)
        check("mul", lib.mel_model_fp_mul(a, b), reference_mul(a, b), (a, b))
        check("add", lib.mel_model_fp_add(a, b), reference_add(a, b), (a, b))
        check("fma", lib.mel_model_fp_fma(a, b, c), reference_fma(a, b, c), (a, b, c))

    print(f"exact reference: {checked} cases, {failures} mismatches")

    # host fpu on scaled operands
    program = model_build.compile_program("check_fp_host.c", "check_fp_host")
    host = subprocess.run([program, str(args.seed), "2000000"], capture_output=True, text=True)
    os.remove(program)
    print(host.stdout, end="")
    print(host.stderr, end="", file=sys.stderr)
    if host.returncode != 0:
        failures += 1

    print("TEST PASSED" if failures == 0 else "TEST FAILED")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
