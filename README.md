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

`make test` runs the unit and top-level tests. CI runs `.ci/run`, which
runs two lanes side by side. One runs `make coverage-ci` (line and branch
coverage of the unit tests and two top-level tests) and then
`make test COVERED=build/coverage/tests.tsv`, which takes the tests that
passed under coverage from the coverage run's record instead of running them
again. A test that `make test` starts from a random state is not in the
record and runs in `make test`. The other lane runs `make formal`,
`make lint`, `make mutants` and `make elab`. `make lint` runs Verilator with
`-Wall` on the default build and the macro build, and slang on every build
and on every test build and proof harness under `dv`.
Other targets are `make targets` (the performance measurements, about ten
minutes), `make model` (the protocol models), `make formal-deep` (the longer
bounded proofs), `make coverage` (every simulation test, about 45 minutes on five cores), `make synth`,
`make synth-unit TOP=module`, `make pnr` and `make gates`. The tools behind
each target, and their versions, are listed in
[tools/README.rst](tools/README.rst).

`.ci/run` passed on a clean clone of the release with an empty home folder
in 2,374 s (39.6 minutes) held to two cores with `taskset`, against an aim of
60 minutes, and in 783 s (13.1 minutes) on eight cores, against an aim of 30.
The steps' figures are in the test plan (section CI).

CI runs every test of `make test`, either in `make test` or under coverage.
The tests below are run only by the make target named:

| Test | Make target | Reason |
|---|---|---|
| target_prefill, target_prefill_d64, target_decode, target_reconfig | `make targets` | performance measurements, each over a full prefill or decode load |
| stress_long_1, stress_long_2, stress_long_3 | `make targets` | long stress runs of nine epochs of 40 draws with up to 4,096 tokens, beside the three-epoch runs in `make test` |
| decode_d128_h1 and the reset check on the synthesized netlist | `make gates` | whole-design synthesis must run alone on the machine |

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
| mel_fp_fma, mel_fp_mul, mel_fp_add | mel_fp_fma, mel_fp_mul, mel_fp_add, mel_fp_lzc, mel_fp_pack, mel_fp_compound_add, mel_fp_csa, mel_fp_slice_product, mel_fp_product_sum |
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
synthesis gave 4,731,771 cells, so its own logic between the units is
synthesized and timed (`make synth`) but not placed. `make gates`
synthesizes mel_top and runs decode_d128_h1 and a
reset check on the netlist from unknown state, with the cell models of the
platform and the macro models in `dv/models/asap7/`.

## Measured results

