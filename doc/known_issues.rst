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
   * - Whole design misses the clock
     - ``make gates`` misses 333 MHz by 72.9 ps (total negative slack
       -349.8 ps over nine endpoints) with the buffer trees in place, and
       synthesis's layout estimate meets it by 0.1 ps, against the aim of
       100 ps in both. The nine failing endpoints are pin counts of the
       mel_ctx cache lines (``u_ctx/u_lines.line_pins[8][5]`` and others
       of lines 8, 22, 26 and 30), all from ``u_ctx/u_lines.held[12]``.
       The path crosses two unbuffered nets of over 100 loads (the held
       flag and a select behind the line match) and ends in a carry chain
       of full adders in the pin count update. The same mel_ctx RTL had
       +220.5 ps in the run before, so synthesis built this path
       differently in the larger design. The estimate's
       latest paths run from the operand broadcast registers into the
       first stage of the multipliers: ``u_array/cell_v[405]`` to
       ``u_kv.s1_partial[5][27]`` of cell (2, 12) at +0.1 ps and
       ``u_norm/scale_recip[20]`` to ``g_scale[12].u_scale.s1_partial``
       at +6.6 ps, where one register drives a row or column of
       multipliers and the 24 by 4 partial product follows. mel_fmap has
       +51.2 ps. Neither was mended in this round. The mel_csr credit
       flags and the sum of the partial products, the latest endpoints of
       the run before (+14.9 ps and +10.5 ps), were mended and have
       +703.0 ps and no path among the estimate's latest.
   * - Larger FMA
     - The rebuilt mel_fp_fma takes 570.6 um2 (4,012 cells) in
       ``make synth-unit`` against 466.1 um2 (3,324 cells) before, and
       mel_array_cell 1,091.8 um2 against 989.9 um2. Registers take 48 um2
       of the growth (693 against 528), chiefly the complement of the sum
       (75 bits) beside the sum and the kept select copies, and the prefix
       tree and the wide shifters most of the rest. Over the 256 array
       cells it adds about 26,000 um2. The compressor tree and kept prefix
       adder of the product sum then took mel_fp_fma to 608.6 um2 (4,476
       cells), mel_fp_mul to 288.1 um2 (2,188 cells) against 259.8 um2
       (1,815 cells), and mel_array_cell to 1,183.0 um2, which adds about
       23,000 um2 more over the array cells.
   * - Larger adder
     - The mel_fp_add of near and far paths takes 164.2 um2 (1,329 cells)
       in ``make synth-unit`` against 129.1 um2 (984 cells) before, and
       mel_array_tree 2,532.7 um2 against 1,969.0 um2. Registers take
       5.8 um2 of the growth (165 against 145), chiefly the select copies,
       and the logic of the second path most of the rest. Over the 16 trees
       and 16 row-tile adders of mel_array it adds about 9,600 um2.
   * - Macros timed at one corner
     - The ASAP7 memory macros have typical libraries only (0.7 V, 25 C),
       so paths into and out of them mix slow cells with typical macros.
       At BC their pins keep the typical hold time of 50 ps, against
       11 ps for a register (DFFHQNx1), so a path into one needs some
       40 ps more delay there than a path between registers.
   * - Limits unchecked in the largest layouts
     - Hold repair after global routing came after the last repair of slew
       and capacitance, and in earlier layouts some of its buffers drove
       register file data pins past the 320 ps slew limit of the cell
       libraries (58 buffer outputs in ``make pnr UNIT=mel_fmap
       PNR_CORES=4``, by up to 171 ps, and 4 in ``make pnr UNIT=mel_prof
       PNR_CORES=4``, by up to 42 ps). The design is now repaired again
       after hold repair, and the report check fails a unit on any slew,
       capacitance or fanout violation at either corner. mel_prof, laid
       out again, has none, and neither has any other unit laid out again
       (the Layout table of the README). mel_fmap and mel_norm were not laid
       out again under the check, so whether the repair clears the violations
       of mel_fmap, and what it costs its hold, is not known.
   * - Flop arrays above 4,096 bits
     - The 16 pending table entries of mel_ctx (4,368 bits) are flops,
       because the write data, the copy into the cache and the read port
       can each take one in the same cycle. The z store of mel_norm (eight
       pages of 8 x 512 bits) is flops, because a page is cleared whole in
       one cycle.
   * - Ports timed with one tree latency for both corners
     - The constraints give the virtual clock of the ports one source
       latency, the 500 ps taken for the mel_top tree at WC, and the
       router builds the tree of each unit to it. At BC the tree reaches
       the registers at about half that latency, so input paths are
       timed at BC as if launched 260 ps late, and the output min delay
       carries the same gap. Hold at the ports is therefore checked in
       full only at WC, and a unit whose own tree is longer than 500 ps
       still pads its input paths for the difference at WC.
   * - Layouts not repeated on the final RTL
     - mel_fmap and mel_norm hold the multiplier and the FMA, and their
       README figures come from the RTL before the kept prefix nodes of the
       compound adder, the compressor tree of the multiplier and the product
       sum that the multiplier and the FMA now share, and for mel_fmap also
       before the token group address of the fetch was split in two halves.
       Each is about 400,000 cells and must be laid out alone on the machine,
       and neither was laid out again for lack of time (a run of mel_fmap
       on the final RTL reached global routing in 25 minutes on an idle
       machine and was stopped there). Every other unit of
       ``PNR_UNITS`` was laid out on the final RTL and passes (the Layout
       table of the README). mel_norm was laid out once after the prefix
       node change (``make pnr UNIT=mel_norm PNR_CORES=2``, 422,207 cells,
       setup +438.4 / +1,261.6 ps and hold +40.2 / +1.2 ps at WC / BC,
       every net routed, no DRC violation, slew not checked), but its
       equivalence proof ended undecided when its time ran out on a loaded
       machine, which counts as a failure. mel_fmap after the same change
       was stopped by the memory limit of the machine in global routing
       once, and a second run was stopped to free the machine. So
       ``make pnr`` has not passed whole on the final RTL.
   * - Parts not laid out
     - mel_top whole (3,657,200 cells in the last whole-design synthesis),
       which leaves its own logic between the units unplaced, mel_sbuf at
       eight pages, and the array whole (its cells and trees are laid out
       alone and in the slice, its own logic with stand-ins for them).
   * - Full coverage measured on earlier RTL
     - The full ``make coverage`` ran all 233 tests, every one passing, and
       reached 98.5% of lines and 98.2% of branches, but on the RTL before
       the last timing changes (the mel_csr credit, work flags and counter
       clear, and the product sum shared by the multiplier and the FMA). It
       took six parts continued with ``RESUME=1`` on a shared machine.
       top_long_2048 timed out twice there at 1,080 s, three times its
       limit, while the load on the eight cores was 30 to 70, and passed in
       919 s with its limit raised tenfold once the load fell. Test limits
       were wall time then, and they now count CPU time.
   * - CI time
     - CI aims at 60 minutes on two cores and 30 on eight. On the final
       code, ``.ci/run`` on a clean clone with an empty home folder passed
       on eight cores in 2,802 s (46.7 minutes), on a machine that a layout
       run and a coverage run shared at a load of 15 to 21: ``make lint``
       198 s, ``make elab`` 9 s, ``make mutants`` 248 s, ``make formal``
       952 s, ``make coverage-ci`` 590 s and ``make test`` (242 tests) the
       remaining 805 s or so. No two-core run was made on the final code.
       The last two-core run that passed took 97 minutes of wall time and
       163 minutes of CPU time, before ``make lint`` ran Verilator on the
       two shipped builds only (rtl/mel.f and the macro build), which saves
       about 700 s of CPU time, and before each simulator run was held to
       one build thread. Measured alone on two cores of a loaded machine,
       ``make formal`` took 1,550 s of CPU time in 2,671 s, because its
       longest proofs run alone at its end, and ``make coverage-ci`` took
       2,172 s of CPU time, 1,078 s of it the C++ compile of the top-level
       build. CI needs about 150 minutes of CPU time, so two cores need
       about 75 minutes even when neither idles. Two clean-clone runs on
       eight cores ran ``make test`` beside the other steps, but at a load
       of 47 to 72 tests ran past their wall-time limits, so both were
       stopped and ``.ci/run`` still runs one step at a time.
   * - Formal proofs bounded
     - The context cache is proved to 12 cycles, the write engine to 11 and
       its copy client to 10, mel_rd to 9 with every client and to 11 with
       the FILL and COPY clients. A reduced build of mel_rd, with four
       entries, a cap of two and a copy turn of two, is proved to 13 cycles
       for the cap, the copy turn and entry reuse, and to 12 for every
       property in ``make formal-deep``. It reaches the cap and a due copy at
       step 7 with all five clients, and a due copy at step 11 with three.
       In the shipped build of mel_rd the cap of eight FILL and COPY bursts
       (reached at step 13) and a due copy (step 14) lie beyond every proof,
       so they are checked there only by their assertions in simulation. No
       mel_rd proof is unbounded. mel_sched is proved without a bound, by
       induction in builds of four jobs and of two, so its page setup, page
       reuse, waiting entries of one context and MIGRATE lie within the
       proof. No scheduler cover reaches a MIGRATE that moves state, which
       takes several hundred cycles, so that case is shown by the unit
       tests. No trace yet shows an entry taking a page after waiting for an
       older entry of its context, because the deep cover run for it has
       not been finished.
   * - One migration at a time
     - The copy engine serves one MIGRATE at a time through its two buffer
       halves. Several heads of that migration are in flight at once, and
       other MIGRATE commands wait their turn.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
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
