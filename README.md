# Melonite-SSM

Melonite-SSM is a linear-attention recurrent engine for large-language-model
inference. It runs the recurrence `S = diag(a) S + phi(k) v^T`,
`z = a * z + phi(k)`, `o = phi(q)^T S / (phi(q)^T z + eps)` for many heads on
one 16-by-16 array of FP32 cells. Head states of up to 4,096 contexts live in
device memory behind one 512-bit AXI4 manager port, and every job's new state
is written to the context's other area before a per-head select flips, so an
error, an abort or a reset never exposes a half-written state.

```
                AXI4-Lite                                   irq[3:0]
                    |                                          ^
              +-----v------+   profiles   +----------+         |
              |  mel_csr   |------------->| mel_prof |         |
              | rings, WRR |              +----+-----+         |
              +-----+------+                   | buffers       |
      descriptors   | job entries              v               |
              +-----v------+  pins   +---------+--+     +------+-----+
              | mel_sched  |<------->|  mel_ctx   |     |  mel_err   |
              | job table, |         | cache, A/B |     | records,   |
              | pages,     |         +-----+------+     | watchdog   |
              | passes     |               |            +------+-----+
              +--+------+--+               |                   |
        fills    |      | passes           |                   |
     +-----------v+   +-v---------+   +----v-----+   +---------v---+
     |  mel_sbuf  |<->| mel_array |-->| mel_norm |   |   mel_wr    |
     | 8 pages x  |   | 16x16 FP32|   | z, 1/den,|   | AW/W/B, per-|
     | 16 banks   |   +-----^-----+   | BF16 out |   | job B count |
     +-----^------+         |         +----+-----+   +------^------+
           |          +-----+-----+        |                |
           |          | mel_fmap  |        +--------------->|
           |          | BF16, maps|                         |
           |          +-----^-----+                         |
     +-----+----------------+------+                        |
     |           mel_rd            |                        |
     | AR/R, 32 bursts, routing    |                        |
     +--------------^--------------+                        |
                    |        AXI4 manager, 512 bits         |
                    +---------------------------------------+
```

## Features

- 16-by-16 FP32 array at one tile per cycle, FP32 multiply, add and fused
  multiply-add with round to nearest even and subnormals flushed, a wavefront
  hold between passes of one page, and passes of d = 64 and d = 128 heads back
  to back.
- Heads of dimension 64 or 128, up to 32 heads per context, 4,096 contexts,
  8 resident state pages, 16 jobs in flight (test builds: 4 to 16 pages, 256
  contexts, 4 and 32 jobs).
- Identity, ReLU, ELU+1 and a loadable 64-segment quadratic feature map, no,
  scalar or per-dimension gating through a table exponential, optional
  normalization with epsilon, BF16 outputs rounded to nearest even or toward
  zero.
- Four submission and four completion rings with weighted round-robin,
  completion credits taken at fetch, records in retirement order, one
  coalesced interrupt per completion ring.
- Eight double-banked profile slots with versions, reference counts and a
  hitless commit that supersedes a pending commit instead of refusing it.
- A 64-entry context cache with write-through, per-head A/B select and FRESH
  bits, a per-context fault bit, and the context commands RESET, DELETE,
  SUSPEND, RESUME, MIGRATE and INVALIDATE.
- Migration through its own two-half copy buffer, with at least one burst in
  every eight on each AXI channel while a copy waits and can be issued, so
  contexts move to new areas during a full prefill load without holding
  token inputs.
- Per-job error codes for every AXI error case, a response watchdog, and
  in-order admission so a command never overtakes an older job.

The behaviour at the ports, the registers and the memory layouts are specified
in [doc/interface.rst](doc/interface.rst). The units are described in
[doc/design.rst](doc/design.rst), the consistency protocol and its models in
[doc/protocol.rst](doc/protocol.rst), the design review in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/testplan.rst](doc/testplan.rst). Software sees the registers through
[sw/mel_regs.h](sw/mel_regs.h).

## Using it

`make test` runs the unit and top-level tests. CI runs `.ci/run`, which calls
`make lint`, `make elab`, `make mutants`, `make formal`, `make coverage-ci`
(line and branch coverage of every unit test and ten top-level tests) and
then `make test`. Other targets are `make targets` (the performance
measurements, about ten minutes), `make model` (the protocol models),
`make formal-deep` (the longer bounded proofs), `make
coverage` (every test, over an hour), `make synth`,
`make synth-unit TOP=module`, `make pnr` and `make gates`. The tools behind
each target, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Layout