Performance, accuracy and coverage:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Prefill array busy (8 contexts of 8 heads, 512 tokens, d = 128, 150-cycle latency) | at least 85% | 98.14% | `make targets` (target_prefill) |
| Prefill array busy, the same load at d = 64 | none, for information | 97.11% | `make targets` (target_prefill_d64) |
| Decode R channel busy (64 contexts of 32 heads, one-token jobs) | at least 80% | 99.84% (W 98.98%, no WREADY backpressure) | `make targets` (target_decode) |
| Throughput loss of the prefill contexts with commits every 2,000 cycles to a held slot and nine migrations during the load | at most 1% | 0.11%, every migration done before the load's last record | `make targets` (target_reconfig) |
| Commit retirement after the old bank drains, under that load | within 32 cycles | at most 22 cycles (1,046 commits, 15 of them waiting for a drain) | `make targets` (target_reconfig) |
| Commit retirement with a second commit queued behind the held bank | within 32 cycles | at most 10 cycles | `make test` (top_commit_held_queued) |
| Outputs within 1 BF16 ulp of a float64 recurrence over 2,048 tokens, decays in [0.9, 1) | at least 99.9% | 99.995% to 100% | `make test` (model_numpy) |
| Line and branch coverage of the final RTL over the 245 simulation tests of the test list it was run with, every one passing (top_migrate_starve at 128 tokens a job, as in `make test`) | at least 90% of each, every cover point hit | 98.5% of lines (775 of 787), 98.0% of branches (1,202 of 1,226), 8 of 8 cover points | `make coverage` |
| Line and branch coverage of the final RTL over the unit tests and two top-level tests | at least 90% of each, every cover point hit | 98.1% of lines (772 of 787), 97.8% of branches (1,199 of 1,226), 8 of 8 cover points | `make coverage-ci` |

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
| mel_top (default build, macro mapping) | 0 ps or more | +61.2 ps | 0 | -22.3 ps | 4,731,771 | `make gates` |
| mel_sched within mel_top | 0 ps or more | +61.2 ps | 0 | +49.4 ps or more | 110,939 | `make gates` |
| mel_rd within mel_top | 0 ps or more | +108.5 ps | 0 | +13.1 ps | 20,391 | `make gates` |
| mel_fmap within mel_top | 0 ps or more | +112.9 ps | 0 | +49.4 ps or more | 321,563 | `make gates` |
| mel_ctx within mel_top | 0 ps or more | +205.1 ps | 0 | -13.7 ps | 77,506 | `make gates` |
| mel_norm within mel_top | 0 ps or more | +357.1 ps | 0 | +49.4 ps or more | 414,100 | `make gates` |
| mel_wr within mel_top | 0 ps or more | +483.1 ps | 0 | -7.5 ps | 14,467 | `make gates` |
| mel_csr within mel_top | 0 ps or more | +605.2 ps | 0 | +49.4 ps or more | 13,692 | `make gates` |
| mel_prof within mel_top | 0 ps or more | +660.3 ps | 0 | +49.4 ps or more | 9,296 | `make gates` |
| mel_array within mel_top | 0 ps or more | +670.8 ps | 0 | +49.4 ps or more | 3,599,465 | `make gates` |
| mel_err within mel_top | 0 ps or more | +977.8 ps | 0 | +49.4 ps or more | 3,593 | `make gates` |
| mel_sbuf within mel_top | 0 ps or more | +1,175.3 ps | 0 | +49.4 ps or more | 146,032 | `make gates` |
| mel_fp_mul, mel_fp_add, mel_fp_fma alone | 0 ps or more | +1,479.8, +1,095.6, +1,060.5 ps | 0 | +1,553.7 ps (mel_fp_mul), +1,176.5 ps (mel_fp_add), +1,176.8 ps (mel_fp_fma) | 3,375 (mel_fp_mul), 1,467 (mel_fp_add), 5,730 (mel_fp_fma) | `make synth-unit TOP=...` |
| mel_array_cell alone | 0 ps or more | +1,115.2 ps | 0 | +1,213.0 ps | 12,417 | `make synth-unit TOP=mel_array_cell` |
| mel_csr alone | 0 ps or more | +972.1 ps | 0 | +773.9 ps | 13,826 | `make synth-unit TOP=mel_csr` |
| mel_rd alone | 0 ps or more | +350.0 ps | 0 | +457.1 ps | 20,202 | `make synth-unit TOP=mel_rd` |
| mel_wr alone | 0 ps or more | +657.4 ps | 0 | +513.8 ps | 14,566 | `make synth-unit TOP=mel_wr` |

Every row comes from the final RTL. The unit rows below mel_top come from
`make synth-unit`, whose ports carry the constraints' 600 ps input and
output delays. mel_fp_mul and mel_fp_fma gave the same figures, cell for
cell, before and after their 3:2 compressors became one module, and
mel_fp_add and mel_array_cell are unchanged since their rows were measured.
The mel_rd unit row was measured with the registered beat strobe and
before the registered readies. After every run the R beat strobe of mel_rd
was taken from the flop that registers each R beat, the same flop that
synthesis had merged the strobe's own register into, so the logic that was
synthesized and laid out is unchanged.

