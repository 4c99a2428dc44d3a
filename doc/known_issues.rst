Known issues
============

Every item below is open. A release needs all features, every target met,
``make pnr`` passing and no known data corruption or hang, so the block is
not yet a release. No test is listed as a known failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 333 MHz missed in the whole design
     - ``make gates`` on the final RTL times the synthesized mel_top
       (3,186,750 cells) with its buffer trees in place at -225.3 ps of
       worst setup slack and -7,744 ps of total negative slack, and
       synthesis's own layout estimate misses by 3.9 ps. Four paths miss.
       The token group address of the mel_fmap fetch adds a 64-bit offset
       to its registered base in one cycle (-225.3 ps, and the whole
       estimate miss). In mel_array the row-tile compare of the sum stage
       selects the carried sum of all 16 columns (512 loads) ahead of the
       alignment of the row-tile adders (-182.7 ps); the select could come
       from per-column register copies formed a stage earlier. The next
       descriptor address of mel_csr adds the ring head to the 58-bit base
       in one cycle (-62.1 ps), and the leading-zero count of an adder of
       the mel_norm denominator tree misses by 12.6 ps. The run before, on
       the earlier FMA, gave -439.2 ps and -1,884,406 ps, with the FMA of
       the array cells worst. Since then the FMA was rebuilt (design
       notes, section Fused multiply-add) and the table-write address of
       mel_ctx, the output address step of mel_sched_pages, the fill and
       spill addresses and the descriptor address of mel_csr were moved
       into registers ahead of their queues. Three whole-design runs were
       made, and the four paths above were not mended after the last.
   * - Larger FMA
     - The rebuilt mel_fp_fma takes 570.6 um2 (4,012 cells) in
       ``make synth-unit`` against 466.1 um2 (3,324 cells) before, and
       mel_array_cell 1,091.8 um2 against 989.9 um2. Registers take 48 um2
       of the growth (693 against 528), chiefly the complement of the sum
       (75 bits) beside the sum and the kept select copies, and the prefix
       tree and the wide shifters most of the rest. Over the 256 array
       cells it adds about 26,000 um2.
   * - Macros timed at one corner
     - The ASAP7 memory macros have typical libraries only (0.7 V, 25 C),
       so paths into and out of them mix slow cells with typical macros.
   * - Flop arrays above 4,096 bits
     - The 16 pending table entries of mel_ctx (4,368 bits) are flops,
       because the write data, the copy into the cache and the read port
       can each take one in the same cycle. The z store of mel_norm (eight
       pages of 8 x 512 bits) is flops, because a page is cleared whole in
       one cycle.
   * - mel_fmap misses hold at BC
     - mel_fmap laid out whole at full size (387,581 cells after repair,
       448 fakeregfile_64x64 macros) routes every net with no DRC
       violation and meets setup at both corners (+459.6 / +1,243.4 ps)
       and hold at WC (+18.2 ps), but misses hold at BC by 6.4 ps
       (-46.2 ps in all), because its long wires came out up to 11 ps below
       the estimate that hold repair works from. This is its second
       attempt, with the skew limit of mel_ctx and mel_sbuf and 25% core
       utilization. The first, at 40% and without the limit, had a
       339 ps tree skew and was stopped in global routing with 334,002
       tracks of overflow and -106.9 ps of hold left. Its routed netlist
       has not been checked for equivalence, because ``make pnr`` stops at
       the report check. A third run that repaired hold to 20 ps instead of
       5 ps ended at -4.4 ps at BC, and its setting was not kept. mel_fmap_stream and mel_fmap_map are laid out
       only within it.
   * - Ports timed with one tree latency for both corners
     - The constraints give the virtual clock of the ports one source
       latency, the 500 ps taken for the mel_top tree at WC, and the
       router builds the tree of each unit to it. At BC the tree reaches
       the registers at about half that latency, so input paths are
       timed at BC as if launched 260 ps late, and the output min delay
       carries the same gap. Hold at the ports is therefore checked in
       full only at WC, and a unit whose own tree is longer than 500 ps
       still pads its input paths for the difference at WC.
   * - Parts not laid out
     - mel_top whole (3,186,750 cells in the last whole-design synthesis),
       which leaves its own logic between the units unplaced, mel_sbuf at
       eight pages, the array whole (its cells and trees are laid out alone
       and in the slice, its own logic with stand-ins for them), and
       mel_fmap whole, above.
   * - Full coverage run outside CI
     - CI runs ``make coverage-ci``, the unit tests and two short
       top-level tests of the default build (98.0% of lines, 97.9% of
       branches). The full ``make coverage`` builds all seven top-level
       configurations and runs every top-level test, which in Verilator
       take four to twelve times as long as in ``make test``, so it is left
       out of CI. top_migrate_starve runs there at 128 tokens a job
       instead of 512, because at full length it ran past an hour. No full
       run has finished, so no full figure exists. The last one had not
       finished after two hours with ``JOBS`` = 3, of which about 100
       minutes went to compiling the seven top-level configurations, and
       the shortened top_migrate_starve had then run for 30 minutes. Nine
       of 98 top-level tests had passed and none had failed when it was
       stopped to free the machine for layout.
   * - CI time on a two-core machine
     - The last ``.ci/run`` on a clean clone, held to two cores with an
       empty home folder on a machine that other jobs shared, passed in
       97 minutes of wall time, within the 120 minutes that CI allows but
       above the 90 minutes aimed at. Its processes took 163 minutes of CPU
       time (293 before the lint, coverage and ordering changes), 1.69 cores
       on average out of its two. ``make lint`` took 780 s,
       ``make elab`` 19 s, ``make mutants`` 532 s, ``make formal`` 1,169 s,
       ``make coverage-ci`` 1,062 s and ``make test`` about 2,240 s, and
       ``build/`` never held more than 868 MB (sampled every 30 s).
       ``make test`` runs all 235 tests in the simulator and is the largest
       share. In ``make coverage-ci`` the top-level build (76 s of
       verilation, 886 s of compile) is the longest step.
   * - Formal proofs bounded
     - The context cache is proved to 12 cycles, the write engine to 11 and
       its copy client to 10, mel_rd to 9 with every client and to 11 with
       the FILL and COPY clients, and mel_sched to 13 with four jobs and to
       16 with two (20 in ``make formal-deep``). Entry reuse, the first page
       setup, a shared context and a MIGRATE copy read lie within these
       depths. The cap of eight FILL and COPY bursts (reached at step 13), a
       due copy (step 14) and a page set up again after its release (step
       21) lie beyond every proof, so they are checked only by their
       assertions in simulation. A MIGRATE that moves state takes several
       hundred cycles and is left to the unit tests.
   * - One migration at a time
     - The copy engine serves one MIGRATE at a time through its two buffer
       halves. Several heads of that migration are in flight at once, and
       other MIGRATE commands wait their turn.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
   * - Overlapping A and B areas of one context not tested
     - The specification states what is read and written when software
       overlaps the areas of a context. mig_overlap and mig_overlap_d128
       cover a MIGRATE onto its source area at a shifted offset, but no
       test overlaps the A and B areas of one context.
   * - Two single-port macro shapes never chosen
     - The least-area rule of mel_ram_1p never picks fakeram7_64x256 or
       fakeram7_256x256 for any shape, so their two instance branches are
       never elaborated.
   * - Assertions before the first clock edge in Verilator
     - Verilator has no unknown state, so with a random start an internal
       reset that starts low sees no falling edge, and the flops keep their
       random values until the first rising edge. Assertions without a reset
       qualifier (the collision check of mel_ram_1r1w, the burst alignment
       check of mel_top) then fire at that edge. Coverage runs start from
       zero, and ``make test`` keeps the random start in the simulator.
