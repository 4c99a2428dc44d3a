# Melonite-SSM

Melonite-SSM is a linear-attention recurrent engine for large-language-model
inference. It runs the recurrence `S = diag(a) S + phi(k) v^T`,
`z = a * z + phi(k)`, `o = phi(q)^T S / (phi(q)^T z + eps)` for many heads on
one 16-by-16 array of FP32 cells. Head states of up to 4,096 contexts live in
device memory behind one 512-bit AXI4 manager port, and every job's new state
is written to the context's other area before a per-head select flips, so an
error, an abort or a reset never exposes a half-written state. A context can
instead keep a ring of 3 to 10 areas, which holds the states after a job's
last tokens, so that a ROLLBACK returns it to any of its last 8 token
positions for speculative decoding. The q, k and v inputs and the output
can be FP8 E4M3 with one FP32 scale per row, so the engine can sit between
FP8 projection GEMMs.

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
- Ring contexts of 3 to 10 state areas with a current area and a run of
  up to 8 earlier positions per head, snapshot spills of the states after a
  job's last tokens while other heads keep the array busy, a write-ahead of
  the entry before a job overwrites part of a run, ROLLBACK of 1 to 8
  positions that moves no data, and MIGRATE that carries the run to the new
  ring.
- Context commands placed as descriptors in a submission ring, fetched,
  credited and ordered with the jobs of that ring, as well as posted
  through the command registers.
- Per-job error codes for every AXI error case, a response watchdog, and
  in-order admission so a command never overtakes an older job.
- FP8 E4M3 (OCP E4M3FN) inputs, set per profile: q, k and v rows of d bytes,
  each widened exactly and multiplied by its row's FP32 scale ahead of the
  feature map, with 16 multipliers of its own for v.
- FP8 E4M3 outputs, set per profile: the row's largest finite element sets
  a power-of-two scale, every element is shifted and rounded to E4M3 with
  subnormals in either rounding mode, and the scale words are gathered into
  beats written with byte strobes.
- A job with E4M3 tensors takes two ring slots, the descriptor and an
  extension slot with the scale bases and E4M3 strides. The extension is
  read by the first slot's own entry, or taken over when it was fetched
  already, with no turn, credit or entry of its own, so a pair never holds
  admission, and a half-published pair or a stray extension completes with
  BAD_DESC.

The behaviour at the ports, the registers and the memory layouts are specified
in [doc/interface.rst](doc/interface.rst). The units are described in
[doc/design.rst](doc/design.rst), the consistency protocol and its models in
[doc/protocol.rst](doc/protocol.rst), the design review in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/testplan.rst](doc/testplan.rst), and the releases in
[doc/releases.rst](doc/releases.rst). Software sees the registers through
[sw/mel_regs.h](sw/mel_regs.h).

## Using it

`make test` runs the unit and top-level tests. CI runs `.ci/run`, which
runs two lanes side by side. One runs `make coverage-ci` (line and branch
coverage of the unit tests) and then
`make test COVERED=build/coverage/tests.tsv`, which takes the tests that
passed under coverage from the coverage run's record instead of running them
again. A test that `make test` starts from a random state is not in the
record and runs in `make test`. `make formal`, `make lint`, `make mutants`
and `make elab` wait in one queue, from which the other lane takes its next
step, and the first lane too once `make test` has ended. The tests of a bench
without C sources run as one batch of the simulator, which builds the bench
once, and the C reference model is built once a run into a shared library.
`make lint` runs Verilator with
`-Wall` on the default build and the macro build, and slang on every build
and on every test build and proof harness under `dv`.
Other targets are `make targets` (the performance measurements and the
tests listed below), `make model` (the protocol models), `make formal-deep`
(the longer bounded proofs), `make coverage` (every simulation test, 82
minutes with four jobs for release 1.1), `make synth`,
`make synth-unit TOP=module`, `make pnr` and `make gates`. The tools behind
each target, and their versions, are listed in
[tools/README.rst](tools/README.rst).

