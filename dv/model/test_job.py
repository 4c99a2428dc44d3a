#!/usr/bin/env python3
import argparse
import random
import struct
import sys

import model_build

CTX_BASE = 0x10000000
HEAD_BYTES = 65536
NORM_OFFSET = 32 * 65536
ONE = 0x3F800000
EPS = 0x3A83126F

RESET, DELETE, SUSPEND, RESUME, MIGRATE, INVALIDATE = 1, 2, 3, 4, 5, 6


def shown(value):
    return f"{value:#x}" if isinstance(value, int) else repr(value)


class Checker:
    def __init__(self):
        self.failures = 0
        self.checks = 0

    def equal(self, what, got, expected):
        self.checks += 1
        if got != expected:
            self.failures += 1
            if self.failures <= 40:
                print(f"MISMATCH {what}: model {shown(got)} expected {shown(expected)}")


class Bench:
    def __init__(self, lib, rng):
        self.lib = lib
        self.rng = rng
        self.check = Checker()
        lib.mel_model_reset()
        lib.mel_model_set_ctx_table_base(CTX_BASE)
        lib.mel_model_set_num_contexts(256)

    # memory
    def write16(self, addr, value):
        self.lib.mel_model_mem_write8(addr, value & 0xFF)
        self.lib.mel_model_mem_write8(addr + 1, value >> 8)

    def read16(self, addr):
        return self.lib.mel_model_mem_read8(addr) | (self.lib.mel_model_mem_read8(addr + 1) << 8)

    def read32(self, addr):
        return self.lib.mel_model_mem_read32(addr)

    def entry(self, ctx):
        words = [self.read32(CTX_BASE + 64 * ctx + 4 * i) for i in range(16)]
        return {
            "area": (words[0] | words[1] << 32, words[2] | words[3] << 32),
            "select": words[4], "fresh": words[5], "state": words[6] & 3,
            "head_count": (words[6] >> 8) & 0x3F, "dim128": (words[6] >> 16) & 1,
            "fault": words[6] >> 24, "tag": words[7], "commits": words[8],
            "reserved": words[9:],
        }

    def random_bf16(self, low, high):
        value = self.rng.uniform(low, high)
        bits = struct.unpack("<I", struct.pack("<f", value))[0]
        return bits >> 16

    def fill_tensor(self, base, head_stride, token_stride, heads, tokens, dim, low, high):
        for h in range(heads):
            for t in range(tokens):
                for i in range(dim):
                    self.write16(base + h * head_stride + t * token_stride + 2 * i,
                                 self.random_bf16(low, high))

    # commands and jobs
    def command(self, opcode, ctx, area_a=0, area_b=0, config=0, tag=0, ring=0, all_contexts=0):
        cmd = [ctx, area_a & 0xFFFFFFFF, area_a >> 32, area_b & 0xFFFFFFFF, area_b >> 32,
               config, tag, opcode | (ring << 4) | (all_contexts << 8)]
        return model_build.run_cmd(self.lib, cmd)

    def job(self, desc, version):
        return model_build.run_job(self.lib, desc, version)


def descriptor(ctx, slot, head0, heads, tokens, tag, q, k, v, g, o, head_stride, token_stride):
    return [ctx | slot << 16, head0 | heads << 8 | tokens << 16, tag, 0,
            q & 0xFFFFFFFF, q >> 32, k & 0xFFFFFFFF, k >> 32, v & 0xFFFFFFFF, v >> 32,
            g & 0xFFFFFFFF, g >> 32, o & 0xFFFFFFFF, o >> 32, head_stride, token_stride]