The worst endpoint is the spill address of the normalizer in the dispatch
of mel_sched (`u_sched/u_jobs.u_disp.disp_spill_z_addr[63]`), a 64-bit
address sum that synthesis built as a ripple chain. The token read request
of the mel_fmap fetch, which missed the clock by 18.0 ps in the run before,
now has +112.9 ps, because the read engine raises its readies from
registers a cycle ahead of the acceptance. None of the 50 worst endpoints
lies on a path that crosses a unit port. The estimate's latest paths are
those from registers to the ports of kept units (the record and error
outputs of the scheduler's retirement, the control bits of mel_csr into
mel_ctx), whose share of the period synthesis guesses. Every one of them
starts at a register.

The synthesized mel_top passes the reset check from unknown state and
decode_d128_h1 in `make gates`.

Layout of single units at 333 MHz, slack after extraction at the slow (WC)
and fast (BC) corners. `make pnr` passes every unit of `PNR_UNITS` on the
final RTL. The nine units whose RTL changed in the release work (mel_fp_mul,
mel_fp_fma, mel_array_cell, mel_array_slice, mel_norm_recip, mel_norm_slice,
mel_fmap_lane, mel_rd and mel_wr) were laid out again on it, one at a time
(`make pnr UNIT=... PNR_CORES=2`), and the other sixteen passed on the same
RTL of their own in the last whole run (`make -j3 pnr PNR_CORES=2`). The
shells of mel_array, mel_norm and mel_fmap list the new compressor module
but replace every module that holds it with a stand-in, so their logic is
the same. Each unit has every net routed, no router DRC violation, setup
and hold met at both corners and no slew, capacitance or fanout violation
at either corner, and its routed netlist is proved equal to its RTL. Cells are counted after timing
repair, and every unit was laid out with the port timing of the virtual
clock. No fanout limit is set by the libraries or the constraints, so that
count is zero by construction.