Each unit is synthesized, placed and routed on its own on the ASAP7 platform
of OpenROAD-flow-scripts at 333 MHz, and timed after extraction at the slow
(WC) and fast (BC) corners. One configuration
([syn/pnr/config.mk](syn/pnr/config.mk)) and one constraint file
([syn/pnr/constraint.sdc](syn/pnr/constraint.sdc)) serve every unit. `make pnr`
lays out the units of `PNR_UNITS` in turn, and `make pnr UNIT=mel_fp_fma` lays
out one, in `build/pnr/<unit>/`. A unit fails on a missing report, an
unrouted net, a router DRC violation or negative setup or hold slack at either
corner ([syn/pnr/check_reports.py](syn/pnr/check_reports.py)), and when its
routed netlist is not proved equal to its RTL.

A block past 40,000 cells is laid out at a reduced size or by its parts:

| Block | Laid out as |
|---|---|
| mel_array | [mel_array_slice](syn/pnr/mel_array_slice.sv): two cells of one column and that column's readout tree, with the other rows' products at ports; mel_array_cell and mel_array_tree alone |
| mel_norm | [mel_norm_slice](syn/pnr/mel_norm_slice.sv): two z-update lanes and the whole denominator path; mel_norm_recip alone |
| mel_fmap | mel_fmap_lane (one of 16 lanes) and mel_fmap_fetch, at full size |
| mel_sched | mel_sched_jobs at 256 contexts and 4 jobs, mel_sched_pages at full size, and mel_sched at 256 contexts and 4 jobs ([mel_c256_j4.f](syn/pnr/mel_c256_j4.f)) |
| mel_ctx | 256 contexts and 4 jobs ([mel_c256_j4.f](syn/pnr/mel_c256_j4.f)) |
| mel_sbuf | 2 pages ([mel_p2.f](syn/pnr/mel_p2.f)) |

The stand-ins instance the product modules and bring the rest of their block
to ports. `make gates` synthesizes mel_top and runs decode_d128_h1 and a
reset check on the netlist from unknown state, with the cell models of the
platform and the macro models in `rtl/asap7/`.

## Measured results

Performance and accuracy:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Prefill array busy (8 contexts of 8 heads, 512 tokens, d = 128, 150-cycle latency) | at least 85% | 98.16% | `make targets` (target_prefill) |
| Prefill array busy, the same load at d = 64 | none, for information | 97.15% | `make targets` (target_prefill_d64) |
| Decode R channel busy (64 contexts of 32 heads, one-token jobs) | at least 80% | 99.85% (W 98.99%, no WREADY backpressure) | `make targets` (target_decode) |
| Throughput loss of the prefill contexts with commits every 2,000 cycles to a held slot and nine migrations during the load | at most 1% | 0.07%, every migration done before the load's last record | `make targets` (target_reconfig) |
| Commit retirement after the old bank drains, under that load | within 32 cycles | at most 21 cycles (61 commits measured) | `make targets` (target_reconfig) |
| Commit retirement with a second commit queued behind the held bank | within 32 cycles | at most 10 cycles | `make test` (top_commit_held_queued) |
| Outputs within 1 BF16 ulp of a float64 recurrence over 2,048 tokens, decays in [0.9, 1) | at least 99.9% | 99.995% to 100% | `make test` (model_numpy) |

Synthesis at 333 MHz, ASAP7 slow corner (memory macros at their only,
typical, corner), worst setup slack of the synthesized netlist before any
buffering of high-fanout nets. The mel_top figures come from the synthesis
step of `make gates`, which runs the recipe of `make synth`:

| Design | Target | Worst slack | Total negative slack | Cells | Make target |
|---|---|---|---|---|---|
| mel_top (default build, macro mapping) | 0 ps or more | -503.3 ps | -1,403,815 ps | 2,991,038 | `make gates` |
| mel_array / mel_fmap / mel_ctx / mel_norm / mel_sched / mel_csr within mel_top | 0 ps or more | -503.3 / -218.8 / -184.1 / -180.7 / -157.6 / -50.4 ps | -1,186,455 / -132,128 / -741 / -83,014 / -1,375 / -101 ps | 2,079,419 / 222,085 / 73,566 / 304,845 / 104,926 / 13,312 | `make gates` |
| mel_sbuf, mel_rd, mel_wr, mel_err, mel_prof within mel_top | 0 ps or more | +130.4, +90.9, +371.2, +54.1, +1,321.6 ps | 0 | | `make gates` |
| mel_fp_mul, mel_fp_add, mel_fp_fma alone | 0 ps or more | +243.6, +279.4, +240.5 ps | 0 | 4,012 (mel_fp_fma) | `make synth-unit TOP=...` |
| mel_array_cell alone | 0 ps or more | +218.0 ps | 0 | 7,528 | `make synth-unit TOP=mel_array_cell` |