`.ci/run` passed on a clean clone of the code of release 1.1 (commit
962aab3, the CI structure above) with an empty home folder in 2,053 s (34.2
minutes), held to two cores with `taskset` while other work ran on the
other six cores of the machine, against an aim of 60 minutes. The same code
before that structure took 3,995 s (66.6 minutes). Release 1.0 took 2,374 s
(39.6 minutes) on two cores and 783 s (13.1 minutes) on eight, against an
aim of 30. The code with E4M3 inputs and outputs passed `.ci/run` on a
clean clone with an empty home folder in 2,819 s (47.0 minutes), held to
two cores with `taskset` while the other six did little else, and on
eight cores in 614 s of steps (10.2 minutes). The steps' figures are in
the test plan (section CI).

CI runs every test of `make test`, either in `make test` or under coverage.
The tests below are run only by the make target named:

| Test | Make target | Reason |
|---|---|---|
| target_prefill, target_prefill_d64, target_decode, target_reconfig, target_rollback | `make targets` | performance measurements, each over a full prefill, decode or verify load |
| stress_long_1, stress_long_2, stress_long_3 | `make targets` | long stress runs of nine epochs of 40 draws with up to 4,096 tokens, beside the three-epoch runs in `make test` |
| ring_rb1_t512 | `make targets` | the RB1 case of the design review at its full size, a 512-token job on a ring of 10 with run 8, beside the 64-token ring_rb1 in `make test` |
| stress_2, stress_3, random_traffic_2 | `make targets` | further seeds of stress_1 and random_traffic_1, which make the same checks in `make test` |
| ring_random_2, ring_random_3, ring_random_4 | `make targets` | further seeds of ring_random_1, which makes the same checks in `make test` |
| decode, cmd_sequence and reset_traffic of the test builds (p4_decode, p16_cmd_sequence, ...) | `make targets` | the test of the same name on the shipped build makes the same checks in `make test`, and each test build keeps its stress, prefill and state_write_error tests there |
| decode_d128_h1 and the reset check on the synthesized netlist | `make gates` | whole-design synthesis must run alone on the machine |

## Layout

Each unit is synthesized, placed and routed on its own on the ASAP7 platform
of OpenROAD-flow-scripts at 333 MHz, and timed after extraction at the slow
(WC) and fast (BC) corners. One configuration
([syn/pnr/config.mk](syn/pnr/config.mk)) and one constraint file
([syn/pnr/constraint.sdc](syn/pnr/constraint.sdc)) serve every unit. `make pnr`
lays out the units of `PNR_UNITS` in turn, and `make pnr UNIT=mel_fp_fma` lays
out one, in `build/pnr/<unit>/`. A unit fails on a missing report or count, an
unrouted net, a router DRC violation, negative setup, hold, recovery or
removal slack, reset pins without a timed path, or any violation of a
slew, capacitance or fanout limit at either corner
([syn/pnr/check_reports.py](syn/pnr/check_reports.py)), and when its
routed netlist is not proved equal to its RTL. Hold repair after global
routing is followed by one more repair of slew and capacitance, and of hold
where that takes it below the margin ([syn/pnr/grt_repair.tcl](syn/pnr/grt_repair.tcl)).

Ports are timed from a virtual clock whose latency stands for the insertion
delay of the mel_top clock tree, as the constraint file states, so that a port
path is timed as one between registers on the same tree. The unit reset
`rst_n` is one of these ports, because in mel_top every unit takes its
reset from the register of the reset synchronizer, so the release of each
unit's reset tree is timed at both corners. Only the asynchronous input of
mel_rst_sync is not timed.

A block past 40,000 cells is laid out at a reduced size or by its parts:

