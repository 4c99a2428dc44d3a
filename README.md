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
`make lint`, `make elab`, `make mutants`, `make formal` and then `make test`.
Other targets are `make targets` (the performance measurements, about ten
minutes), `make model` (the protocol models), `make coverage`, `make synth`,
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
routed netlist is not proved equal to its RTL. The whole engine is far past
the 40,000 cells that one layout takes here, so the array is laid out as
[mel_array_slice](syn/pnr/mel_array_slice.sv), which holds two rows of one
column and the readout tree of that column. `make gates` synthesizes mel_top
and runs decode_d128_h1 and a reset check on the netlist from unknown state,
with the cell models of the platform and the macro models in `rtl/asap7/`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Prefill array busy (8 contexts of 8 heads, 512 tokens, d = 128, 150-cycle latency) | at least 85% | 98.15% | `make targets` (target_prefill) |
| Prefill array busy, the same load at d = 64 | none, for information | 97.12% | `make targets` (target_prefill_d64) |
| Decode R channel busy (64 contexts of 32 heads, one-token jobs) | at least 80% | 99.85% (W 98.99%, no WREADY backpressure) | `make targets` (target_decode) |
| Throughput loss of the prefill contexts with commits every 2,000 cycles and eight migrations posted during the load | at most 1% | 0.58% (the migrations finish 99,186 cycles after the load) | `make targets` (target_reconfig) |
| Commit retirement after the old bank drains | within 32 cycles | 5 cycles | `make test` (profile_supersede) |
| Commit retirement with a second commit queued behind the held bank | within 32 cycles | at most 10 cycles | `make test` (top_commit_held_queued) |
| Outputs within 1 BF16 ulp of a float64 recurrence over 2,048 tokens, decays in [0.9, 1) | at least 99.9% | 99.995% to 100% | `make test` (model_numpy) |
| Worst setup slack at 333 MHz, ASAP7 slow corner: mel_fp_mul, mel_fp_add, mel_fp_fma | 0 ps or more | +243.6, +279.4, +105.6 ps | `make synth-unit TOP=...` |
| Worst setup slack at 333 MHz, ASAP7 slow corner: one array cell, one readout tree | 0 ps or more | +206.0, +143.3 ps | `make synth-unit TOP=...` |
| Worst setup slack at 333 MHz, ASAP7 slow corner: mel_rd, mel_wr, mel_err | 0 ps or more | +373.0, +483.0, +1142.0 ps | `make synth-unit TOP=...` |
| Layout of mel_fp_fma at 333 MHz (4,449 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +386.5 / +1,458.1 ps, hold +66.8 / +19.1 ps, 0 DRC, all 5,010 nets routed, equivalent | `make pnr UNIT=mel_fp_fma` |
| Layout of mel_fp_mul at 333 MHz (2,214 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +536.6 / +1,496.5 ps, hold +55.2 / +19.1 ps, 0 DRC, all 2,683 nets routed, equivalent | `make pnr UNIT=mel_fp_mul` |
| Layout of mel_fp_add at 333 MHz (1,359 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +721.8 / +1,620.3 ps, hold +55.7 / +21.6 ps, 0 DRC, all 1,460 nets routed, equivalent | `make pnr UNIT=mel_fp_add` |
| Layout of mel_array_cell at 333 MHz (9,228 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +395.8 / +1,435.3 ps, hold +77.5 / +18.1 ps, 0 DRC, all 10,659 nets routed, equivalent | `make pnr UNIT=mel_array_cell` |
| Layout of mel_array_tree at 333 MHz (20,874 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +690.7 / +1,571.1 ps, hold +84.5 / +15.9 ps, 0 DRC, all 21,913 nets routed, equivalent | `make pnr UNIT=mel_array_tree` |
| Layout of mel_array_slice at 333 MHz (42,546 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +70.3 / +1,281.9 ps, hold +91.3 / +17.3 ps, 0 DRC, all 46,348 nets routed, equivalent | `make pnr UNIT=mel_array_slice` |
| Layout of mel_norm_recip at 333 MHz (19,018 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +391.8 / +1,496.4 ps, hold +88.3 / +16.3 ps, 0 DRC, all 20,894 nets routed, equivalent | `make pnr UNIT=mel_norm_recip` |
| Layout of mel_csr at 333 MHz (20,860 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +378.6 / +1,421.7 ps, hold +94.9 / +17.7 ps, 0 DRC, all 21,590 nets routed, equivalent | `make pnr UNIT=mel_csr` |
| Layout of mel_err at 333 MHz (6,568 cells), setup and hold slack at WC / BC | no negative slack, no DRC violation, all nets routed, equal to the RTL | setup +1,403.1 / +1,580.0 ps, hold +63.6 / +21.0 ps, 0 DRC, all 7,027 nets routed, equivalent | `make pnr UNIT=mel_err` |
| Layout of mel_prof at 333 MHz (8,010 cells after synthesis and 24 fakeregfile_128x64 macros) | no DRC violation, all nets routed | not routed, 995 DRC violations when detailed routing was stopped | `make pnr UNIT=mel_prof` |
| mel_sbuf netlist (147,899 cells, 1,024 fakeregfile_64x64 macros) run from unknown state | sbuf_random_1, sbuf_reset and the reset check pass | all three pass | `make gates GATE_TOP=mel_sbuf GATE_TESTS="sbuf_random_1 sbuf_reset"` |

The performance figures come from the testbench's own AXI memory model, and
only one context of each target run is compared with the reference model. The
full design has not yet been synthesized, timed or laid out, and the open
points are listed in [doc/known_issues.rst](doc/known_issues.rst).