Synthesis's own layout estimate, which buffers those nets, reports the
clock of mel_top missed by 27 ps in the same run. The mel_top rows predate
the present FMA, which aligns the addend from the exponents alone and drives
every wide select from register copies, and mel_top has not been
synthesized again since. The same estimate gives mel_fp_fma 367 ps and
mel_array_cell 321 ps to spare in their `make synth-unit` runs.

The synthesized mel_top passes the reset check from unknown state (17 s)
and decode_d128_h1 (256 s) in `make gates`.

Layout of single units at 333 MHz, slack after extraction at the slow (WC)
and fast (BC) corners. Every unit below has all nets routed, no router DRC
violation, and its routed netlist proved equal to its RTL. Cells are counted
after timing repair, and most of the growth over synthesis is hold buffers on
port paths (see the known issues). The rows of mel_fp_fma, mel_array_cell,
mel_array_slice, mel_norm_recip, mel_norm_slice and mel_fmap_lane were laid
out with the earlier FMA and have not been laid out again:

| Unit | Cells | Setup WC / BC | Hold WC / BC | Make target |
|---|---|---|---|---|
| mel_fp_fma | 4,449 | +386.5 / +1,458.1 ps | +66.8 / +19.1 ps | `make pnr UNIT=mel_fp_fma` |
| mel_fp_mul | 2,214 | +536.6 / +1,496.5 ps | +55.2 / +19.1 ps | `make pnr UNIT=mel_fp_mul` |
| mel_fp_add | 1,359 | +721.8 / +1,620.3 ps | +55.7 / +21.6 ps | `make pnr UNIT=mel_fp_add` |
| mel_array_cell | 9,228 | +395.8 / +1,435.3 ps | +77.5 / +18.1 ps | `make pnr UNIT=mel_array_cell` |
| mel_array_tree | 20,874 | +690.7 / +1,571.1 ps | +84.5 / +15.9 ps | `make pnr UNIT=mel_array_tree` |
| mel_array_slice | 42,546 | +70.3 / +1,281.9 ps | +91.3 / +17.3 ps | `make pnr UNIT=mel_array_slice` |
| mel_norm_recip | 19,018 | +391.8 / +1,496.4 ps | +88.3 / +16.3 ps | `make pnr UNIT=mel_norm_recip` |
| mel_norm_slice | 63,149 | +281.2 / +1,371.1 ps | +84.1 / +15.5 ps | `make pnr UNIT=mel_norm_slice` |
| mel_fmap_lane | 19,134 | +384.8 / +1,450.5 ps | +72.3 / +6.4 ps | `make pnr UNIT=mel_fmap_lane` |
| mel_fmap_fetch | 20,032 | +121.8 / +1,254.3 ps | +83.5 / +18.3 ps | `make pnr UNIT=mel_fmap_fetch` |
| mel_csr | 20,365 | +393.0 / +1,400.4 ps | +80.2 / +16.9 ps | `make pnr UNIT=mel_csr` |
| mel_err | 6,681 | +1,153.8 / +1,545.9 ps | +60.7 / +20.2 ps | `make pnr UNIT=mel_err` |
| mel_rd | 37,221 | +563.1 / +1,235.4 ps | +96.2 / +18.9 ps | `make pnr UNIT=mel_rd` |
| mel_wr | 31,785 | +612.4 / +1,461.6 ps | +70.2 / +19.4 ps | `make pnr UNIT=mel_wr` |
| mel_ctx (256 contexts, 4 jobs) | 53,550 | +128.5 / +1,196.7 ps | +92.6 / +18.1 ps | `make pnr UNIT=mel_ctx` |
| mel_sched_jobs (256 contexts, 4 jobs) | 49,892 | +840.7 / +1,445.5 ps | +90.5 / +17.3 ps | `make pnr UNIT=mel_sched_jobs` |
| mel_sched_pages | 36,803 | +345.4 / +1,068.4 ps | +95.8 / +19.2 ps | `make pnr UNIT=mel_sched_pages` |

Three units of `PNR_UNITS` fail, so `make pnr` fails. mel_sbuf at two pages
(295,958 cells) routes with no DRC violation and is proved equal, but misses
hold at BC by 14.2 ps on port paths. mel_sched (with its copy buffer) and
mel_prof do not finish detailed routing, because of spacing faults at the pins
of the fakeregfile_128x64 macro. The parts not laid out, and the figures of
each miss, are in [doc/known_issues.rst](doc/known_issues.rst).

The performance figures come from the testbench's
own AXI memory model.

## Status

This is not release 1.0. Every feature is in and tested at the top level,
and lint, the elaboration check, the mutants, the proofs, coverage and the
tests run in CI, but `make pnr` fails (mel_sbuf on hold at BC, mel_sched and
mel_prof on routing), several parts are not laid out, and mel_top misses
333 MHz in synthesis. The open points are listed in
[doc/known_issues.rst](doc/known_issues.rst).