| Block | Laid out as |
|---|---|
| mel_array | [mel_array_slice](syn/pnr/mel_array_slice.sv): two cells of one column and that column's readout tree, with the other rows' products at ports; mel_array_cell and mel_array_tree alone; mel_array with stand-ins for its cells and readout trees ([syn/pnr/array_shell](syn/pnr/array_shell), [mel_array_shell.f](syn/pnr/mel_array_shell.f)), which keeps its sequencer, operand delays, state registers and row-tile sums |
| mel_norm | [mel_norm_slice](syn/pnr/mel_norm_slice.sv) (two z-update lanes and the whole denominator path) and mel_norm_recip alone; mel_norm with stand-ins for its multipliers and FMAs ([syn/pnr/norm_shell](syn/pnr/norm_shell), [mel_norm_shell.f](syn/pnr/mel_norm_shell.f)), which keeps its sequencing, z store, denominator control and output rounding and packing |
| mel_fmap | mel_fmap_lane (one of 16 lanes) and mel_fmap_fetch alone; mel_fmap with stand-ins for its 16 lanes ([syn/pnr/fmap_shell](syn/pnr/fmap_shell), [mel_fmap_shell.f](syn/pnr/mel_fmap_shell.f)), which keeps its sequencing, fetch, page tables, stream and all 448 register file macros |
| mel_sched | mel_sched and mel_sched_jobs at 256 contexts and 4 jobs ([mel_c256_j4.f](syn/pnr/mel_c256_j4.f)), mel_sched_pages and mel_sched_copy at full size |
| mel_ctx | 256 contexts and 4 jobs ([mel_c256_j4.f](syn/pnr/mel_c256_j4.f)) |
| mel_sbuf | 2 pages ([mel_p2.f](syn/pnr/mel_p2.f)) |

The stand-ins instance the product modules and bring the rest of their block
to ports. Every module under mel_top is laid out in at least one unit of
`PNR_UNITS`:

| Unit | Modules laid out |
|---|---|
| mel_fp_fma, mel_fp_mul, mel_fp_add | mel_fp_fma, mel_fp_mul, mel_fp_add, mel_fp_lzc, mel_fp_pack, mel_fp_compound_add, mel_fp_csa, mel_fp_slice_product, mel_fp_product_sum |
| mel_array_cell, mel_array_tree, mel_array_slice | mel_array_cell, mel_array_tree |
| mel_array | mel_array |
| mel_norm, mel_norm_slice, mel_norm_recip | mel_norm, mel_norm_den, mel_norm_recip |
| mel_fmap, mel_fmap_lane, mel_fmap_fetch | mel_fmap, mel_fmap_prep, mel_fmap_stream, mel_fmap_map, mel_fmap_lane, mel_fmap_fetch |
| mel_sched, mel_sched_jobs, mel_sched_pages, mel_sched_copy | mel_sched, mel_sched_jobs, mel_sched_admit, mel_sched_start, mel_sched_disp, mel_sched_retire, mel_sched_rr, mel_sched_pages, mel_sched_copy |
| mel_ctx | mel_ctx, mel_ctx_lines, mel_ctx_store, mel_ctx_fault |
| mel_csr | mel_csr, mel_csr_fetch, mel_csr_cq |
| mel_rd, mel_wr | mel_rd, mel_wr, mel_burst_split |
| mel_err, mel_prof, mel_sbuf, mel_rst_sync | the module of the same name |
| most of the above | mel_fifo, mel_ram_1r1w |

mel_ram_1p has no instance under mel_top.

mel_top whole is not laid out on this machine. Its last whole-design
synthesis gave 4,731,771 cells, so its own logic between the units is
synthesized and timed (`make synth`) but not placed. `make gates`
synthesizes mel_top and runs decode_d128_h1 and a
reset check on the netlist from unknown state, with the cell models of the
platform and the macro models in `dv/models/asap7/`.

## Measured results

