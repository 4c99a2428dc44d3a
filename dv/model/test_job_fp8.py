#!/usr/bin/env python3
import argparse
import random
import sys
from fractions import Fraction

import numpy as np

import model_build
from test_fp import decode
from test_fp8 import E4M3, exact_to_bits, reference_narrow, reference_row_exp
from test_job import (CTX_BASE, EPS, RESET, RESUME, Bench, descriptor, reference_head,
                      set_profile, snapshot_head)

FP8_IN = 1 << 8
FP8_OUT = 1 << 9
EXT = 1 << 4
CANONICAL_NAN = 0x7FC00000
SENTINEL = 0xA5A5A5A5

WIDENED = [int(bits) for bits in
           np.arange(256, dtype=np.uint8).view(E4M3).astype(np.float32).view(np.uint32)]


def widen(pattern):
    bits = WIDENED[pattern]
    return CANONICAL_NAN if (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF else bits


def narrow(bits, s, round_tz):
    kind, sign, value = decode(bits)
    if kind == "nan":
        return 0x7F
    if kind == "inf":
        return sign << 7 | 0x7F
    return reference_narrow(value * Fraction(2) ** -s, sign, round_tz)


class Pair:
    def __init__(self, ctx, slot, head0, heads, tokens, tag, bases, strides, scales, e4m3_strides):
        self.ctx, self.slot, self.head0, self.heads, self.tokens = ctx, slot, head0, heads, tokens
        self.tag = tag
        self.q, self.k, self.v, self.g, self.o = bases
        self.head_stride, self.token_stride = strides
        self.q_scale, self.k_scale, self.v_scale, self.o_scale = scales
        self.e4m3_head_stride, self.e4m3_token_stride = e4m3_strides

    def desc(self):
        words = descriptor(self.ctx, self.slot, self.head0, self.heads, self.tokens, self.tag,
                           self.q, self.k, self.v, self.g, self.o, self.head_stride,
                           self.token_stride)
        words[3] = EXT
        return words

    def ext(self):
        words = [0, 0, 0, 15]
        for base in (self.q_scale, self.k_scale, self.v_scale, self.o_scale):
            words += [base & 0xFFFFFFFF, base >> 32]
        return words + [self.e4m3_head_stride, self.e4m3_token_stride, 0, 0]

    def e4m3_row(self, base, head, token):
        return base + (head - self.head0) * self.e4m3_head_stride + token * self.e4m3_token_stride

    def bf16_row(self, base, head, token):
        return base + (head - self.head0) * self.head_stride + token * self.token_stride

    def scale(self, base, head, token):
        return base + ((head - self.head0) * self.tokens + token) * 4


def random_scale(rng):
    fraction = rng.choice((0, 0x400000, 0x200000, 0x600000, 0x300000, rng.getrandbits(23)))
    return rng.getrandbits(1) << 31 | rng.randint(121, 131) << 23 | fraction


def random_e4m3(rng):
    pattern = rng.getrandbits(8)
    if pattern & 0x7F == 0x7F and rng.random() > 0.05:
        pattern &= 0xFE
    return pattern


def fill_e4m3(bench, pair, base, scale_base, dim, rng):
    for head in range(pair.head0, pair.head0 + pair.heads):
        for t in range(pair.tokens):
            row = pair.e4m3_row(base, head, t)
            for i in range(dim):
                bench.lib.mel_model_mem_write8(row + i, random_e4m3(rng))
            bench.lib.mel_model_mem_write32(pair.scale(scale_base, head, t), random_scale(rng))


def fill_bf16(bench, pair, base, dim, low, high):
    for head in range(pair.head0, pair.head0 + pair.heads):
        for t in range(pair.tokens):
            row = pair.bf16_row(base, head, t)
            for i in range(dim):
                bench.write16(row + 2 * i, bench.random_bf16(low, high))


def fill_inputs(bench, pair, profile, rng):
    dim = 128 if profile[0] & 1 else 64
    gating = (profile[0] >> 4) & 3
    if profile[0] & FP8_IN:
        for base, scale in ((pair.q, pair.q_scale), (pair.k, pair.k_scale),
                            (pair.v, pair.v_scale)):
            fill_e4m3(bench, pair, base, scale, dim, rng)
    else:
        for base, low, high in ((pair.q, -2, 2), (pair.k, -2, 2), (pair.v, -1, 1)):
            fill_bf16(bench, pair, base, dim, low, high)
    if gating == 2:
        fill_bf16(bench, pair, pair.g, dim, -0.1, 0)
    for n in range(pair.heads * pair.tokens):
        bench.write16(pair.g + 2 * n, bench.random_bf16(-0.1, 0))


def run_and_compare(bench, name, pair, profile, version, desc=None, ext=None):
    check, lib = bench.check, bench.lib
    param = profile[0]
    dim = 128 if param & 1 else 64
    round_tz = (param >> 7) & 1
    desc = desc or pair.desc()
    ext = ext or pair.ext()
    before = bench.entry(pair.ctx)

    def inputs(head, t):
        if not param & FP8_IN:
            return ([lib.mel_model_bf16_to_fp32(bench.read16(pair.bf16_row(base, head, t) + 2 * i))
                     for i in range(dim)] for base in (pair.q, pair.k, pair.v))
        rows = []
        for base, scale_base in ((pair.q, pair.q_scale), (pair.k, pair.k_scale),
                                 (pair.v, pair.v_scale)):
            scale = bench.read32(pair.scale(scale_base, head, t))
            row = pair.e4m3_row(base, head, t)
            rows.append([lib.mel_model_fp_mul(widen(lib.mel_model_mem_read8(row + i)), scale)
                         for i in range(dim)])
        return rows

    def emit(head, t, out_row):
        if not param & FP8_OUT:
            return ("bf16", pair.bf16_row(pair.o, head, t),
                    [lib.mel_model_fp32_to_bf16(out, round_tz) for out in out_row], None, None)
        s = reference_row_exp(out_row)
        return ("e4m3", pair.e4m3_row(pair.o, head, t),
                [narrow(out, s, round_tz) for out in out_row],
                pair.scale(pair.o_scale, head, t), exact_to_bits(Fraction(2) ** s))

    # sentinels past the last output scale word, in its beat and the next
    last = pair.scale(pair.o_scale, pair.head0 + pair.heads - 1, pair.tokens - 1) + 4
    for address in range(last, (last & ~63) + 128, 4):
        lib.mel_model_mem_write32(address, SENTINEL)

    expected_heads = {}
    nonfinite = False
    for head in range(pair.head0, pair.head0 + pair.heads):
        select = (before["select"] >> head) & 1
        state, norm = snapshot_head(bench, before["area"][select], head, dim,
                                    (before["fresh"] >> head) & 1)
        outputs, flag = reference_head(bench, desc, profile, version, head, state, norm,
                                       inputs, emit)
        nonfinite |= flag
        expected_heads[head] = (before["area"][select ^ 1], state, norm, outputs)

    code, record = model_build.run_job_ext(lib, desc, ext, version)
    check.equal(f"{name} code", code, 0)
    check.equal(f"{name} record", record,
                [pair.tag, int(nonfinite) << 8,
                 pair.ctx | pair.slot << 16 | pair.head0 << 19 | pair.heads << 24,
                 version | pair.tokens << 16])

    for head, (target, state, norm, outputs) in expected_heads.items():
        got_state = [bench.read32(target + 65536 * head + 4 * i) for i in range(dim * dim)]
        got_norm = [bench.read32(target + 32 * 65536 + 512 * head + 4 * i) for i in range(dim)]
        check.equal(f"{name} head {head} state elements differing",
                    sum(1 for x, y in zip(got_state, state) if x != y), 0)
        check.equal(f"{name} head {head} z elements differing",
                    sum(1 for x, y in zip(got_norm, norm) if x != y), 0)
        for t, (kind, address, row, scale_address, scale_word) in enumerate(outputs):
            if kind == "bf16":
                got = [bench.read16(address + 2 * j) for j in range(dim)]
            else:
                got = [lib.mel_model_mem_read8(address + j) for j in range(dim)]
                check.equal(f"{name} head {head} token {t} scale word",
                            bench.read32(scale_address), scale_word)
            misses = [j for j in range(dim) if got[j] != row[j]]
            check.equal(f"{name} head {head} token {t} {kind} elements differing", len(misses), 0)
            for j in misses[:4]:
                print(f"  element {j}: model {got[j]:#x} expected {row[j]:#x}")

    kept = all(bench.read32(address) == SENTINEL
               for address in range(last, (last & ~63) + 128, 4))
    check.equal(f"{name} words past the output scales kept", kept, True)

    after = bench.entry(pair.ctx)
    mask = ((1 << pair.heads) - 1) << pair.head0
    check.equal(f"{name} select", after["select"], before["select"] ^ mask)
    check.equal(f"{name} tag", after["tag"], pair.tag)
    check.equal(f"{name} commits", after["commits"], before["commits"] + 1)
    return record


def write_row(bench, pair, base, scale_base, head, t, patterns, scale):
    row = pair.e4m3_row(base, head, t)
    for i, pattern in enumerate(patterns):
        bench.lib.mel_model_mem_write8(row + i, pattern)
    bench.lib.mel_model_mem_write32(pair.scale(scale_base, head, t), scale)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lib = model_build.load_library()
    bench = Bench(lib, rng)
    check = bench.check

    area_a, area_b = 0x20000000, 0x20400000
    tensors = 0x40000000
    bases = tuple(tensors + n * 0x100000 for n in range(5))
    scales = tuple(tensors + 0x800000 + n * 0x10000 for n in range(4))
    strides = (0x4000, 0x100)

    # profiles
    fp8_in = set_profile(bench, 1, 1, 0x08 | 0x10 | 0x40 | FP8_IN, EPS)
    quad_table = [(rng.getrandbits(1) << 31) | (rng.randint(118, 128) << 23) | rng.getrandbits(23)
                  for _ in range(192)]
    fp8_out = set_profile(bench, 2, 4, 0x0C | 0x20 | 0x80 | FP8_OUT, EPS, quad_table)
    both_128 = set_profile(bench, 3, 1, 0x01 | 0x40 | FP8_IN | FP8_OUT, 0x3F000000)
    both_relu = set_profile(bench, 4, 2, 0x04 | FP8_IN | FP8_OUT, EPS)
    plain = set_profile(bench, 5, 1, 0x08 | 0x10 | 0x40, EPS)
    direct = set_profile(bench, 6, 1, FP8_IN | FP8_OUT, EPS)
    direct_tz = set_profile(bench, 7, 1, 0x80 | FP8_IN | FP8_OUT, EPS)

    check.equal("reset", bench.command(RESET, 5, area_a, area_b, config=4 | 1 << 9, tag=1)[0], 0)
    check.equal("reset 128", bench.command(RESET, 9, area_a + 0x1000000, area_b + 0x1000000,
                                           config=2 | 1 << 8 | 1 << 9, tag=2)[0], 0)

    # dense [T][H][d] e4m3 tensors beside bf16 tensors with the descriptor strides
    pair = Pair(5, 1, 1, 2, 3, 0x1001, bases, strides, scales, (64, 4 * 64))
    fill_inputs(bench, pair, fp8_in, rng)
    run_and_compare(bench, "e4m3 inputs", pair, fp8_in, 1)

    pair = Pair(5, 2, 0, 4, 2, 0x1002, bases, strides, scales, (128, 4 * 128))
    fill_inputs(bench, pair, fp8_out, rng)
    run_and_compare(bench, "e4m3 output toward zero", pair, fp8_out, 4)

    pair = Pair(9, 3, 1, 1, 4, 0x1003, bases, strides, scales, (0x1000, 0x80))
    fill_inputs(bench, pair, both_128, rng)
    run_and_compare(bench, "e4m3 both at 128", pair, both_128, 1)

    # special scales, so rows of zeros, infinities and NaNs
    pair = Pair(5, 4, 0, 3, 5, 0x1004, bases, strides, scales, (64, 192))
    fill_inputs(bench, pair, both_relu, rng)
    for head, t, scale in ((0, 1, 0x00000000), (1, 2, 0x00000001), (2, 3, 0x7FC00000),
                           (0, 4, 0x7F800000), (1, 0, 0x80000000)):
        lib.mel_model_mem_write32(pair.scale(pair.v_scale, head, t), scale)
    record = run_and_compare(bench, "special scales", pair, both_relu, 2)
    check.equal("special scales non-finite", (record[1] >> 8) & 1, 1)

    # outputs equal to v through q = k = e0, identity and no gating, on a fresh context
    check.equal("reset direct", bench.command(RESET, 6, area_a + 0x2000000, area_b + 0x2000000,
                                              config=4 | 1 << 9, tag=3)[0], 0)
    pair = Pair(6, 6, 0, 4, 1, 0x1005, bases, strides, scales, (64, 256))
    unit = [0x38] + [0] * 63
    rows = [
        ([0x7E] + list(range(0x01, 0x40)), 0x3F800000),
        ([0x7E] + list(range(0x30, 0x6F)), 0x3F800001),
        ([0x7E, 0xFE] + list(range(0x08, 0x46)), 0x3FC00000),
        ([0x40] + list(range(0x20, 0x40)) * 2 + [0xC0] * 31, 0x00800000),
    ]
    for head, (patterns, scale) in enumerate(rows):
        write_row(bench, pair, pair.q, pair.q_scale, head, 0, unit, 0x3F800000)
        write_row(bench, pair, pair.k, pair.k_scale, head, 0, unit, 0x3F800000)
        write_row(bench, pair, pair.v, pair.v_scale, head, 0, patterns[:64], scale)
    run_and_compare(bench, "direct outputs", pair, direct, 1)
    exponents = [bench.read32(pair.scale(pair.o_scale, head, 0)) for head in range(4)]
    check.equal("direct row scales", exponents,
                [0x3F800000, 0x40000000, 0x40000000, 0x00800000])
    check.equal("reset direct again", bench.command(RESET, 6, area_a + 0x2000000,
                                                    area_b + 0x2000000, config=4 | 1 << 9,
                                                    tag=4)[0], 0)
    pair.slot = 7
    run_and_compare(bench, "direct outputs toward zero", pair, direct_tz, 1)

    # a descriptor without EXT ignores the extension
    pair = Pair(5, 5, 0, 2, 2, 0x1006, bases, strides, scales, (64, 128))
    fill_inputs(bench, pair, plain, rng)
    desc = pair.desc()
    desc[3] = 0
    run_and_compare(bench, "bf16 through the pair call", pair, plain, 1, desc, [0xFFFFFFFF] * 16)

    # admission checks, in order of precedence
    good = Pair(5, 1, 0, 2, 1, 0x2000, bases, strides, scales, (64, 128))
    before = bench.entry(5)
    cases = [
        ("extension word 0", "ext", 0, 1, 0x01),
        ("extension word 2", "ext", 2, 1 << 31, 0x01),
        ("extension reserved bit 4", "ext", 3, 15 | 1 << 4, 0x01),
        ("extension reserved bit 31", "ext", 3, 15 | 1 << 31, 0x01),
        ("extension opcode 0", "ext", 3, 0, 0x01),
        ("extension opcode 14", "ext", 3, 14, 0x01),
        ("extension word 14", "ext", 14, 1 << 6, 0x01),
        ("extension word 15", "ext", 15, 1, 0x01),
        ("descriptor reserved with extension", "desc", 3, EXT | 1 << 5, 0x01),
        ("extension reserved before context", "both", None, None, 0x01),
        ("context", "desc", 0, 300 | 1 << 16, 0x02),
        ("q scale alignment", "ext", 4, scales[0] + 4, 0x05),
        ("k scale alignment", "ext", 6, scales[1] + 32, 0x05),
        ("o scale alignment", "ext", 10, scales[3] + 1, 0x05),
        ("e4m3 head stride", "ext", 12, 96, 0x05),
        ("e4m3 token stride", "ext", 13, 65, 0x05),
        ("alignment before profile", "align", None, None, 0x05),
        ("profile never committed", "version", None, None, 0x06),
        ("extension with a bf16 profile", "slot", 5, None, 0x01),
    ]
    for label, where, word, value, expected in cases:
        desc, ext, version = good.desc(), good.ext(), 1
        if where == "desc":
            desc[word] = value
        elif where == "ext":
            ext[word] = value
        elif where == "both":
            desc[0] = 300 | 1 << 16
            ext[1] = 4
        elif where == "align":
            ext[11] = 0
            ext[10] = 2
            version = 0
        elif where == "version":
            version = 0
        elif where == "slot":
            desc[0] = 5 | 5 << 16
        code, record = model_build.run_job_ext(lib, desc, ext, version)
        check.equal(f"admission {label}", code, expected)
        check.equal(f"admission {label} record code", record[1] & 0xFF, expected)
        check.equal(f"admission {label} version", record[3] & 0xFFFF, 0)

    # EXT and the profile must agree, and a pair without its extension fails alone
    code, record = model_build.run_job(lib, good.desc(), 1)
    check.equal("first slot alone", (code, record[3] & 0xFFFF), (0x01, 0))
    desc = good.desc()
    desc[3] = 0
    code, record = model_build.run_job(lib, desc, 1)
    check.equal("e4m3 profile without EXT", (code, record[3] & 0xFFFF), (0x01, 0))
    code, record = model_build.run_job_ext(lib, desc, good.ext(), 1)
    check.equal("e4m3 profile without EXT through the pair call", code, 0x01)
    check.equal("entry untouched by admission errors", bench.entry(5) == before, True)

    # scale bases of a tensor kept in bf16 must still be aligned
    desc, ext = good.desc(), good.ext()
    desc[0] = 5 | 2 << 16
    ext[4] += 64 + 8
    check.equal("unused scale base alignment", model_build.run_job_ext(lib, desc, ext, 4)[0], 0x05)

    # bus errors: e4m3 rows and scale beats count, bytes past a row or unused scales do not
    pair_in = Pair(5, 1, 0, 2, 2, 0x3000, bases, strides, scales, (64, 128))
    pair_out = Pair(5, 2, 0, 2, 2, 0x3001, bases, strides, scales, (64, 128))
    fill_inputs(bench, pair_in, fp8_in, rng)
    fill_inputs(bench, pair_out, fp8_out, rng)
    cases = [
        ("q scale beat", pair_in, fp8_in, 1, "read", scales[0] + 60, 0x13),
        ("v scale of head 1", pair_in, fp8_in, 1, "read", pair_in.scale(scales[2], 1, 1), 0x13),
        ("k e4m3 row", pair_in, fp8_in, 1, "read", pair_in.e4m3_row(bases[1], 1, 1) + 63, 0x13),
        ("past the e4m3 row", pair_in, fp8_in, 1, "read", pair_in.e4m3_row(bases[1], 1, 1) + 64,
         0x00),
        ("unused o scale", pair_in, fp8_in, 1, "write", scales[3], 0x00),
        ("scalar g", pair_in, fp8_in, 1, "read", bases[3] + 6, 0x13),
        ("o scale beat", pair_out, fp8_out, 4, "write", scales[3] + 12, 0x15),
        ("o scale beat, other words", pair_out, fp8_out, 4, "write", scales[3] + 56, 0x15),
        ("o e4m3 row", pair_out, fp8_out, 4, "write", pair_out.e4m3_row(bases[4], 1, 0), 0x15),
        ("unused q scale", pair_out, fp8_out, 4, "read", scales[0], 0x00),
        ("bf16 q row", pair_out, fp8_out, 4, "read", pair_out.bf16_row(bases[0], 1, 1) + 127,
         0x13),
    ]
    for label, pair, profile, version, direction, address, expected in cases:
        lib.mel_model_clear_errors()
        before = bench.entry(5)
        inject = (lib.mel_model_inject_read_error if direction == "read"
                  else lib.mel_model_inject_write_error)
        inject(address, address + 1, 2)
        if expected == 0:
            run_and_compare(bench, f"{label} not used", pair, profile, version)
            continue
        code, record = model_build.run_job_ext(lib, pair.desc(), pair.ext(), version)
        after = bench.entry(5)
        check.equal(f"{label} code", code, expected)
        check.equal(f"{label} record", record[1] & 0xFF, expected)
        check.equal(f"{label} state", after["state"], 3)
        check.equal(f"{label} fault code", after["fault"], expected)
        check.equal(f"{label} select kept", after["select"], before["select"])
        lib.mel_model_clear_errors()
        check.equal(f"{label} resume", bench.command(RESUME, 5)[0], 0)
    lib.mel_model_clear_errors()
    run_and_compare(bench, "after errors", pair_out, fp8_out, 4)

    print(f"e4m3 job model: {check.checks} checks, {check.failures} mismatches")
    print("TEST PASSED" if check.failures == 0 else "TEST FAILED")
    return 0 if check.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
