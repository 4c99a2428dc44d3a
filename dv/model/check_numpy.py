#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import model_build
from test_fp8 import E4M3

CTX_BASE = 0x1000000
AREA_A = 0x2000000
AREA_B = 0x2400000
TENSOR_BASE = 0x4000000
SCALE_BASE = 0x6000000
TOKENS = 2048
REQUIRED = 0.999
EPS = np.float32(1e-3)
FP8_IN = 1 << 8
FP8_OUT = 1 << 9

# (label, dimension, gating code, normalize, round toward zero, e4m3 bits)
CONFIGS = [
    ("d64 vector decay normalized", 64, 2, 1, 0, 0),
    ("d64 scalar decay unnormalized", 64, 1, 0, 0, 0),
    ("d128 vector decay normalized toward zero", 128, 2, 1, 1, 0),
    ("d64 vector decay normalized, e4m3 inputs", 64, 2, 1, 0, FP8_IN),
    ("d64 scalar decay unnormalized, e4m3 output", 64, 1, 0, 0, FP8_OUT),
    ("d128 vector decay normalized toward zero, e4m3 both", 128, 2, 1, 1, FP8_IN | FP8_OUT),
]


def to_bf16(values):
    bits = np.asarray(values, dtype=np.float32).view(np.uint32).astype(np.uint64)
    return ((bits + 0x7FFF + ((bits >> 16) & 1)) >> 16).astype(np.uint16)


def widen(patterns):
    return (patterns.astype(np.uint32) << 16).view(np.float32).astype(np.float64)


def decay_inputs(rng, shape):
    # resample until exp of the widened value lies in [0.9, 1)
    g = to_bf16(np.log(rng.uniform(0.9, 1.0, size=shape)))
    a = np.exp(widen(g))
    bad = (a < 0.9) | (a >= 1.0)
    while bad.any():
        g[bad] = to_bf16(np.log(rng.uniform(0.9, 1.0, size=int(bad.sum()))))
        a = np.exp(widen(g))
        bad = (a < 0.9) | (a >= 1.0)
    return g


def quantize(values):
    # a row scale of the largest magnitude over 448, as an fp8 projection would give
    scale = (np.abs(values).max(axis=1) / 448.0).astype(np.float32)
    patterns = (values / scale.astype(np.float64)[:, None]).astype(E4M3).view(np.uint8)
    return patterns, scale


def dequantize(patterns, scale):
    return patterns.view(E4M3).astype(np.float64) * scale.astype(np.float64)[:, None]


def e4m3_ulp(reference, row_scale):
    magnitude = np.maximum(np.abs(reference) / row_scale[:, None], 2.0 ** -6)
    _, exponent = np.frexp(magnitude)
    return np.ldexp(row_scale[:, None], exponent - 4)


def elu_plus_one(x):
    return np.where(x > 0, x + 1.0, np.exp(np.minimum(x, 0.0)))


def write_block(lib, base, patterns, row_stride):
    for row, values in enumerate(patterns):
        data = values.astype("<u2").tobytes()
        address = base + row * row_stride
        for offset in range(0, len(data), 4):
            lib.mel_model_mem_write32(address + offset, int.from_bytes(data[offset:offset + 4], "little"))


def write_bytes(lib, base, data):
    data = np.ascontiguousarray(data, dtype=np.uint8).tobytes()
    for offset in range(0, len(data), 4):
        lib.mel_model_mem_write32(base + offset, int.from_bytes(data[offset:offset + 4], "little"))


def read_bytes(lib, base, count):
    words = [lib.mel_model_mem_read32(base + offset) for offset in range(0, count, 4)]
    return np.frombuffer(np.array(words, dtype="<u4").tobytes(), dtype=np.uint8)