def reference_head(bench, desc, profile, version, head, state, norm, inputs=None, emit=None):
    lib = bench.lib
    param, eps, table = profile
    dim = 128 if param & 1 else 64
    fmap = (param >> 2) & 3
    gating = (param >> 4) & 3
    normalize = (param >> 6) & 1
    round_mode = (param >> 7) & 1
    head0, tokens = desc[1] & 0x1F, (desc[1] >> 16) & 0x1FFF
    bases = [desc[4 + 2 * n] | desc[5 + 2 * n] << 32 for n in range(5)]
    head_stride, token_stride = desc[14], desc[15]
    outputs = []
    nonfinite = False

    def mapped(widened):
        if fmap == 3:
            return lib.mel_model_fmap(widened, 3, desc[0] >> 16 & 7, version)
        return lib.mel_model_fmap(widened, fmap, 0, 0)

    def tree(values):
        while len(values) > 1:
            values = [lib.mel_model_fp_add(values[2 * m], values[2 * m + 1]) for m in range(len(values) // 2)]
        return values[0]

    for t in range(tokens):
        row = [base + (head - head0) * head_stride + t * token_stride for base in bases]
        if inputs:
            q, k, v = inputs(head, t)
        else:
            q, k, v = ([lib.mel_model_bf16_to_fp32(bench.read16(row[n] + 2 * i)) for i in range(dim)]
                       for n in range(3))
        q = [mapped(x) for x in q]
        k = [mapped(x) for x in k]
        if gating == 0:
            a = [ONE] * dim
        elif gating == 1:
            g = bench.read16(bases[3] + ((head - head0) * tokens + t) * 2)
            a = [lib.mel_model_exp(lib.mel_model_bf16_to_fp32(g))] * dim
        else:
            a = [lib.mel_model_exp(lib.mel_model_bf16_to_fp32(bench.read16(row[3] + 2 * i))) for i in range(dim)]

        for i in range(dim):
            for j in range(dim):
                kv = lib.mel_model_fp_mul(k[i], v[j])
                state[i * dim + j] = lib.mel_model_fp_fma(a[i], state[i * dim + j], kv)
        readout = []
        for j in range(dim):
            total = None
            for r in range(dim // 16):
                partial = tree([lib.mel_model_fp_mul(q[16 * r + m], state[(16 * r + m) * dim + j]) for m in range(16)])
                total = partial if total is None else lib.mel_model_fp_add(total, partial)
            readout.append(total)

        for i in range(dim):
            norm[i] = lib.mel_model_fp_fma(a[i], norm[i], k[i])
        denominator = None
        for r in range(dim // 16):
            partial = tree([lib.mel_model_fp_mul(q[16 * r + m], norm[16 * r + m]) for m in range(16)])
            denominator = partial if denominator is None else lib.mel_model_fp_add(denominator, partial)
        denominator = lib.mel_model_fp_add(denominator, eps)
        if not is_nan(denominator) and value_less(denominator, eps):
            denominator = eps
        reciprocal = lib.mel_model_recip(denominator)
        out_row = []
        for j in range(dim):
            out = lib.mel_model_fp_mul(readout[j], reciprocal) if normalize else readout[j]
            nonfinite |= (out & 0x7F800000) == 0x7F800000
            out_row.append(out)
        if emit:
            outputs.append(emit(head, t, out_row))
        else:
            outputs.append((row[4], [lib.mel_model_fp32_to_bf16(out, round_mode) for out in out_row]))
    return outputs, nonfinite


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def value_less(a, b):
    return struct.unpack("<f", struct.pack("<I", a))[0] < struct.unpack("<f", struct.pack("<I", b))[0]


def snapshot_head(bench, area, head, dim, fresh):
    if fresh:
        return [0] * (dim * dim), [0] * dim
    state = [bench.read32(area + HEAD_BYTES * head + 4 * i) for i in range(dim * dim)]
    norm = [bench.read32(area + NORM_OFFSET + 512 * head + 4 * i) for i in range(dim)]
    return state, norm


def run_and_compare(bench, name, desc, profile, version):
    check = bench.check
    ctx, head0, heads = desc[0] & 0xFFFF, desc[1] & 0x1F, (desc[1] >> 8) & 0x3F
    dim = 128 if profile[0] & 1 else 64
    before = bench.entry(ctx)
    expected_heads = {}
    nonfinite = False
    for head in range(head0, head0 + heads):
        select = (before["select"] >> head) & 1
        state, norm = snapshot_head(bench, before["area"][select], head, dim, (before["fresh"] >> head) & 1)
        outputs, flag = reference_head(bench, desc, profile, version, head, state, norm)
        nonfinite |= flag
        expected_heads[head] = (before["area"][select ^ 1], state, norm, outputs)

    code, record = bench.job(desc, version)
    check.equal(f"{name} code", code, 0)
    check.equal(f"{name} record tag", record[0], desc[2])
    check.equal(f"{name} record status", record[1], int(nonfinite) << 8)
    check.equal(f"{name} record fields", record[2], ctx | (desc[0] >> 16 & 7) << 16 | head0 << 19 | heads << 24)
    check.equal(f"{name} record version", record[3], version | ((desc[1] >> 16) & 0x1FFF) << 16)

    for head, (target, state, norm, outputs) in expected_heads.items():
        got_state = [bench.read32(target + HEAD_BYTES * head + 4 * i) for i in range(dim * dim)]
        got_norm = [bench.read32(target + NORM_OFFSET + 512 * head + 4 * i) for i in range(dim)]
        misses = sum(1 for x, y in zip(got_state, state) if x != y)
        check.equal(f"{name} head {head} state elements differing", misses, 0)
        misses = sum(1 for x, y in zip(got_norm, norm) if x != y)
        check.equal(f"{name} head {head} z elements differing", misses, 0)
        for address, row in outputs:
            got = [bench.read16(address + 2 * j) for j in range(dim)]
            check.equal(f"{name} head {head} output row {address:#x} differing", sum(1 for x, y in zip(got, row) if x != y), 0)

    after = bench.entry(ctx)
    mask = ((1 << heads) - 1) << head0
    check.equal(f"{name} select", after["select"], before["select"] ^ mask)
    check.equal(f"{name} fresh", after["fresh"], before["fresh"] & ~mask & 0xFFFFFFFF)
    check.equal(f"{name} tag", after["tag"], desc[2])
    check.equal(f"{name} commits", after["commits"], before["commits"] + 1)
    check.equal(f"{name} state", after["state"], 1)
    check.equal(f"{name} areas", after["area"][0] ^ after["area"][1], before["area"][0] ^ before["area"][1])
    return record


def set_profile(bench, slot, version, param, eps, table=None):
    bench.lib.mel_model_profile_set(slot, version, param, eps)
    table = table or [0] * 192
    for index, word in enumerate(table):
        bench.lib.mel_model_profile_set_table(slot, version, index, word)
    return (param, eps, table)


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
    q, k, v, g, o = (tensors + n * 0x100000 for n in range(5))
    head_stride, token_stride = 0x4000, 0x100

    # profiles: slot 1 elu+1 scalar normalized, slot 2 quadratic vector tz, slot 3 identity d=128
    elu = set_profile(bench, 1, 1, 0x08 | 0x10 | 0x40, EPS)
    quad_table = [(rng.getrandbits(1) << 31) | (rng.randint(118, 128) << 23) | rng.getrandbits(23) for _ in range(192)]
    quad = set_profile(bench, 2, 4, 0x0C | 0x20 | 0x80, EPS, quad_table)
    ident = set_profile(bench, 3, 1, 0x01 | 0x40, 0x3F000000)

    # reset a context
    code, record = bench.command(RESET, 5, area_a, area_b, config=4 | 1 << 9, tag=0x77, ring=2)
    check.equal("reset code", code, 0)
    check.equal("reset record", record[1], 1 << 12)
    entry = bench.entry(5)
    check.equal("reset state", entry["state"], 1)
    check.equal("reset fresh", entry["fresh"], 0xFFFFFFFF)
    check.equal("reset area a", entry["area"][0], area_a)
    check.equal("reset area b", entry["area"][1], area_b)
    check.equal("reset head count", entry["head_count"], 4)
    check.equal("reset tag", entry["tag"], 0x77)

    # first job, fresh heads 1 and 2
    bench.fill_tensor(q, head_stride, token_stride, 2, 3, 64, -2, 2)
    bench.fill_tensor(k, head_stride, token_stride, 2, 3, 64, -2, 2)
    bench.fill_tensor(v, head_stride, token_stride, 2, 3, 64, -1, 1)
    for n in range(6):
        bench.write16(g + 2 * n, bench.random_bf16(-0.1, 0))
    bench.write16(g + 2, 0x0000)
    bench.write16(g + 4, 0xFF80)
    desc = descriptor(5, 1, 1, 2, 3, 0x1001, q, k, v, g, o, head_stride, token_stride)
    run_and_compare(bench, "elu scalar", desc, elu, 1)

    # second job over every head, quadratic with vector gating
    bench.fill_tensor(q, head_stride, token_stride, 4, 2, 64, -9, 9)
    bench.fill_tensor(k, head_stride, token_stride, 4, 2, 64, -9, 9)
    bench.fill_tensor(v, head_stride, token_stride, 4, 2, 64, -1, 1)
    bench.fill_tensor(g, head_stride, token_stride, 4, 2, 64, -0.1, 0)
    desc = descriptor(5, 2, 0, 4, 2, 0x1002, q, k, v, g, o, head_stride, token_stride)
    run_and_compare(bench, "quadratic vector", desc, quad, 4)

    # dimension 128 with identity map, so denominators fall below epsilon
    code, _ = bench.command(RESET, 9, area_a + 0x1000000, area_b + 0x1000000, config=2 | 1 << 8 | 1 << 9, tag=1)
    check.equal("reset 128 code", code, 0)
    bench.fill_tensor(q, head_stride, token_stride, 1, 2, 128, -1, 1)
    bench.fill_tensor(k, head_stride, token_stride, 1, 2, 128, -1, 1)
    bench.fill_tensor(v, head_stride, token_stride, 1, 2, 128, -1, 1)
    desc = descriptor(9, 3, 1, 1, 2, 0x1003, q, k, v, g, o, head_stride, token_stride)
    run_and_compare(bench, "identity 128", desc, ident, 1)

    # infinite input gives the non-finite flag
    bench.write16(v, 0x7F80)
    desc = descriptor(5, 1, 0, 1, 1, 0x1004, q, k, v, g, o, head_stride, token_stride)
    record = run_and_compare(bench, "non-finite", desc, elu, 1)
    check.equal("non-finite flag", (record[1] >> 8) & 1, 1)

    # admission checks, in order of precedence
    good = descriptor(5, 1, 0, 2, 1, 0x2000, q, k, v, g, o, head_stride, token_stride)
    admission = [
        ("reserved word 0", 0, good[0] | 1 << 19, 0x01),
        ("reserved word 1", 1, good[1] | 1 << 5, 0x01),
        ("reserved word 1 high", 1, good[1] | 1 << 29, 0x01),
        ("reserved word 3", 3, 1, 0x01),
        ("context", 0, good[0] + 300, 0x02),
        ("no heads", 1, 1 << 16, 0x03),
        ("heads past 32", 1, 31 | 2 << 8 | 1 << 16, 0x03),
        ("no tokens", 1, 2 << 8, 0x04),
        ("too many tokens", 1, 2 << 8 | 4097 << 16, 0x04),
        ("q alignment", 4, good[4] + 2, 0x05),
        ("g alignment", 10, good[10] + 32, 0x05),
        ("stride", 15, 32, 0x05),
    ]
    before = bench.entry(5)
    for label, word, value, expected in admission:
        bad = list(good)
        bad[word] = value
        code, record = bench.job(bad, 1)
        check.equal(f"admission {label}", code, expected)
        check.equal(f"admission {label} record code", record[1] & 0xFF, expected)
        check.equal(f"admission {label} version", record[3] & 0xFFFF, 0)
    code, record = bench.job(descriptor(5, 6, 0, 2, 1, 0, q, k, v, g, o, head_stride, token_stride), 0)
    check.equal("never committed slot", code, 0x06)
    check.equal("entry untouched by admission errors", bench.entry(5) == before, True)

    # start checks
    code, _ = bench.job(descriptor(5, 1, 2, 3, 1, 0, q, k, v, g, o, head_stride, token_stride), 1)
    check.equal("head range", code, 0x0B)
    code, record = bench.job(descriptor(5, 3, 0, 1, 1, 0, q, k, v, g, o, head_stride, token_stride), 1)
    check.equal("dimension mismatch", code, 0x0C)
    check.equal("dimension mismatch version", record[3] & 0xFFFF, 1)
    code, _ = bench.job(descriptor(7, 1, 0, 1, 1, 0, q, k, v, g, o, head_stride, token_stride), 1)
    check.equal("invalid context", code, 0x08)
    check.equal("suspend", bench.command(SUSPEND, 5)[0], 0)
    check.equal("suspend twice", bench.command(SUSPEND, 5)[0], 0x09)
    code, _ = bench.job(good, 1)
    check.equal("suspended context", code, 0x09)
    check.equal("resume", bench.command(RESUME, 5)[0], 0)
    check.equal("resume active", bench.command(RESUME, 5)[0], 0x08)
    check.equal("entry untouched by start errors", bench.entry(5)["select"], before["select"])

    # injected bus errors on context 5 leave context 9 running
    entry = bench.entry(5)
    current = entry["area"][entry["select"] & 1]
    other = entry["area"][(entry["select"] & 1) ^ 1]
    cases = [
        ("state read", "read", current + 0x100, 0x12),
        ("z read", "read", current + NORM_OFFSET + 0x40, 0x12),
        ("input read", "read", k + token_stride * 0 + head_stride + 64, 0x13),
        ("scalar decay read", "read", g, 0x13),
        ("state write", "write", other + 0x3F00, 0x14),
        ("z write", "write", other + NORM_OFFSET + 0xC0, 0x14),
        ("output write", "write", o + head_stride, 0x15),
        ("table write", "write", CTX_BASE + 64 * 5 + 0x20, 0x16),
    ]
    other_base = tensors + 0x800000
    other_desc = descriptor(9, 3, 0, 1, 1, 0x3000, *(other_base + n * 0x10000 for n in range(5)),
                            head_stride, token_stride)
    for base in (other_base, other_base + 0x10000, other_base + 0x20000):
        bench.fill_tensor(base, head_stride, token_stride, 1, 1, 128, -1, 1)
    for label, direction, address, expected in cases:
        lib.mel_model_clear_errors()
        before = bench.entry(5)
        inject = lib.mel_model_inject_read_error if direction == "read" else lib.mel_model_inject_write_error
        inject(address, address + 1, 2)
        code, record = bench.job(good, 1)
        after = bench.entry(5)
        check.equal(f"{label} code", code, expected)
        check.equal(f"{label} record", record[1] & 0xFF, expected)
        if expected == 0x16:
            # a failed table write changes nothing in the entry, the fault bit blocks the context
            check.equal(f"{label} entry kept", after == before, True)
        else:
            check.equal(f"{label} state", after["state"], 3)
            check.equal(f"{label} fault code", after["fault"], expected)
        check.equal(f"{label} select kept", after["select"], before["select"])
        check.equal(f"{label} commits kept", after["commits"], before["commits"])
        code, _ = bench.job(good, 1)
        check.equal(f"{label} faulted context", code, 0x0A)
        check.equal(f"{label} suspend refused", bench.command(SUSPEND, 5)[0], 0x0A)
        lib.mel_model_clear_errors()
        inject(address, address + 1, 3)
        run_and_compare(bench, f"{label} other context", other_desc, ident, 1)
        lib.mel_model_clear_errors()
        faulted = bench.entry(5)
        check.equal(f"{label} resume", bench.command(RESUME, 5)[0], 0)
        resumed = bench.entry(5)
        check.equal(f"{label} resumed state", resumed["state"], 1)
        check.equal(f"{label} resume keeps the fault code", resumed["fault"], faulted["fault"])
        check.equal(f"{label} resume keeps the commits", resumed["commits"], faulted["commits"])
        check.equal(f"{label} resume again", bench.command(RESUME, 5)[0], 0x08)

    # a failed RESUME keeps the fault bit until a RESUME is written OKAY
    lib.mel_model_clear_errors()
    lib.mel_model_inject_write_error(CTX_BASE + 64 * 5, CTX_BASE + 64 * 5 + 64, 2)
    before = bench.entry(5)
    check.equal("failed commit", bench.job(good, 1)[0], 0x16)
    check.equal("failed resume", bench.command(RESUME, 5)[0], 0x16)
    check.equal("entry kept by failed resume", bench.entry(5) == before, True)
    lib.mel_model_clear_errors()
    check.equal("faulted after failed resume", bench.job(good, 1)[0], 0x0A)
    check.equal("invalidate keeps the fault bit", bench.command(INVALIDATE, 5)[0], 0)
    check.equal("faulted after invalidate", bench.job(good, 1)[0], 0x0A)
    check.equal("resume after failed resume", bench.command(RESUME, 5)[0], 0)
    check.equal("entry after resume", bench.entry(5) == before, True)
    lib.mel_model_clear_errors()
    run_and_compare(bench, "after faults", good, elu, 1)

    # A failed entry write that lands changes memory but not the entry the engine acts on,
    # until INVALIDATE rereads memory. RESUME writes back the entry the engine holds.
    entry_lo = CTX_BASE + 64 * 5
    for invalidate in (0, 1):
        label = "landed commit after invalidate" if invalidate else "landed commit"
        before = bench.entry(5)
        lib.mel_model_inject_entry_write_error(entry_lo, entry_lo + 64, 2, 1, 1)
        lib.mel_model_inject_write_error(entry_lo, entry_lo + 64, 2)
        desc = list(good)
        desc[2] = 0x2100 + invalidate
        code, _ = bench.job(desc, 1)
        landed = bench.entry(5)
        check.equal(f"{label} code", code, 0x16)
        check.equal(f"{label} tag in memory", landed["tag"], desc[2])
        check.equal(f"{label} commits in memory", landed["commits"], before["commits"] + 1)
        check.equal(f"{label} select in memory", landed["select"], before["select"] ^ 3)
        check.equal(f"{label} faulted", bench.job(good, 1)[0], 0x0A)
        check.equal(f"{label} memory kept by the failed write", bench.entry(5) == landed, True)
        lib.mel_model_clear_errors()
        if invalidate:
            check.equal(f"{label} invalidate", bench.command(INVALIDATE, 0, all_contexts=1)[0], 0)
            check.equal(f"{label} faulted after invalidate", bench.job(good, 1)[0], 0x0A)
        check.equal(f"{label} resume", bench.command(RESUME, 5)[0], 0)
        expected = dict(landed if invalidate else before, state=1)
        check.equal(f"{label} entry after resume", bench.entry(5) == expected, True)
    run_and_compare(bench, "after landed commits", good, elu, 1)

    # a MIGRATE whose entry write lands leaves the engine on the old areas
    before = bench.entry(5)
    lib.mel_model_inject_entry_write_error(entry_lo, entry_lo + 64, 2, 1, 1)
    code, _ = bench.command(MIGRATE, 5, 0x3A000000, 0x3A400000, tag=0x63)
    check.equal("landed migrate code", code, 0x16)
    check.equal("landed migrate areas in memory", bench.entry(5)["area"], (0x3A000000, 0x3A400000))
    lib.mel_model_clear_errors()
    check.equal("resume after landed migrate", bench.command(RESUME, 5)[0], 0)
    check.equal("entry after landed migrate", bench.entry(5) == before, True)
    run_and_compare(bench, "after landed migrate", good, elu, 1)

    # a fresh head is never read, so an error on its area is not seen
    lib.mel_model_inject_read_error(area_a + HEAD_BYTES * 9, area_a + HEAD_BYTES * 10, 2)
    code, _ = bench.command(RESET, 11, area_a + 0x2000000, area_b + 0x2000000, config=4 | 1 << 9)
    lib.mel_model_inject_read_error(area_a + 0x2000000, area_a + 0x2000000 + HEAD_BYTES, 2)
    desc = descriptor(11, 1, 0, 1, 1, 0x3100, q, k, v, g, o, head_stride, token_stride)
    run_and_compare(bench, "fresh head under read error", desc, elu, 1)
    lib.mel_model_clear_errors()

    # a failed or aborted migration leaves the entry as it was, and the context runs on
    entry = bench.entry(5)
    raw_before = [bench.read32(CTX_BASE + 64 * 5 + 4 * i) for i in range(16)]
    failed_a, failed_b = 0x38000000, 0x38400000
    source = entry["area"][(entry["select"] >> 1) & 1]
    cases = [
        ("copy read", lib.mel_model_inject_read_error, source + HEAD_BYTES + 0x40, 0x12),
        ("copy z read", lib.mel_model_inject_read_error, source + NORM_OFFSET + 512 + 0x40, 0x12),
        ("copy write", lib.mel_model_inject_write_error, failed_a + HEAD_BYTES + 0x3FC0, 0x14),
        ("copy z write", lib.mel_model_inject_write_error, failed_a + NORM_OFFSET + 512, 0x14),
    ]
    for label, inject, address, expected in cases:
        for resp in (2, 3):
            lib.mel_model_clear_errors()
            inject(address, address + 64, resp)
            code, record = bench.command(MIGRATE, 5, failed_a, failed_b, tag=0x60)
            raw = [bench.read32(CTX_BASE + 64 * 5 + 4 * i) for i in range(16)]
            check.equal(f"{label} {resp} code", code, expected)
            check.equal(f"{label} {resp} record", record[1] & 0xFF, expected)
            check.equal(f"{label} {resp} entry kept", raw == raw_before, True)
            check.equal(f"{label} {resp} nothing copied",
                        bench.read32(failed_a + HEAD_BYTES) | bench.read32(failed_a), 0)
    lib.mel_model_clear_errors()
    cmd = [5, failed_a, 0, failed_b, 0, 0, 0x61, MIGRATE]
    code, record = model_build.abort_cmd(lib, cmd)
    check.equal("aborted migrate record", record, [0x61, 0x18 | 1 << 12, 5, 0])
    check.equal("aborted migrate entry kept",
                [bench.read32(CTX_BASE + 64 * 5 + 4 * i) for i in range(16)] == raw_before, True)
    run_and_compare(bench, "after failed migrations", good, elu, 1)

    # migrate moves every non-fresh head to the new area a
    entry = bench.entry(5)
    saved = {}
    for head in range(4):
        source = entry["area"][(entry["select"] >> head) & 1]
        saved[head] = snapshot_head(bench, source, head, 64, (entry["fresh"] >> head) & 1)
    new_a, new_b = 0x30000000, 0x30400000
    code, record = bench.command(MIGRATE, 5, new_a, new_b, tag=0x55)
    check.equal("migrate code", code, 0)
    check.equal("migrate record", record[:2], [0x55, 1 << 12])
    entry = bench.entry(5)
    check.equal("migrate select", entry["select"], 0)
    check.equal("migrate areas", entry["area"], (new_a, new_b))
    for head in range(4):
        copied = snapshot_head(bench, new_a, head, 64, 0)
        check.equal(f"migrate head {head}", copied == saved[head], True)
    run_and_compare(bench, "after migrate", good, elu, 1)

    # an all-fresh context is migrated without a copy, an invalid one is refused
    code, _ = bench.command(RESET, 12, config=2)
    check.equal("reset for fresh migrate", code, 0)
    lib.mel_model_inject_read_error(0, 1 << 40, 2)
    code, _ = bench.command(MIGRATE, 12, 0x3C000000, 0x3C400000, tag=0x62)
    lib.mel_model_clear_errors()
    entry = bench.entry(12)
    check.equal("fresh migrate code", code, 0)
    check.equal("fresh migrate areas", entry["area"], (0x3C000000, 0x3C400000))
    check.equal("fresh migrate fresh bits", entry["fresh"], 0xFFFFFFFF)
    check.equal("invalid migrate", bench.command(MIGRATE, 13, 0x3C800000, 0x3CC00000)[0], 0x08)

    # delete, invalidate and unknown commands
    check.equal("delete", bench.command(DELETE, 5)[0], 0)
    check.equal("deleted state", bench.entry(5)["state"], 0)
    check.equal("job on deleted", bench.job(good, 1)[0], 0x08)
    code, record = bench.command(INVALIDATE, 5)
    check.equal("invalidate deleted", code, 0)
    check.equal("fence kind", (record[1] >> 12) & 3, 2)
    check.equal("invalidate all", bench.command(INVALIDATE, 0, all_contexts=1)[0], 0)
    check.equal("invalidate active", bench.command(INVALIDATE, 9)[0], 0)
    check.equal("unknown opcode", bench.command(8, 9)[0], 0x07)
    check.equal("reset past contexts", bench.command(RESET, 256, config=1)[0], 0x02)
    check.equal("reserved entry bytes", bench.entry(9)["reserved"], [0] * 7)

    print(f"transaction model: {check.checks} checks, {check.failures} mismatches")
    print("TEST PASSED" if check.failures == 0 else "TEST FAILED")
    return 0 if check.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