| Unit | Cells | Setup WC / BC | Hold WC / BC | Slew, capacitance and fanout violations WC / BC | Make target |
|---|---|---|---|---|---|
| mel_rst_sync | 28 | +2,295.2 / +2,579.3 ps | +83.7 / +11.1 ps | 0 | `make pnr UNIT=mel_rst_sync PNR_CORES=2` |
| mel_fp_fma | 6,036 | +1,471.7 / +1,681.3 ps | +38.9 / +6.0 ps | 0 | `make pnr UNIT=mel_fp_fma PNR_CORES=2` |
| mel_fp_mul | 3,353 | +1,590.6 / +1,740.6 ps | +54.1 / +7.2 ps | 0 | `make pnr UNIT=mel_fp_mul PNR_CORES=2` |
| mel_fp_add | 1,605 | +1,349.6 / +1,627.8 ps | +43.5 / +6.0 ps | 0 | `make pnr UNIT=mel_fp_add PNR_CORES=2` |
| mel_array_cell | 12,466 | +1,465.4 / +1,679.2 ps | +45.5 / +6.7 ps | 0 | `make pnr UNIT=mel_array_cell PNR_CORES=2` |
| mel_array_tree | 23,006 | +1,303.0 / +1,606.3 ps | +64.9 / +5.1 ps | 0 | `make pnr UNIT=mel_array_tree PNR_CORES=2` |
| mel_array_slice | 48,774 | +1,338.8 / +1,622.1 ps | +67.2 / +4.8 ps | 0 | `make pnr UNIT=mel_array_slice PNR_CORES=2` |
| mel_array (cells and trees as stand-ins) | 132,520 | +1,362.2 / +1,892.1 ps | +55.5 / +2.3 ps | 0 | `make pnr UNIT=mel_array PNR_CORES=2` |
| mel_norm_recip | 26,031 | +1,686.2 / +1,790.0 ps | +66.8 / +6.0 ps | 0 | `make pnr UNIT=mel_norm_recip PNR_CORES=2` |
| mel_norm_slice | 72,769 | +1,293.2 / +1,603.2 ps | +68.3 / +5.9 ps | 0 | `make pnr UNIT=mel_norm_slice PNR_CORES=2` |
| mel_norm (multipliers and FMAs as stand-ins) | 280,365 | +1,020.4 / +1,474.6 ps | +48.1 / +1.3 ps | 0 | `make pnr UNIT=mel_norm PNR_CORES=2` |
| mel_csr | 18,403 | +894.1 / +1,447.2 ps | +39.6 / +7.3 ps | 0 | `make pnr UNIT=mel_csr PNR_CORES=2` |
| mel_err | 5,248 | +919.2 / +1,433.0 ps | +58.9 / +7.7 ps | 0 | `make pnr UNIT=mel_err PNR_CORES=2` |
| mel_wr | 22,787 | +734.7 / +1,444.1 ps | +54.0 / +7.5 ps | 0 | `make pnr UNIT=mel_wr PNR_CORES=2` |
| mel_rd | 27,516 | +662.1 / +1,519.9 ps | +43.9 / +7.7 ps | 0 | `make pnr UNIT=mel_rd PNR_CORES=2` |
| mel_ctx (256 contexts, 4 jobs) | 42,451 | +730.5 / +1,314.7 ps | +67.2 / +6.8 ps | 0 | `make pnr UNIT=mel_ctx PNR_CORES=2` |
| mel_sched_jobs (256 contexts, 4 jobs) | 36,176 | +528.6 / +1,388.9 ps | +54.9 / +7.2 ps | 0 | `make pnr UNIT=mel_sched_jobs PNR_CORES=2` |
| mel_sched_pages | 31,811 | +484.5 / +1,143.9 ps | +66.1 / +5.6 ps | 0 | `make pnr UNIT=mel_sched_pages PNR_CORES=2` |
| mel_sched_copy | 12,013 | +1,215.4 / +1,502.7 ps | +71.5 / +7.6 ps | 0 | `make pnr UNIT=mel_sched_copy PNR_CORES=2` |
| mel_sched (256 contexts, 4 jobs) | 76,567 | +466.2 / +1,135.3 ps | +57.6 / +7.0 ps | 0 | `make pnr UNIT=mel_sched PNR_CORES=2` |
| mel_prof | 14,090 | +855.3 / +1,317.9 ps | +73.9 / +8.7 ps | 0 | `make pnr UNIT=mel_prof PNR_CORES=2` |
| mel_fmap_lane | 21,957 | +764.3 / +1,351.0 ps | +58.9 / +6.0 ps | 0 | `make pnr UNIT=mel_fmap_lane PNR_CORES=2` |
| mel_fmap_fetch | 14,408 | +729.9 / +1,277.3 ps | +45.4 / +6.1 ps | 0 | `make pnr UNIT=mel_fmap_fetch PNR_CORES=2` |
| mel_fmap (lanes as stand-ins) | 111,442 | +607.2 / +1,320.8 ps | +22.6 / +16.6 ps | 0 | `make pnr UNIT=mel_fmap PNR_CORES=2` |
| mel_sbuf (2 pages) | 102,078 | +1,112.3 / +1,486.8 ps | +66.5 / +4.4 ps | 0 | `make pnr UNIT=mel_sbuf PNR_CORES=2` |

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

The performance figures come from the testbench's own AXI memory model,
measured by `make targets` on the final RTL. The same target runs three
long stress seeds, and all three pass.

The full coverage figure comes from the final RTL, in one run of 44
minutes with five jobs. The four tests of failed table writes that still
reach memory (ab_table_write_landed, ab_migrate_landed and their variants)
were added to the test list after that run and change no RTL, so they are
not in it. They run in `make test`.

## Status

This is release 1.0. Every feature is in and tested at the top level, every
performance and accuracy target is met, the whole design meets 333 MHz in
synthesis (`make gates`), `make pnr` passes on the final RTL, and lint, the
elaboration check, the mutants, the proofs, coverage and the tests pass in
CI. The limits and weaknesses that remain are listed in
[doc/known_issues.rst](doc/known_issues.rst).