Performance, accuracy and coverage:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Prefill array busy (8 contexts of 8 heads, 512 tokens, d = 128, 150-cycle latency) | at least 85% | 98.13% | `make targets` (target_prefill) |
| Prefill array busy, the same load at d = 64 | none, for information | 97.10% | `make targets` (target_prefill_d64) |
| Prefill array busy, the same load with every context a ring of 10 areas | none, for information | 85.47% | `make targets` (target_prefill_ring) |
| Prefill array busy with FP8_IN and FP8_OUT (the prefill load, d = 128) | at least 85% | 98.33% | `make targets` (target_prefill_fp8) |
| Prefill array busy with FP8_IN and FP8_OUT at d = 64 | none, for information | 97.05% | `make targets` (target_prefill_fp8_d64) |
| Decode R channel busy with FP8_IN and FP8_OUT (the decode load) | at least 80% | 99.84% (W 99.17%) | `make targets` (target_decode_fp8) |
| Outputs within 1 ulp of a float64 recurrence on the dequantized inputs over 2,048 tokens, decays in [0.9, 1), BF16 outputs with FP8_IN, E4M3 outputs at the engine's row scale with FP8_OUT | at least 99.9% | 100.000% in each of the three E4M3 configurations (one E4M3 output at exactly 1.000 ulp) | `make targets` (target_numpy_fp8) |
| States, outputs and scale words of those three configurations against the C model | bit-exact | bit-exact | `make targets` (target_long_2048_fp8_in, target_long_2048_fp8_out) |
| Decode R channel busy (64 contexts of 32 heads, one-token jobs) | at least 80% | 99.86% (W 99.00%, no WREADY backpressure) | `make targets` (target_decode) |
| Throughput loss of the prefill contexts with commits every 2,000 cycles to a held slot and nine migrations during the load | at most 1% | 0.16%, every migration done before the load's last record | `make targets` (target_reconfig) |
| Commit retirement after the old bank drains, under that load | within 32 cycles | at most 21 cycles (1,047 commits, 18 of them waiting for a drain) | `make targets` (target_reconfig) |
| Verify W channel busy (64 contexts of 32 heads on rings of 10, d = 64, verify jobs of 5 tokens, each followed by a ROLLBACK of 0 to 4 positions in the same ring) | at least 80% | 98.47% | `make targets` (target_rollback) |
| ROLLBACK record after the command becomes runnable, under that load | within 64 + 2 x 128 cycles plus one table-write round trip | at most 197 cycles beyond the round trip (longest 539 cycles with a 342-cycle round trip), 153 ROLLBACKs | `make targets` (target_rollback) |
| Commit retirement with a second commit queued behind the held bank | within 32 cycles | at most 10 cycles | `make test` (top_commit_held_queued) |
| Outputs within 1 BF16 ulp of a float64 recurrence over 2,048 tokens, decays in [0.9, 1) | at least 99.9% | 99.995% to 100% | `make test` (model_numpy) |
| Line and branch coverage of the release 1.1 RTL over its 262 simulation tests, every one passing | at least 90% of each, every cover point hit | 98.7% of lines (840 of 851), 98.1% of branches (1,309 of 1,334), 12 of 12 cover points | `make coverage` |
| Line and branch coverage of the RTL with E4M3 inputs and outputs over the unit tests | at least 90% of each, every cover point hit | 98.6% of lines, 96.9% of branches, 20 of 20 cover points | `make coverage-ci` |

Synthesis at 333 MHz, ASAP7 slow corner (memory macros at their only,
typical, corner). The netlist keeps the buffer trees that synthesis builds
for wide nets and is timed with them in place. Beside that figure stands
synthesis's own layout estimate, which lists the four latest paths of each
kind for the whole of mel_top, so a unit with no listed path shows the
bound that the listed ones give. The array cell is built once for its 256
places, and the estimate does not time paths across the ports of kept
modules, so its latest paths are those between units, timed with guessed
shares of the period. How both are formed is described in
[tools/README.rst](tools/README.rst). The figures come from the synthesis
step of `make gates`, which runs the recipe of `make synth`:

