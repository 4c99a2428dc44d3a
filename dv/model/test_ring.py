#!/usr/bin/env python3
import argparse
import ctypes
import random
import sys

import model_build
from test_job import CTX_BASE, EPS, HEAD_BYTES, NORM_OFFSET, Bench, descriptor, reference_head, set_profile

RESET, DELETE, SUSPEND, RESUME, MIGRATE, INVALIDATE, ROLLBACK = 1, 2, 3, 4, 5, 6, 7
OK, BAD_DESC, BAD_CMD, CTX_INVALID, CTX_SUSPENDED, CTX_FAULTED = 0x00, 0x01, 0x07, 0x08, 0x09, 0x0A
ROLLBACK_RANGE, STATE_WRITE, TABLE_WRITE = 0x0D, 0x14, 0x16
DIM = 64
STRIDE = 0x240000
HEAD_STRIDE, TOKEN_STRIDE = 0x4000, 0x80
POSITIONS = 9
HASH_SEED, HASH_PRIME = 0xCBF29CE484222325, 0x100000001B3


def config(heads, new_areas=0, ring=0, head0=0, positions=0):
    return heads | new_areas << 9 | ring << 12 | head0 << 16 | positions << 24


def read_entry(bench, ctx):
    words = [bench.read32(CTX_BASE + 64 * ctx + 4 * i) for i in range(16)]
    ring = (words[6] >> 20) & 0xF
    cur, run = [], []
    for h in range(32):
        if ring == 0:
            cur.append((words[4] >> h) & 1)
            run.append(0)
        else:
            cur.append((words[4] >> 4 * h) & 0xF if h < 8 else (words[9 + (h - 8) // 8] >> 4 * ((h - 8) % 8)) & 0xF)
            run.append((words[12 + h // 8] >> 4 * (h % 8)) & 0xF)
    return {
        "words": words, "base": words[0] | words[1] << 32, "second": words[2] | words[3] << 32,
        "ring": ring, "cur": cur, "run": run, "fresh": words[5], "state": words[6] & 3,
        "heads": (words[6] >> 8) & 0x3F, "fault": words[6] >> 24, "tag": words[7], "commits": words[8],
    }


def area(entry, slot):
    if entry["ring"] == 0:
        return (entry["base"], entry["second"])[slot & 1]
    return entry["base"] + slot * (entry["second"] & 0xFFFFFFFF)


def read_head(bench, base, head):
    state = [bench.read32(base + HEAD_BYTES * head + 4 * i) for i in range(DIM * DIM)]
    norm = [bench.read32(base + NORM_OFFSET + 512 * head + 4 * i) for i in range(DIM)]
    return state, norm


class Ring:
    """A context with the state after every token of each head, newest last."""

    def __init__(self, bench, profile, ctx, heads, tensors):
        self.bench = bench
        self.profile = profile
        self.ctx = ctx
        self.heads = heads
        self.tensors = tensors
        self.history = {h: [] for h in range(heads)}
        self.tag = 0x100 * ctx

    def reset(self, base, ring, stride=STRIDE):
        self.history = {h: [] for h in range(self.heads)}
        self.tag += 1
        return self.bench.command(RESET, self.ctx, base, stride if ring else base + STRIDE,
                                  config(self.heads, 1, ring), self.tag)

    def job(self, tokens, head0=0, heads=None, expect=OK):
        bench = self.bench
        heads = self.heads - head0 if heads is None else heads
        q, k, v, g, o = (self.tensors + n * 0x40000 for n in range(5))
        for base, low, high in ((q, -2, 2), (k, -2, 2), (v, -1, 1), (g, -0.1, 0)):
            bench.fill_tensor(base, HEAD_STRIDE, TOKEN_STRIDE, heads, tokens, DIM, low, high)
        self.tag += 1
        desc = descriptor(self.ctx, 1, head0, heads, tokens, self.tag, q, k, v, g, o, HEAD_STRIDE, TOKEN_STRIDE)
        after = {}
        for head in range(head0, head0 + heads):
            past = self.history[head]
            state, norm = (list(past[-1][0]), list(past[-1][1])) if past else ([0] * DIM * DIM, [0] * DIM)
            after[head] = []
            for t in range(tokens):
                one = list(desc)
                one[1] = head0 | heads << 8 | 1 << 16
                for n in range(5):
                    base = desc[4 + 2 * n] + t * TOKEN_STRIDE
                    one[4 + 2 * n], one[5 + 2 * n] = base & 0xFFFFFFFF, base >> 32
                reference_head(bench, one, self.profile, 1, head, state, norm)
                after[head].append((list(state), list(norm)))
        code, record = bench.job(desc, 1)
        bench.check.equal(f"ctx {self.ctx} job {self.tag} code", code, expect)
        if code == OK:
            for head in after:
                self.history[head].extend(after[head])
        return code, desc

    def rollback(self, positions, head0=0, heads=None):
        heads = self.heads - head0 if heads is None else heads
        self.tag += 1
        code, record = self.bench.command(ROLLBACK, self.ctx, config=config(heads, 0, 0, head0, positions),
                                          tag=self.tag)
        if code == OK:
            for head in range(head0, head0 + heads):
                del self.history[head][len(self.history[head]) - positions:]
        return code, record

    def check(self, label):
        """cur and every area of the run hold the states the history names"""
        bench, check = self.bench, self.bench.check
        entry = read_entry(bench, self.ctx)
        areas = entry["ring"] or 2
        for head in range(self.heads):
            past = self.history[head]
            fresh = (entry["fresh"] >> head) & 1
            check.equal(f"{label} head {head} fresh", fresh, int(not past))
            if fresh:
                continue
            check.equal(f"{label} head {head} run within history", entry["run"][head] < len(past), True)
            for i in range(min(entry["run"][head] + 1, len(past))):
                slot = (entry["cur"][head] - i) % areas
                got = read_head(bench, area(entry, slot), head)
                check.equal(f"{label} head {head} position -{i} area {slot}", got == past[-1 - i], True)
        return entry


def test_entry_layout(bench):
    check = bench.check
    base = 0x60000000
    code, record = bench.command(RESET, 3, base, STRIDE, config(12, 1, 10), 0x31)
    check.equal("ring reset code", code, OK)
    check.equal("ring reset record", record[1], 1 << 12)
    entry = read_entry(bench, 3)
    check.equal("ring field", entry["ring"], 10)
    check.equal("ring base", entry["base"], base)
    check.equal("ring stride word", entry["second"], STRIDE)
    check.equal("ring cur and run words", entry["words"][4] | sum(entry["words"][9:16]), 0)
    check.equal("ring fresh", entry["fresh"], 0xFFFFFFFF)

    # an A/B reset writes the entry it always did
    code, _ = bench.command(RESET, 4, base, base + STRIDE, config(2, 1, 0), 0x41)
    entry = read_entry(bench, 4)
    check.equal("a/b reset code", code, OK)
    check.equal("a/b word 6", entry["words"][6], 1 | 2 << 8)
    check.equal("a/b words after 0x24", entry["words"][9:], [0] * 7)

    # RING and stride that are not allowed
    before = read_entry(bench, 3)["words"]
    refused = [
        ("ring 1", RESET, config(2, 1, 1), STRIDE, 0),
        ("ring 2", RESET, config(2, 1, 2), STRIDE, 0),
        ("ring 11", RESET, config(2, 1, 11), STRIDE, 0),
        ("ring 15", MIGRATE, config(2, 0, 15), STRIDE, 0),
        ("stride 0", RESET, config(2, 1, 4), 0, 0),
        ("stride below 4 KiB", MIGRATE, config(2, 0, 4), 0xFFF, 0),
        ("area b high", RESET, config(2, 1, 4), STRIDE, 1),
        ("area b high migrate", MIGRATE, config(2, 0, 4), STRIDE, 1),
    ]
    for label, opcode, cfg, stride, high in refused:
        cmd = [3, base, 0, stride, high, cfg, 0x77, opcode]
        code, record = model_build.run_cmd(bench.lib, cmd)
        check.equal(f"{label} code", code, BAD_CMD)
        check.equal(f"{label} record", record[1], BAD_CMD | 1 << 12)
    check.equal("refused commands leave the entry", read_entry(bench, 3)["words"], before)

    # a RING without NEW_AREAS is ignored
    code, _ = bench.command(RESET, 3, config=config(12, 0, 1), tag=0x32)
    check.equal("reset keeps the ring", (code, read_entry(bench, 3)["ring"]), (OK, 10))

    # an entry whose RING is 1, 2 or past 10 is refused by jobs, MIGRATE and ROLLBACK
    word6 = bench.read32(CTX_BASE + 64 * 3 + 0x18)
    for ring in (1, 2, 11):
        bench.lib.mel_model_mem_write32(CTX_BASE + 64 * 3 + 0x18, (word6 & ~0xF00000) | ring << 20)
        desc = descriptor(3, 1, 0, 1, 1, 0x33, *(0x70000000 + n * 0x10000 for n in range(5)), 0x1000, 0x80)
        check.equal(f"job on ring {ring}", bench.job(desc, 1)[0], CTX_INVALID)
        check.equal(f"rollback on ring {ring}", bench.command(ROLLBACK, 3, config=config(1, 0, 0, 0, 1))[0],
                    CTX_INVALID)
        check.equal(f"migrate on ring {ring}", bench.command(MIGRATE, 3, 0x61000000, STRIDE, config(1, 0, 4))[0],
                    CTX_INVALID)
        check.equal(f"entry kept on ring {ring}", bench.read32(CTX_BASE + 64 * 3 + 0x18) >> 20 & 0xF, ring)
        check.equal(f"suspend on ring {ring}", bench.command(SUSPEND, 3)[0], OK)
        check.equal(f"resume on ring {ring}", bench.command(RESUME, 3)[0], OK)
        check.equal(f"ring {ring} kept by suspend and resume", read_entry(bench, 3)["ring"], ring)
    check.equal("delete of a bad ring", bench.command(DELETE, 3)[0], OK)
    check.equal("reset of a bad ring", bench.command(RESET, 3, 0x60000000, STRIDE, config(12, 1, 10), 0x34)[0], OK)
    check.equal("ring after the reset", read_entry(bench, 3)["ring"], 10)


def test_jobs_and_rollback(bench, profile):
    check = bench.check
    for ctx, areas in ((10, 3), (11, 4), (12, 10)):
        ring = Ring(bench, profile, ctx, 2, 0x50000000 + ctx * 0x400000)
        check.equal(f"ring {areas} reset", ring.reset(0x100000000 + ctx * 0x10000000, areas)[0], OK)
        ring.check(f"ring {areas} after reset")

        # a FRESH head's first job of 1 token leaves no position behind it
        ring.job(1)
        entry = ring.check(f"ring {areas} first job")
        check.equal(f"ring {areas} first job cur", entry["cur"][:2], [1, 1])
        check.equal(f"ring {areas} first job run", entry["run"][:2], [0, 0])
        code, record = ring.rollback(1)
        check.equal(f"ring {areas} rollback of a fresh run", code, ROLLBACK_RANGE)
        check.equal(f"ring {areas} refused rollback record", record[1], ROLLBACK_RANGE | 1 << 12)
        entry = read_entry(bench, ctx)
        check.equal(f"ring {areas} refused rollback state", (entry["state"], entry["fault"]), (3, ROLLBACK_RANGE))
        check.equal(f"ring {areas} refused rollback cur", entry["cur"][:2], [1, 1])
        ring.job(1, expect=CTX_FAULTED)
        check.equal(f"ring {areas} resume", bench.command(RESUME, ctx)[0], OK)

        # jobs of 1 to 9 tokens, each followed by every rollback the run allows
        for tokens in range(1, 10):
            before = read_entry(bench, ctx)
            ring.job(tokens)
            entry = ring.check(f"ring {areas} job of {tokens}")
            writes = min(tokens, areas - 1)
            check.equal(f"ring {areas} job of {tokens} cur", entry["cur"][0], (before["cur"][0] + writes) % areas)
            expected_run = min(before["run"][0] + tokens, areas - 2) if tokens <= areas - 2 else areas - 2
            check.equal(f"ring {areas} job of {tokens} run", entry["run"][0], expected_run)
            if tokens % 3 == 0 and entry["run"][0] > 0:
                positions = 1 + tokens % entry["run"][0]
                check.equal(f"ring {areas} rollback {positions}", ring.rollback(positions)[0], OK)
                ring.check(f"ring {areas} after rollback {positions}")
        ring.job(areas - 1)
        positions = read_entry(bench, ctx)["run"][0]
        code, _ = ring.rollback(positions + 1)
        check.equal(f"ring {areas} rollback past the run", code, ROLLBACK_RANGE)
        check.equal(f"ring {areas} resume after range", bench.command(RESUME, ctx)[0], OK)
        code, _ = ring.rollback(positions)
        check.equal(f"ring {areas} rollback of the whole run", code, OK)
        ring.check(f"ring {areas} after the whole run")

    # a 3-token first job keeps the states after tokens 1 and 2
    ring = Ring(bench, profile, 13, 1, 0x58000000)
    ring.reset(0x200000000, 4)
    ring.job(3)
    entry = ring.check("three-token first job")
    check.equal("three-token first job run", entry["run"][0], 2)
    check.equal("rollback 2 after a first job", ring.rollback(2)[0], OK)
    ring.check("rollback 2 after a first job")
    check.equal("rollback 2 lands on token 1", len(ring.history[0]), 1)

    # part of the heads, and the checks on the head range
    ring = Ring(bench, profile, 14, 3, 0x5C000000)
    ring.reset(0x280000000, 5)
    ring.job(2)
    ring.job(2, head0=1, heads=2)
    ring.check("partial heads")
    check.equal("rollback of heads 1 and 2", ring.rollback(2, head0=1, heads=2)[0], OK)
    ring.check("rollback of heads 1 and 2")
    before = read_entry(bench, 14)
    for label, cfg in (("no heads", config(0, 0, 0, 0, 1)), ("past the head count", config(2, 0, 0, 2, 1)),
                       ("zero positions", config(1, 0, 0, 0, 0)), ("nine positions", config(1, 0, 0, 0, 9))):
        code, _ = bench.command(ROLLBACK, 14, config=cfg, tag=0x99)
        after = read_entry(bench, 14)
        check.equal(f"rollback {label}", code, ROLLBACK_RANGE)
        check.equal(f"rollback {label} areas kept", (after["cur"], after["run"], after["tag"]),
                    (before["cur"], before["run"], before["tag"]))
        check.equal(f"rollback {label} faulted", after["state"], 3)
        check.equal(f"rollback {label} refused while faulted", bench.command(ROLLBACK, 14, config=config(1, 0, 0, 0, 1))[0],
                    CTX_FAULTED)
        check.equal(f"rollback {label} resume", bench.command(RESUME, 14)[0], OK)

    # a context that is not ACTIVE is refused without a write
    check.equal("suspend for rollback", bench.command(SUSPEND, 14)[0], OK)
    before = read_entry(bench, 14)["words"]
    check.equal("rollback of a suspended context", bench.command(ROLLBACK, 14, config=config(1, 0, 0, 0, 1))[0],
                CTX_SUSPENDED)
    check.equal("suspended entry kept", read_entry(bench, 14)["words"], before)
    check.equal("resume for rollback", bench.command(RESUME, 14)[0], OK)
    check.equal("delete for rollback", bench.command(DELETE, 14)[0], OK)
    check.equal("rollback of a deleted context", bench.command(ROLLBACK, 14, config=config(1, 0, 0, 0, 1))[0],
                CTX_INVALID)

    # an A/B context has no run
    check.equal("rollback of an a/b context", bench.command(ROLLBACK, 4, config=config(1, 0, 0, 0, 1))[0],
                ROLLBACK_RANGE)
    check.equal("a/b context faulted", read_entry(bench, 4)["state"], 3)


def test_write_ahead(bench, profile):
    check, lib = bench.check, bench.lib
    entry_lo = CTX_BASE + 64 * 20

    def prepared(tag):
        ring = Ring(bench, profile, 20, 1, 0x5E000000)
        ring.tag = tag
        ring.reset(0x300000000, 10)
        ring.job(9)
        entry = ring.check("write-ahead start")
        check.equal("write-ahead start run", entry["run"][0], 8)
        return ring

    # the write-ahead a job would issue
    ring = prepared(0x1000)
    desc = descriptor(20, 1, 0, 1, 3, 0, *(0x5E000000 + n * 0x40000 for n in range(5)), HEAD_STRIDE, TOKEN_STRIDE)
    needed, words = model_build.job_ahead(lib, desc, 0)
    check.equal("write-ahead needed", needed, 1)
    check.equal("write-ahead run word", words[12] & 0xF, 10 - 1 - 3)
    check.equal("write-ahead keeps the rest", words[:12], read_entry(bench, 20)["words"][:12])
    desc[1] = 1 << 8 | 1 << 16
    check.equal("one token after a full run needs none", model_build.job_ahead(lib, desc, 0)[0], 0)
    desc[1] = 1 << 8 | 2 << 16
    check.equal("two tokens after a full run need one", model_build.job_ahead(lib, desc, 0)[0], 1)

    # SLVERR on the write-ahead: no state written, entry kept, context faulted
    before = read_entry(bench, 20)
    snapshot = [read_head(bench, area(before, s), 0) for s in range(10)]
    lib.mel_model_inject_entry_write_error(entry_lo, entry_lo + 64, 2, 0, 1)
    code, _ = ring.job(4, expect=TABLE_WRITE)
    lib.mel_model_clear_errors()
    check.equal("failed write-ahead entry", read_entry(bench, 20)["words"], before["words"])
    check.equal("failed write-ahead fault bit", lib.mel_model_context_state(20), 3)
    check.equal("failed write-ahead areas", [read_head(bench, area(before, s), 0) for s in range(10)], snapshot)
    ring.job(1, expect=CTX_FAULTED)
    check.equal("resume after failed write-ahead", bench.command(RESUME, 20)[0], OK)
    ring.check("after failed write-ahead")

    # write-ahead OKAY, commit SLVERR: the shortened run stays, rollbacks follow it
    lib.mel_model_inject_entry_write_error_after(entry_lo, entry_lo + 64, 2, 0, 1, 1)
    ring.job(9, expect=TABLE_WRITE)
    lib.mel_model_clear_errors()
    entry = read_entry(bench, 20)
    check.equal("failed commit keeps the shortened run", (entry["cur"][0], entry["run"][0]),
                (before["cur"][0], 0))
    check.equal("resume after failed commit", bench.command(RESUME, 20)[0], OK)
    check.equal("rollback 1 after failed commit", ring.rollback(1)[0], ROLLBACK_RANGE)
    check.equal("resume after refused rollback", bench.command(RESUME, 20)[0], OK)
    ring.check("after failed commit")

    # write-ahead OKAY, then a snapshot write fails: the FAULTED entry keeps the shortened run
    ring = prepared(0x2000)
    entry = read_entry(bench, 20)
    snapshot_area = area(entry, (entry["cur"][0] + 2) % 10)
    lib.mel_model_inject_write_error(snapshot_area + 0x100, snapshot_area + 0x140, 2)
    ring.job(5, expect=STATE_WRITE)
    lib.mel_model_clear_errors()
    after = read_entry(bench, 20)
    check.equal("failed snapshot state", (after["state"], after["fault"]), (3, STATE_WRITE))
    check.equal("failed snapshot keeps the shortened run", (after["cur"][0], after["run"][0]),
                (entry["cur"][0], 10 - 1 - 5))
    check.equal("resume after failed snapshot", bench.command(RESUME, 20)[0], OK)
    check.equal("rollback 4 after failed snapshot", ring.rollback(4)[0], OK)
    ring.check("rollback 4 after failed snapshot")

    # a job that needs no write-ahead writes the entry once
    ring = prepared(0x3000)
    ring.rollback(7)
    desc = descriptor(20, 1, 0, 1, 8, 0, *(0x5E000000 + n * 0x40000 for n in range(5)), HEAD_STRIDE, TOKEN_STRIDE)
    check.equal("run 1 with 8 tokens needs none", model_build.job_ahead(lib, desc, 0)[0], 0)
    lib.mel_model_inject_entry_write_error(entry_lo, entry_lo + 64, 2, 0, 1)
    ring.job(8, expect=TABLE_WRITE)
    lib.mel_model_clear_errors()
    check.equal("resume after the lone commit", bench.command(RESUME, 20)[0], OK)

    # an applied write-ahead, as after an abort
    ring = prepared(0x4000)
    desc[1] = 1 << 8 | 9 << 16
    check.equal("applied write-ahead", model_build.job_ahead(lib, desc, 1)[0], 1)
    check.equal("applied write-ahead run", read_entry(bench, 20)["run"][0], 0)
    check.equal("rollback after the applied write-ahead", ring.rollback(1)[0], ROLLBACK_RANGE)

    # a refused ROLLBACK whose FAULTED write fails
    check.equal("resume after the refused rollback", bench.command(RESUME, 20)[0], OK)
    before = read_entry(bench, 20)
    lib.mel_model_inject_entry_write_error(entry_lo, entry_lo + 64, 2, 0, 1)
    check.equal("refused rollback with a failed write", ring.rollback(1)[0], TABLE_WRITE)
    lib.mel_model_clear_errors()
    check.equal("refused rollback with a failed write, entry", read_entry(bench, 20)["words"], before["words"])
    check.equal("refused rollback with a failed write, fault bit", lib.mel_model_context_state(20), 3)
    check.equal("resume after the failed refusal", bench.command(RESUME, 20)[0], OK)
    check.equal("refusal after the failed one", ring.rollback(1)[0], ROLLBACK_RANGE)


def test_migrate(bench, profile):
    check = bench.check
    ring = Ring(bench, profile, 30, 2, 0x62000000)
    ring.reset(0x400000000, 10)
    ring.job(9)
    ring.job(2, head0=1, heads=1)
    entry = ring.check("migrate source")
    check.equal("migrate source run", entry["run"][:2], [8, 8])

    # ring of 10 to ring of 10 keeps the whole run
    code, _ = bench.command(MIGRATE, 30, 0x500000000, STRIDE, config(2, 0, 10), 0x301)
    check.equal("migrate to 10 code", code, OK)
    entry = ring.check("migrate to 10")
    check.equal("migrate to 10 fields", (entry["base"], entry["ring"], entry["cur"][:2], entry["run"][:2]),
                (0x500000000, 10, [0, 0], [8, 8]))
    check.equal("rollback 8 after migrate", ring.rollback(8, head0=1, heads=1)[0], OK)
    ring.check("rollback 8 after migrate")

    # to a ring of 4, then to an A/B pair and back to a ring of 3
    code, _ = bench.command(MIGRATE, 30, 0x600000000, STRIDE, config(2, 0, 4), 0x302)
    entry = ring.check("migrate to 4")
    check.equal("migrate to 4 runs", (code, entry["run"][:2]), (OK, [2, 0]))
    check.equal("rollback 3 after migrate to 4", ring.rollback(3, heads=1)[0], ROLLBACK_RANGE)
    check.equal("resume after migrate to 4", bench.command(RESUME, 30)[0], OK)
    check.equal("rollback 2 after migrate to 4", ring.rollback(2, heads=1)[0], OK)
    ring.check("rollback 2 after migrate to 4")
    ring.job(3)
    code, _ = bench.command(MIGRATE, 30, 0x700000000, 0x700000000 + STRIDE, config(2, 0, 0), 0x303)
    entry = ring.check("migrate to a/b")
    check.equal("migrate to a/b entry", (code, entry["ring"], entry["words"][4], entry["words"][9:]),
                (OK, 0, 0, [0] * 7))
    ring.job(1)
    code, _ = bench.command(MIGRATE, 30, 0x800000000, STRIDE, config(2, 0, 3), 0x304)
    entry = ring.check("migrate to 3")
    check.equal("migrate from a/b keeps no run", (code, entry["run"][:2]), (OK, [0, 0]))

    # a copy error on a run area leaves the context where it was
    ring.job(2)
    before = read_entry(bench, 30)
    run_area = area(before, (before["cur"][0] - 1) % 3)
    bench.lib.mel_model_inject_read_error(run_area + 0x40, run_area + 0x80, 2)
    code, _ = bench.command(MIGRATE, 30, 0x900000000, STRIDE, config(2, 0, 10), 0x305)
    bench.lib.mel_model_clear_errors()
    check.equal("migrate copy error", code, 0x12)
    check.equal("migrate copy error entry", read_entry(bench, 30)["words"], before["words"])
    ring.check("after the copy error")


def take_image(lib):
    ctx, tag, code = ctypes.c_int(), ctypes.c_uint32(), ctypes.c_int()
    words = (ctypes.c_uint32 * 16)()
    state = (ctypes.c_uint64 * (32 * POSITIONS))()
    norm = (ctypes.c_uint64 * (32 * POSITIONS))()
    if not lib.mel_model_ring_image_take(ctypes.byref(ctx), ctypes.byref(tag), ctypes.byref(code), words,
                                         state, norm):
        return None
    return {"ctx": ctx.value, "tag": tag.value, "code": code.value, "words": list(words),
            "state": list(state), "norm": list(norm)}


def word_hash(words):
    value = HASH_SEED
    for word in words:
        value = ((value ^ word) * HASH_PRIME) & 0xFFFFFFFFFFFFFFFF
    return value


def check_image(bench, label, ctx, tag, code):
    """the image names the entry in memory and hashes exactly the areas of each run"""
    check = bench.check
    image = take_image(bench.lib)
    check.equal(f"{label} image taken", image is not None, True)
    if image is None:
        return
    entry = read_entry(bench, ctx)
    check.equal(f"{label} image step", (image["ctx"], image["tag"], image["code"]), (ctx, tag, code))
    check.equal(f"{label} image entry", image["words"], entry["words"])
    want_state, want_norm = [0] * (32 * POSITIONS), [0] * (32 * POSITIONS)
    for head in range(entry["heads"]):
        if (entry["fresh"] >> head) & 1:
            continue
        for back in range(entry["run"][head] + 1):
            state, norm = read_head(bench, area(entry, (entry["cur"][head] - back) % entry["ring"]), head)
            want_state[head * POSITIONS + back] = word_hash(state)
            want_norm[head * POSITIONS + back] = word_hash(norm)
    check.equal(f"{label} image state hashes", image["state"], want_state)
    check.equal(f"{label} image z hashes", image["norm"], want_norm)


def test_images(bench, profile):
    check, lib = bench.check, bench.lib
    lib.mel_model_ring_images(1)
    ring = Ring(bench, profile, 50, 2, 0x66000000)
    ring.reset(0xC00000000, 4)
    check_image(bench, "reset", 50, ring.tag, OK)
    ring.job(3)
    check_image(bench, "first job", 50, ring.tag, OK)
    ring.job(2, head0=1, heads=1)
    check_image(bench, "job of head 1", 50, ring.tag, OK)
    ring.rollback(1, head0=1, heads=1)
    check_image(bench, "rollback", 50, ring.tag, OK)
    ring.rollback(4)
    check_image(bench, "refused rollback", 50, ring.tag, ROLLBACK_RANGE)
    check.equal("resume for images", bench.command(RESUME, 50, tag=0x501)[0], OK)
    check_image(bench, "resume", 50, 0x501, OK)

    # the write-ahead is not the last entry of its step
    ring.job(2)
    check_image(bench, "job after a write-ahead", 50, ring.tag, OK)
    check.equal("one image a step", take_image(lib), None)

    # a refused entry write leaves no image, nor does a step that writes nothing
    lib.mel_model_inject_entry_write_error(CTX_BASE + 64 * 50, CTX_BASE + 64 * 51, 2, 0, 1)
    ring.job(1, expect=TABLE_WRITE)
    lib.mel_model_clear_errors()
    check.equal("failed entry write", take_image(lib), None)
    check.equal("resume after the entry write", bench.command(RESUME, 50, tag=0x505)[0], OK)
    check_image(bench, "resume after the entry write", 50, 0x505, OK)
    bench.command(INVALIDATE, 50, tag=0x502)
    check.equal("invalidate", take_image(lib), None)

    # an A/B context and a switched-off log give none
    bench.command(MIGRATE, 50, 0xD00000000, 0xD00000000 + STRIDE, config(2, 0, 0), 0x503)
    check.equal("a/b migrate", take_image(lib), None)
    bench.command(MIGRATE, 50, 0xE00000000, STRIDE, config(2, 0, 3), 0x504)
    check_image(bench, "migrate to 3", 50, 0x504, OK)
    lib.mel_model_ring_images(0)
    ring.job(1)
    check.equal("images off", take_image(lib), None)


def test_descriptors(bench):
    check, lib = bench.check, bench.lib
    bench.command(RESET, 40, 0xA00000000, STRIDE, config(1, 1, 4), 0x400)
    good = [40, config(1, 0, 0, 0, 1), 0x401, ROLLBACK] + [0] * 12
    for word, bit in ((0, 16), (0, 31), (1, 6), (1, 10), (1, 21), (1, 28), (3, 4), (3, 9), (3, 31),
                      (4, 0), (4, 11), (6, 5), (8, 0), (11, 17), (15, 31)):
        desc = list(good)
        desc[word] |= 1 << bit
        code, record = model_build.run_cmd_desc(lib, desc, 2, 5)
        check.equal(f"descriptor word {word} bit {bit}", code, BAD_DESC)
        check.equal(f"descriptor word {word} bit {bit} record", record,
                    [0x401, BAD_DESC | 1 << 12 | 2 << 10 | 5 << 16, 40, 0])
    for opcode in range(8, 16):
        desc = list(good)
        desc[3] = opcode
        code, record = model_build.run_cmd_desc(lib, desc, 1, 7)
        expected = BAD_DESC if opcode == 15 else BAD_CMD
        check.equal(f"descriptor opcode {opcode}", (code, record[1]),
                    (expected, expected | 1 << 12 | 1 << 10 | 7 << 16))
    check.equal("refused descriptors change nothing", read_entry(bench, 40)["state"], 1)

    # a RESET descriptor with a ring and an INVALIDATE with ALL
    desc = [41, config(3, 1, 6), 0x402, RESET, 0xB00000000 & 0xFFFFFFFF, 0xB, STRIDE, 0] + [0] * 8
    code, record = model_build.run_cmd_desc(lib, desc, 3, 4095)
    entry = read_entry(bench, 41)
    check.equal("reset descriptor", (code, record), (OK, [0x402, 1 << 12 | 3 << 10 | 4095 << 16, 41, 0]))
    check.equal("reset descriptor entry", (entry["ring"], entry["base"], entry["second"], entry["heads"]),
                (6, 0xB00000000, STRIDE, 3))
    desc = [0, 0, 0x403, INVALIDATE | 1 << 8] + [0] * 12
    code, record = model_build.run_cmd_desc(lib, desc, 0, 1)
    check.equal("invalidate descriptor", (code, record[1]), (OK, 2 << 12 | 1 << 16))
    desc = [40, config(1, 0, 0, 0, 1), 0x404, ROLLBACK] + [0] * 12
    code, record = model_build.run_cmd_desc(lib, desc, 0, 2)
    check.equal("rollback descriptor on a fresh head", code, ROLLBACK_RANGE)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lib = model_build.load_library()
    bench = Bench(lib, random.Random(args.seed))
    profile = set_profile(bench, 1, 1, 0x08 | 0x20 | 0x40, EPS)
    test_entry_layout(bench)
    test_jobs_and_rollback(bench, profile)
    test_write_ahead(bench, profile)
    test_migrate(bench, profile)
    test_descriptors(bench)
    test_images(bench, profile)
    check = bench.check
    print(f"ring model: {check.checks} checks, {check.failures} mismatches")
    print("TEST PASSED" if check.failures == 0 else "TEST FAILED")
    return 0 if check.failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
