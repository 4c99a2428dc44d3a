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
(line and branch coverage of the unit tests and two top-level tests) and
then `make test`. `make lint` runs Verilator with `-Wall` on the default
build and the macro build, and slang on every build. Other targets are `make targets` (the performance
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
out one, in `build/pnr/<unit>/`. A unit fails on a missing report or count, an
unrouted net, a router DRC violation, negative setup or hold slack, or any
violation of a slew, capacitance or fanout limit at either corner
([syn/pnr/check_reports.py](syn/pnr/check_reports.py)), and when its
routed netlist is not proved equal to its RTL. Hold repair after global
routing is followed by one more repair of slew and capacitance, and of hold
where that takes it below the margin ([syn/pnr/grt_repair.tcl](syn/pnr/grt_repair.tcl)).

Ports are timed from a virtual clock whose latency stands for the insertion
delay of the mel_top clock tree, as the constraint file states, so that a port
path is timed as one between registers on the same tree.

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
| mel_fp_fma, mel_fp_mul, mel_fp_add | mel_fp_fma, mel_fp_mul, mel_fp_add, mel_fp_lzc, mel_fp_pack, mel_fp_compound_add, mel_fp_slice_product, mel_fp_product_sum |
| mel_array_cell, mel_array_tree, mel_array_slice | mel_array_cell, mel_array_tree |
| mel_array | mel_array |
| mel_norm, mel_norm_slice, mel_norm_recip | mel_norm, mel_norm_den, mel_norm_recip |
| mel_fmap, mel_fmap_lane, mel_fmap_fetch | mel_fmap, mel_fmap_stream, mel_fmap_map, mel_fmap_lane, mel_fmap_fetch |
| mel_sched, mel_sched_jobs, mel_sched_pages, mel_sched_copy | mel_sched, mel_sched_jobs, mel_sched_admit, mel_sched_start, mel_sched_disp, mel_sched_retire, mel_sched_rr, mel_sched_pages, mel_sched_copy |
| mel_ctx | mel_ctx, mel_ctx_lines, mel_ctx_store, mel_ctx_fault |
| mel_csr | mel_csr, mel_csr_fetch, mel_csr_cq |
| mel_rd, mel_wr | mel_rd, mel_wr, mel_burst_split |
| mel_err, mel_prof, mel_sbuf, mel_rst_sync | the module of the same name |
| most of the above | mel_fifo, mel_ram_1r1w |

mel_ram_1p has no instance under mel_top.

mel_top whole is not laid out on this machine. Its last whole-design
synthesis gave 3,657,200 cells, so its own logic between the units is
synthesized and timed (`make synth`) but not placed. `make gates`
synthesizes mel_top and runs decode_d128_h1 and a
reset check on the netlist from unknown state, with the cell models of the
platform and the macro models in `dv/models/asap7/`.

## Measured results

Performance, accuracy and coverage:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Prefill array busy (8 contexts of 8 heads, 512 tokens, d = 128, 150-cycle latency) | at least 85% | 98.16% | `make targets` (target_prefill) |
| Prefill array busy, the same load at d = 64 | none, for information | 97.14% | `make targets` (target_prefill_d64) |
| Decode R channel busy (64 contexts of 32 heads, one-token jobs) | at least 80% | 99.85% (W 98.99%, no WREADY backpressure) | `make targets` (target_decode) |
| Throughput loss of the prefill contexts with commits every 2,000 cycles to a held slot and nine migrations during the load | at most 1% | 0.07%, every migration done before the load's last record | `make targets` (target_reconfig) |
| Commit retirement after the old bank drains, under that load | within 32 cycles | at most 23 cycles (61 commits measured) | `make targets` (target_reconfig) |
| Commit retirement with a second commit queued behind the held bank | within 32 cycles | at most 10 cycles | `make test` (top_commit_held_queued) |
| Outputs within 1 BF16 ulp of a float64 recurrence over 2,048 tokens, decays in [0.9, 1) | at least 99.9% | 99.995% to 100% | `make test` (model_numpy) |
| Line and branch coverage of the RTL over all 233 tests (top_migrate_starve at 128 tokens a job instead of 512, full length in `make test`) | at least 90% of each, every cover point hit | 98.5% of lines, 98.2% of branches, 8 of 8 cover points | `make coverage` |

Synthesis at 333 MHz, ASAP7 slow corner (memory macros at their only,
typical, corner). The netlist keeps the buffer trees that synthesis builds
for wide nets and is timed with them in place. Beside that figure stands
synthesis's own layout estimate, which lists the four latest paths of each
kind for the whole of mel_top, so a unit with no listed path shows the
bound that the listed ones give. How both are formed is described in
[tools/README.rst](tools/README.rst). The figures come from the synthesis
step of `make gates`, which runs the recipe of `make synth`:

| Design | Target | Worst slack | Total negative slack | Estimate | Cells | Make target |
|---|---|---|---|---|---|---|
| mel_top (default build, macro mapping) | 0 ps or more | -72.9 ps | -349.8 ps | +0.1 ps | 3,657,200 | `make gates` |
| mel_ctx within mel_top | 0 ps or more | -72.9 ps | -349.8 ps | +16.9 ps or more | 75,923 | `make gates` |
| mel_fmap within mel_top | 0 ps or more | +51.2 ps | 0 | +16.9 ps or more | 276,068 | `make gates` |
| mel_sched within mel_top | 0 ps or more | +142.9 ps | 0 | +16.9 ps or more | 109,876 | `make gates` |
| mel_array within mel_top | 0 ps or more | +191.6 ps | 0 | +0.1 ps | 2,639,459 | `make gates` |
| mel_norm within mel_top | 0 ps or more | +281.0 ps | 0 | +6.6 ps | 346,715 | `make gates` |
| mel_rd within mel_top | 0 ps or more | +420.2 ps | 0 | +16.9 ps or more | 17,882 | `make gates` |
| mel_wr within mel_top | 0 ps or more | +455.9 ps | 0 | +697.2 ps | 14,030 | `make gates` |
| mel_csr within mel_top | 0 ps or more | +703.0 ps | 0 | +16.9 ps or more | 13,953 | `make gates` |
| mel_err within mel_top | 0 ps or more | +967.6 ps | 0 | +1,716.5 ps | 3,615 | `make gates` |
| mel_sbuf within mel_top | 0 ps or more | +1,145.9 ps | 0 | +16.9 ps or more | 149,375 | `make gates` |
| mel_prof within mel_top | 0 ps or more | +1,214.7 ps | 0 | +16.9 ps or more | 8,911 | `make gates` |
| mel_fp_mul, mel_fp_add, mel_fp_fma alone | 0 ps or more | +267.9, +1,095.6, +235.1 ps | 0 | +355.5 ps (mel_fp_mul), +1,176.5 ps (mel_fp_add), +332.5 ps (mel_fp_fma) | 2,188 (mel_fp_mul), 1,467 (mel_fp_add), 4,476 (mel_fp_fma) | `make synth-unit TOP=...` |
| mel_array_cell alone | 0 ps or more | +212.7 ps | 0 | +344.2 ps | 8,798 | `make synth-unit TOP=mel_array_cell` |
| mel_csr alone | 0 ps or more | +972.1 ps | 0 | +773.9 ps | 13,826 | `make synth-unit TOP=mel_csr` |

The mel_top rows come from the RTL after the register read was taken out
of the mel_csr credit and work flags and the multipliers' partial products
were summed in a compressor tree, before the counter clear was taken from
the write bytes. mel_csr, whose credit flags had +14.9 ps before, now
has +703.0 ps. The design misses the clock by 72.9 ps
at the pin counts of the mel_ctx cache lines, which had +220.5 ps in the run
before with the same mel_ctx RTL, and the layout estimate leaves 0.1 ps on
the first partial products of the array cells and the output scaling of
mel_norm, behind the registers that broadcast one operand to many
multipliers (see [doc/known_issues.rst](doc/known_issues.rst)). The unit rows
below mel_top come from `make synth-unit` on the current RTL, whose ports
carry the constraints' 600 ps input and output delays.

The synthesized mel_top passes the reset check from unknown state (74 s)
and decode_d128_h1 (375 s) in `make gates`.

Layout of single units at 333 MHz, slack after extraction at the slow (WC)
and fast (BC) corners. Every unit in the table below has all nets routed,
no router DRC violation, and its routed netlist proved equal to its RTL.
Cells are counted after timing repair, and every unit was laid out with the
port timing of the virtual clock. The rows that give violation counts were
laid out again with the design repair after hold repair and under the check
of the slew, capacitance and fanout limits, with `PNR_CORES=2` and two layouts
at a time on a machine shared with other runs. For the modules of each such
unit the RTL is the final one: every module but mel_csr, mel_csr_fetch and
mel_csr_cq is unchanged since commit ebe69c7, and mel_csr was laid out again on
the final RTL. No fanout limit is set by the libraries
or the constraints, so that count is zero wherever it is given. The rows marked
"not counted" come from earlier layouts, whose slew and capacitance were not
checked, on RTL from before the last changes to the compound adder, the
multiplier, the FMA and the fetch of mel_fmap.
[doc/known_issues.rst](doc/known_issues.rst) gives the state of these units.
Most of the growth of mel_norm (321,824 cells in synthesis) is hold buffers
on the register-to-register delay lines, which the 50 ps hold uncertainty
asks for:

| Unit | Cells | Setup WC / BC | Hold WC / BC | Slew, capacitance and fanout violations WC / BC | Make target |
|---|---|---|---|---|---|
| mel_fp_add (near and far path adder) | 1,605 | +1,349.6 / +1,627.8 ps | +43.5 / +6.0 ps | 0 | `make pnr UNIT=mel_fp_add PNR_CORES=2` |
| mel_norm (near and far path adder) | 424,038 | +518.4 / +1,297.5 ps | +48.2 / +1.4 ps | not counted | `make pnr UNIT=mel_norm` |
| mel_fmap | 401,061 | +663.8 / +1,243.7 ps | +41.7 / +16.0 ps | not counted | `make pnr UNIT=mel_fmap PNR_CORES=4` |
| mel_sched_copy | 12,013 | +1,215.4 / +1,502.7 ps | +71.5 / +7.6 ps | 0 | `make pnr UNIT=mel_sched_copy PNR_CORES=2` |
| mel_sbuf (2 pages) | 102,078 | +1,112.3 / +1,486.8 ps | +66.5 / +4.4 ps | 0 | `make pnr UNIT=mel_sbuf PNR_CORES=2` |
| mel_rst_sync | 28 | +2,295.2 / +2,579.3 ps | +83.7 / +11.1 ps | 0 | `make pnr UNIT=mel_rst_sync PNR_CORES=2` |
| mel_prof | 14,090 | +855.3 / +1,317.9 ps | +73.9 / +8.7 ps | 0 | `make pnr UNIT=mel_prof PNR_CORES=2` |
| mel_sched (256 contexts, 4 jobs) | 75,485 | +499.3 / +1,143.9 ps | +70.7 / +6.8 ps | 0 | `make pnr UNIT=mel_sched PNR_CORES=2` |
| mel_ctx (256 contexts, 4 jobs) | 40,972 | +773.6 / +1,336.0 ps | +71.4 / +7.9 ps | 0 | `make pnr UNIT=mel_ctx PNR_CORES=2` |
| mel_array (cells and trees as stand-ins, near and far path adder) | 108,340 | +1,374.2 / +1,873.9 ps | +65.6 / +4.2 ps | 0 | `make pnr UNIT=mel_array PNR_CORES=2` |
| mel_fp_fma | 4,952 | +709.2 / +1,316.5 ps | +38.5 / +6.8 ps | 0 | `make pnr UNIT=mel_fp_fma PNR_CORES=2` |
| mel_fp_mul | 2,346 | +692.1 / +1,307.5 ps | +59.9 / +6.8 ps | 0 | `make pnr UNIT=mel_fp_mul PNR_CORES=2` |
| mel_array_cell | 9,537 | +681.8 / +1,297.1 ps | +47.7 / +6.9 ps | 0 | `make pnr UNIT=mel_array_cell PNR_CORES=2` |
| mel_array_tree (near and far path adder) | 23,006 | +1,303.0 / +1,606.3 ps | +64.9 / +5.1 ps | 0 | `make pnr UNIT=mel_array_tree PNR_CORES=2` |
| mel_array_slice (near and far path adder) | 42,157 | +438.3 / +1,194.2 ps | +68.5 / +4.4 ps | 0 | `make pnr UNIT=mel_array_slice PNR_CORES=2` |
| mel_norm_recip | 21,619 | +1,007.1 / +1,468.7 ps | +68.1 / +6.0 ps | 0 | `make pnr UNIT=mel_norm_recip PNR_CORES=2` |
| mel_norm_slice (near and far path adder) | 65,263 | +762.1 / +1,335.3 ps | +66.3 / +4.1 ps | 0 | `make pnr UNIT=mel_norm_slice PNR_CORES=2` |
| mel_fmap_lane | 18,748 | +809.6 / +1,368.1 ps | +53.1 / +4.8 ps | 0 | `make pnr UNIT=mel_fmap_lane PNR_CORES=2` |
| mel_fmap_fetch | 14,408 | +729.9 / +1,277.3 ps | +45.4 / +6.1 ps | 0 | `make pnr UNIT=mel_fmap_fetch PNR_CORES=2` |
| mel_csr | 18,403 | +894.1 / +1,447.2 ps | +39.6 / +7.3 ps | 0 | `make pnr UNIT=mel_csr PNR_CORES=2` |
| mel_err | 5,248 | +919.2 / +1,433.0 ps | +58.9 / +7.7 ps | 0 | `make pnr UNIT=mel_err PNR_CORES=2` |
| mel_rd | 27,623 | +1,003.2 / +1,438.7 ps | +53.0 / +8.0 ps | 0 | `make pnr UNIT=mel_rd PNR_CORES=2` |
| mel_wr | 22,839 | +735.1 / +1,462.3 ps | +42.5 / +7.9 ps | 0 | `make pnr UNIT=mel_wr PNR_CORES=2` |
| mel_sched_jobs (256 contexts, 4 jobs) | 35,936 | +537.2 / +1,431.5 ps | +51.7 / +5.4 ps | 0 | `make pnr UNIT=mel_sched_jobs PNR_CORES=2` |
| mel_sched_pages | 31,811 | +484.5 / +1,143.9 ps | +66.1 / +5.6 ps | 0 | `make pnr UNIT=mel_sched_pages PNR_CORES=2` |

mel_fmap is laid out at 25% utilization, with the clock skew limit of mel_ctx
and mel_sbuf, and takes its wire estimates from the platform's extraction
rules instead of its fitted wire values. Its hold is repaired to 20 ps
rather than 5, because on its large die the estimate after global routing
still came out up to 14 ps above the extracted hold slack at BC, in a layout
repaired to 15 ps (`make pnr UNIT=mel_fmap PNR_CORES=4`) that met hold at
BC by 11.9 ps. With the fitted values, in
the layout before (`make pnr UNIT=mel_fmap`, 387,581 cells), its hold repair
saw up to 27 ps more slack at BC than the routed unit had, and the unit
missed hold at BC by 6.4 ps. Both earlier layouts were timed again at BC
from their results after global routing and after extraction, as
[tools/README.rst](tools/README.rst) describes with the settings. The parts
not laid out are listed in [doc/known_issues.rst](doc/known_issues.rst).

Register file arrays are built from fakeregfile_64x64 and fakeregfile_32x46,
because the pins of fakeregfile_128x64 cannot be routed without M4 spacing
faults. Against the earlier tiling with fakeregfile_128x64 this raises the
synthesis area of the macro build of mel_fmap from 93,943 to 136,071 um2 (224
to 448 macros), of mel_prof from 7,877 to 12,387 um2 (24 to 48) and of
mel_sched_copy from 3,101 to 4,631 um2 (8 to 16), about 48,200 um2 over
mel_top. The figures come from the synthesis step of `make pnr UNIT=<unit>`
(`build/pnr/<unit>/synth/cells.rpt`), run on the RTL before and after the
change.

The performance figures come from the testbench's
own AXI memory model.

The coverage figure was measured on the RTL before the last timing changes
(the mel_csr credit and work flags and the product sums of the multipliers).

## Status

This is not release 1.0. Every feature is in and tested at the top level,
lint, the elaboration check, the mutants, the proofs, coverage and the tests
run in CI, and every performance and accuracy target is met. Two figures
hold the release back. The whole design misses 333 MHz in synthesis by
72.9 ps at the pin counts of the mel_ctx cache lines (`make gates`), and
`make pnr` has not passed whole, because mel_fmap and mel_norm were not laid
out again on the final RTL under the check of the slew, capacitance and
fanout limits. Every other unit of `PNR_UNITS` passes that check. The open
points are listed in [doc/known_issues.rst](doc/known_issues.rst).