| Design | Target | Worst slack | Total negative slack | Estimate | Cells | Make target |
|---|---|---|---|---|---|---|
| mel_top (default build, macro mapping) | 0 ps or more | +85.7 ps | 0 | -22.2 ps | 4,949,252 | `make gates` |
| mel_prof within mel_top | 0 ps or more | +85.7 ps | 0 | +46.3 ps or more | 9,467 | `make gates` |
| mel_sched within mel_top | 0 ps or more | +180.1 ps | 0 | +46.3 ps or more | 174,466 | `make gates` |
| mel_fmap within mel_top | 0 ps or more | +190.8 ps | 0 | +46.3 ps or more | 427,825 | `make gates` |
| mel_norm within mel_top | 0 ps or more | +238.2 ps | 0 | +46.3 ps or more | 435,487 | `make gates` |
| mel_csr within mel_top | 0 ps or more | +320.8 ps | 0 | -19.1 ps | 15,780 | `make gates` |
| mel_rd within mel_top | 0 ps or more | +394.1 ps | 0 | +13.1 ps | 20,310 | `make gates` |
| mel_wr within mel_top | 0 ps or more | +417.4 ps | 0 | -7.5 ps | 14,637 | `make gates` |
| mel_ctx within mel_top | 0 ps or more | +473.6 ps | 0 | -13.7 ps | 101,344 | `make gates` |
| mel_array within mel_top | 0 ps or more | +714.2 ps | 0 | +46.3 ps or more | 3,599,683 | `make gates` |
| mel_sbuf within mel_top | 0 ps or more | +807.7 ps | 0 | +46.3 ps or more | 146,055 | `make gates` |
| mel_err within mel_top | 0 ps or more | +1,247.9 ps | 0 | +46.3 ps or more | 3,592 | `make gates` |
| mel_fp_mul, mel_fp_add, mel_fp_fma alone | 0 ps or more | +1,479.8, +1,095.6, +1,060.5 ps | 0 | +1,553.7 ps (mel_fp_mul), +1,176.5 ps (mel_fp_add), +1,176.8 ps (mel_fp_fma) | 3,375 (mel_fp_mul), 1,467 (mel_fp_add), 5,730 (mel_fp_fma) | `make synth-unit TOP=...` |
| mel_array_cell alone | 0 ps or more | +1,115.2 ps | 0 | +1,213.0 ps | 12,417 | `make synth-unit TOP=mel_array_cell` |
| mel_csr alone | 0 ps or more | +450.8 ps | 0 | +453.8 ps | 15,607 | `make synth-unit TOP=mel_csr` |
| mel_rd alone | 0 ps or more | +226.3 ps | 0 | +342.2 ps | 20,167 | `make synth-unit TOP=mel_rd` |
| mel_wr alone | 0 ps or more | +503.7 ps | 0 | +591.3 ps | 14,501 | `make synth-unit TOP=mel_wr` |

The rows of units alone come from `make synth-unit`, whose ports carry the
constraints' 600 ps input and output delays, rst_n among them. The rows
of mel_csr, mel_rd and mel_wr were measured on the final RTL, and
synthesis also times the recovery of their reset pins, met by 2,207.8 ps
(mel_csr) and 2,285.1 ps (mel_rd and mel_wr) on the reset net without its
tree, which layout builds. The mel_csr row is lower than in release 1.0
because its latest path now runs from the extension ask of the scheduler
into the fetch entries. The rows of mel_fp_mul, mel_fp_add, mel_fp_fma
and mel_array_cell come from release 1.0, whose RTL of those modules is
unchanged, and these units have no reset.

The mel_top rows come from the third run of `make gates` on the RTL with
E4M3 inputs and outputs, which meets 333 MHz with 85.7 ps to spare. Its
latest path runs from the held profile slot of an admitted first slot in
mel_sched_admit to the reference counts of mel_prof. The first run missed
by 264.7 ps (-4,551.5 ps in total) in mel_fmap, on the 64-bit gate and
scale beat addresses of the token fetch and on the offset stage of a
feature-map lane, whose input decode now follows the row-scale select. The
second, with the upper address bits taken or incremented on the carry of
the low sum and the lane decode moved a cycle ahead of its register, missed
by 10.2 ps on one path, the scalar g position of the page picked for token
preparation. The third run, after the two that a missed clock is given,
sums that position for every page ahead of the page select. None of these
mends changes a cycle, and the fmap unit tests and the top-level tests pass
on each. Release 1.1 met 333 MHz with 141.0 ps to spare.