def read_block(lib, base, rows, dim, row_stride):
    out = np.empty((rows, dim), dtype=np.uint16)
    for row in range(rows):
        words = [lib.mel_model_mem_read32(base + row * row_stride + 4 * n) for n in range(dim // 2)]
        out[row] = np.frombuffer(np.array(words, dtype="<u4").tobytes(), dtype="<u2")
    return out


def run_model(lib, dim, gating, normalize, round_tz, e4m3, q, k, v, g):
    row_stride = 2 * dim
    bases = [TENSOR_BASE + n * 0x400000 for n in range(5)]
    scale_bases = [SCALE_BASE + n * 0x10000 for n in range(4)]
    lib.mel_model_reset()
    lib.mel_model_set_ctx_table_base(CTX_BASE)
    param = (1 if dim == 128 else 0) | 2 << 2 | gating << 4 | normalize << 6 | round_tz << 7 | e4m3
    lib.mel_model_profile_set(0, 1, param, int(np.array([EPS]).view(np.uint32)[0]))

    # fresh context of one head
    _, record = model_build.run_cmd(lib, [0, AREA_A, 0, AREA_B, 0, 1 | (dim == 128) << 8 | 1 << 9, 0, 1])
    if record[1] & 0xFF:
        raise RuntimeError(f"context reset failed with code {record[1] & 0xFF:#x}")

    if e4m3 & FP8_IN:
        for base, scale_base, (patterns, scale) in zip(bases, scale_bases, (q, k, v)):
            write_bytes(lib, base, patterns)
            write_bytes(lib, scale_base, scale.view(np.uint8))
    else:
        write_block(lib, bases[0], q, row_stride)
        write_block(lib, bases[1], k, row_stride)
        write_block(lib, bases[2], v, row_stride)
    if gating == 2:
        write_block(lib, bases[3], g, row_stride)
    else:
        write_block(lib, bases[3], g.reshape(1, -1), 0)

    desc = [0, 1 << 8 | TOKENS << 16, 1, 0]
    for base in bases:
        desc += [base & 0xFFFFFFFF, base >> 32]
    desc += [0x400000, row_stride]
    if not e4m3:
        code, _ = model_build.run_job(lib, desc, 1)
    else:
        # one head, so the e4m3 rows are packed at d bytes
        desc[3] = 1 << 4
        ext = [0, 0, 0, 15]
        for base in scale_bases:
            ext += [base & 0xFFFFFFFF, base >> 32]
        ext += [0x400000, dim, 0, 0]
        code, _ = model_build.run_job_ext(lib, desc, ext, 1)
    if code:
        raise RuntimeError(f"job failed with code {code:#x}")
    if not e4m3 & FP8_OUT:
        return widen(read_block(lib, bases[4], TOKENS, dim, row_stride)), None
    patterns = read_bytes(lib, bases[4], TOKENS * dim).reshape(TOKENS, dim)
    row_scale = read_bytes(lib, scale_bases[3], 4 * TOKENS).view("<u4").view(np.float32)
    row_scale = row_scale.astype(np.float64)
    return dequantize(patterns, row_scale), row_scale


def run_float64(dim, gating, normalize, q, k, v, g):
    phi_q = elu_plus_one(q)
    phi_k = elu_plus_one(k)
    values = v
    decay = np.exp(widen(g))
    if gating == 1:
        decay = np.repeat(decay.reshape(-1, 1), dim, axis=1)
    state = np.zeros((dim, dim))
    norm = np.zeros(dim)
    out = np.empty((TOKENS, dim))
    eps = float(EPS)
    for t in range(TOKENS):
        state = decay[t][:, None] * state + np.outer(phi_k[t], values[t])
        norm = decay[t] * norm + phi_k[t]
        readout = phi_q[t] @ state
        if normalize:
            denominator = max(phi_q[t] @ norm + eps, eps)
            readout = readout / denominator
        out[t] = readout
    return out


def bf16_ulp(reference):
    magnitude = np.maximum(np.abs(reference), 2.0 ** -126)
    _, exponent = np.frexp(magnitude)
    return np.ldexp(1.0, exponent - 8)


def check_config(lib, rng, label, dim, gating, normalize, round_tz, e4m3):
    draws = [rng.uniform(low, high, size=(TOKENS, dim)) for low, high in ((-2, 2), (-2, 2), (-1, 1))]
    if e4m3 & FP8_IN:
        inputs = [quantize(values) for values in draws]
        exact = [dequantize(*pair) for pair in inputs]
    else:
        inputs = [to_bf16(values) for values in draws]
        exact = [widen(patterns) for patterns in inputs]
    g = decay_inputs(rng, (TOKENS, dim) if gating == 2 else (TOKENS,))

    model, row_scale = run_model(lib, dim, gating, normalize, round_tz, e4m3, *inputs, g)
    reference = run_float64(dim, gating, normalize, *exact, g)
    if row_scale is None:
        unit = "BF16"
        error = np.abs(model - reference) / bf16_ulp(reference)
    else:
        unit = "E4M3"
        error = np.abs(model - reference) / e4m3_ulp(reference, row_scale)
    misses = np.argwhere(~(error <= 1.0))
    for token, element in misses:
        print(f"  miss {label}: token {token} element {element} "
              f"model {model[token, element]:.9g} float64 {reference[token, element]:.9g}")
    within = 1.0 - len(misses) / error.size
    print(f"{label}: {within * 100:.3f}% within 1 {unit} ulp, {len(misses)} misses, "
          f"largest error {np.nanmax(error):.3f} ulp")
    return within >= REQUIRED


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lib = model_build.load_library()
    passed = True
    for config in CONFIGS:
        passed &= check_config(lib, rng, *config)
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