The synthesized mel_top passes the reset check from unknown state and
decode_d128_h1 in `make gates`. Run again after the synthesis script began
to report recovery, `make gates` gave the same netlist figures and passed
both again. Its recovery check, from the register of the reset
synchronizer to the 71,924 asynchronous pins, is met by 2,607.7 ps on the
reset net without its buffer tree, which the layout of mel_top would
build.

Layout of single units at 333 MHz, slack after extraction at the slow (WC)
and fast (BC) corners. Every unit of `PNR_UNITS` was laid out again on the
final RTL with the unit reset timed (`make -j3 pnr PNR_CORES=2`, the
scheduler units in a run of their own) and passes. mel_array failed its
first layout by 5.1 ps of hold at BC on a register path of its operand
delays, where the extracted slack came out 10 ps below the estimate that
hold repair works from, and passed its second with a hold margin of 15 ps,
as mel_norm has ([syn/pnr/config.mk](syn/pnr/config.mk)). Each unit has
every net routed, no router DRC violation, setup, hold, recovery and
removal met at both corners and no slew, capacitance or fanout violation
at either corner, and its routed netlist is proved equal to its RTL. Cells
are counted after timing repair, and every unit was laid out with the port
timing of the virtual clock. No fanout limit is set by the libraries or
the constraints, so that count is zero by construction.

Recovery and removal are timed at the asynchronous set and clear pins of
the registers. A unit with none of them (the arithmetic units, the array
cell, tree and slice, the reciprocal and a feature-map lane) has no such
check, written none below. The two registers of mel_rst_sync take the
asynchronous reset input itself, which is not timed. Against the earlier
layouts with the reset untimed, the units without a reset came out cell
for cell the same. The cell counts of the others moved by up to 12.5%
(mel_fmap from 199,423 to 174,481 cells), although synthesis gives the
same netlist of mel_fmap under both constraint files (91,792 cells), so
the difference lies in the repairs of the layout.

| Unit | Cells | Setup WC / BC | Hold WC / BC | Recovery WC / BC | Removal WC / BC | Slew, capacitance and fanout violations WC / BC | Make target |
|---|---|---|---|---|---|---|---|
| mel_rst_sync | 28 | +2,295.2 / +2,579.3 ps | +83.7 / +11.1 ps | untimed | untimed | 0 | `make pnr UNIT=mel_rst_sync PNR_CORES=2` |
| mel_fp_fma | 6,036 | +1,471.7 / +1,681.3 ps | +38.9 / +6.0 ps | none | none | 0 | `make pnr UNIT=mel_fp_fma PNR_CORES=2` |
| mel_fp_mul | 3,353 | +1,590.6 / +1,740.6 ps | +54.1 / +7.2 ps | none | none | 0 | `make pnr UNIT=mel_fp_mul PNR_CORES=2` |
| mel_fp_add | 1,605 | +1,349.6 / +1,627.8 ps | +43.5 / +6.0 ps | none | none | 0 | `make pnr UNIT=mel_fp_add PNR_CORES=2` |
| mel_array_cell | 12,466 | +1,465.4 / +1,679.2 ps | +45.5 / +6.7 ps | none | none | 0 | `make pnr UNIT=mel_array_cell PNR_CORES=2` |
| mel_array_tree | 23,006 | +1,303.0 / +1,606.3 ps | +64.9 / +5.1 ps | none | none | 0 | `make pnr UNIT=mel_array_tree PNR_CORES=2` |
| mel_array_slice | 48,774 | +1,338.8 / +1,622.1 ps | +67.2 / +4.8 ps | none | none | 0 | `make pnr UNIT=mel_array_slice PNR_CORES=2` |
| mel_array (cells and trees as stand-ins) | 131,145 | +1,352.3 / +1,876.6 ps | +64.4 / +7.8 ps | +2,189.6 / +2,044.7 ps | +95.9 / +277.4 ps | 0 | `make pnr UNIT=mel_array PNR_CORES=2` |
| mel_norm_recip | 26,031 | +1,686.2 / +1,790.0 ps | +66.8 / +6.0 ps | none | none | 0 | `make pnr UNIT=mel_norm_recip PNR_CORES=2` |
| mel_norm_slice | 72,987 | +1,315.3 / +1,612.9 ps | +70.8 / +7.0 ps | +2,159.7 / +2,013.4 ps | +118.8 / +301.4 ps | 0 | `make pnr UNIT=mel_norm_slice PNR_CORES=2` |
| mel_norm (multipliers and FMAs as stand-ins) | 338,915 | +1,095.9 / +1,513.2 ps | +48.8 / +7.6 ps | +1,823.8 / +1,866.3 ps | +94.0 / +250.7 ps | 0 | `make pnr UNIT=mel_norm PNR_CORES=2` |
| mel_csr | 21,108 | +927.0 / +1,430.7 ps | +36.9 / +8.0 ps | +1,781.2 / +1,830.1 ps | +259.9 / +374.9 ps | 0 | `make pnr UNIT=mel_csr PNR_CORES=2` |
| mel_err | 5,250 | +917.9 / +1,431.4 ps | +57.9 / +7.4 ps | +2,057.7 / +1,964.7 ps | +226.3 / +352.8 ps | 0 | `make pnr UNIT=mel_err PNR_CORES=2` |
| mel_wr | 22,668 | +649.6 / +1,635.5 ps | +49.5 / +8.0 ps | +2,004.2 / +1,947.1 ps | +194.8 / +336.8 ps | 0 | `make pnr UNIT=mel_wr PNR_CORES=2` |
| mel_rd | 27,389 | +665.3 / +1,473.5 ps | +43.3 / +7.7 ps | +1,462.9 / +1,674.0 ps | +250.4 / +365.5 ps | 0 | `make pnr UNIT=mel_rd PNR_CORES=2` |
| mel_ctx (256 contexts, 4 jobs) | 60,029 | +970.1 / +1,374.5 ps | +64.9 / +7.7 ps | +1,513.0 / +1,704.2 ps | +189.1 / +330.7 ps | 0 | `make pnr UNIT=mel_ctx PNR_CORES=2` |
| mel_sched_jobs (256 contexts, 4 jobs) | 64,124 | +897.1 / +1,415.0 ps | +59.0 / +7.3 ps | +1,634.3 / +1,767.0 ps | +248.5 / +361.5 ps | 0 | `make pnr UNIT=mel_sched_jobs PNR_CORES=2` |
| mel_sched_pages | 33,573 | +451.2 / +1,120.6 ps | +70.6 / +7.5 ps | +1,753.1 / +1,833.7 ps | +187.9 / +333.5 ps | 0 | `make pnr UNIT=mel_sched_pages PNR_CORES=2` |
| mel_sched_copy | 13,738 | +1,146.0 / +1,470.0 ps | +70.9 / +7.0 ps | +2,024.7 / +1,947.8 ps | +184.5 / +333.5 ps | 0 | `make pnr UNIT=mel_sched_copy PNR_CORES=2` |
| mel_sched (256 contexts, 4 jobs) | 106,714 | +460.0 / +1,124.9 ps | +64.4 / +6.9 ps | +1,120.3 / +1,523.7 ps | +259.4 / +359.6 ps | 0 | `make pnr UNIT=mel_sched PNR_CORES=2` |
| mel_prof | 15,019 | +999.7 / +1,398.5 ps | +73.8 / +8.2 ps | +1,615.0 / +1,762.8 ps | +284.3 / +373.4 ps | 0 | `make pnr UNIT=mel_prof PNR_CORES=2` |
| mel_fmap_lane | 25,421 | +1,554.5 / +1,729.5 ps | +44.3 / +5.6 ps | none | none | 0 | `make pnr UNIT=mel_fmap_lane PNR_CORES=2` |
| mel_fmap_fetch | 29,629 | +637.4 / +1,223.6 ps | +40.4 / +5.3 ps | +1,815.9 / +1,858.4 ps | +145.8 / +311.7 ps | 0 | `make pnr UNIT=mel_fmap_fetch PNR_CORES=2` |
| mel_fmap (lanes as stand-ins) | 174,481 | +661.2 / +1,294.6 ps | +27.1 / +6.9 ps | +1,231.2 / +1,625.4 ps | +240.2 / +298.9 ps | 0 | `make pnr UNIT=mel_fmap PNR_CORES=2` |
| mel_sbuf (2 pages) | 103,204 | +926.1 / +1,404.9 ps | +74.8 / +7.5 ps | +1,352.7 / +1,673.0 ps | +106.5 / +246.3 ps | 0 | `make pnr UNIT=mel_sbuf PNR_CORES=2` |

mel_fmap is laid out at 25% utilization, with the clock skew limit of mel_ctx
and mel_sbuf, and takes its wire estimates from the platform's extraction
rules instead of its fitted wire values, settings made for the whole block
with 448 register file macros. With the fitted values its hold repair saw
up to 27 ps more slack at BC than the routed unit had, and with the rules
the estimate after global routing still came out up to 14 ps above the
extracted hold slack, so its hold is repaired to 20 ps rather than 5. With
its lanes as stand-ins the unit is mostly macros on a die of 672 um, and
wires of up to 465 um to the operand RAMs of its stream came out of routing
with up to 46% more slew than estimated, so the design repair after global
routing buffers every wire of mel_fmap past 250 um (`MAX_WIRE_LENGTH`).
[tools/README.rst](tools/README.rst) describes the settings.

Register file arrays are built from fakeregfile_64x64 and fakeregfile_32x46,
because the pins of fakeregfile_128x64 cannot be routed without M4 spacing
faults. Against the earlier tiling with fakeregfile_128x64 this raises the
synthesis area of the macro build of mel_fmap from 93,943 to 136,071 um2 (224
to 448 macros), of mel_prof from 7,877 to 12,387 um2 (24 to 48) and of
mel_sched_copy from 3,101 to 4,631 um2 (8 to 16), about 48,200 um2 over
mel_top. The figures come from the synthesis step of `make pnr UNIT=<unit>`
(`build/pnr/<unit>/synth/cells.rpt`), run on the RTL before and after the
change.

The E4M3 target rows and the BF16 prefill and decode rows were measured
again on the RTL with E4M3 inputs and outputs (the BF16 figures did not
change). The performance figures come from the testbench's own AXI memory model,
measured by one run of `make targets` on the RTL with ring contexts, in
which all 27 of its tests passed. The five target tests were run again on
the final RTL, whose registered snapshot addend changes no cycle, and gave
the same figures. The rollback target takes a ROLLBACK as runnable once
the record of the job before it has been written and its own descriptor
has arrived, and it runs at d = 64 to keep the memory model within the
machine.

The full coverage figure comes from one run of `make coverage` on the RTL
of release 1.1 (4,918 s with four jobs on a shared machine), in which all
262 tests passed. The coverage-ci figure comes from the RTL with E4M3 inputs and outputs, in a clean-clone `.ci/run` on eight cores. The
rollback target compares the table entry and every area of all 64 contexts
with the model at the end of its run, by hashes (859 s of CPU time, about
2.2 GB).

## Status

The last release is release 1.1, which adds ring contexts, ROLLBACK and
command descriptors to release 1.0. Its features and figures are listed in
[doc/releases.rst](doc/releases.rst). The code here adds FP8 E4M3 inputs
and outputs with row scales and descriptor pairs, built in the RTL and
tested at the top level against the C model. On it the whole design meets
333 MHz in `make gates` with 85.7 ps to spare, every unit was laid out
again with its reset timed and passes, the E4M3 and BF16 targets are met,
and lint, the elaboration check, the mutants, the proofs, coverage-ci and
every test of `make test` pass, with `.ci/run` at 47.0 minutes on two
cores. It is not yet a release, because the scheduler proof no longer
takes descriptors with EXT. The remaining limits are listed in
[doc/known_issues.rst](doc/known_issues.rst).
