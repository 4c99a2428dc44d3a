Known issues
============

Every item below is open. A release needs all features, every target met,
``make pnr`` passing and no known data corruption or hang. Releases 1.0 and
1.1 met all of these.
No test is listed as a known failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Larger FMA
     - The rebuilt mel_fp_fma took 570.6 um2 (4,012 cells) in
       ``make synth-unit`` against 466.1 um2 (3,324 cells) before, chiefly
       the complement of the sum, the kept select copies, the prefix tree
       and the wide shifters. The compressor tree and kept prefix adder of
       the product sum then took it to 608.6 um2 (4,476 cells). The slice
       products, each 24-by-4 slice summed in kept compressors and its own
       prefix adder, now take mel_fp_fma to 703.9 um2 (5,730 cells),
       mel_fp_mul from 288.1 to 381.0 um2 (2,188 to 3,375 cells) and
       mel_array_cell from 1,183.0 to 1,464.6 um2. The whole design grew
       from 856,915 to 937,234 um2 (3,650,480 to 4,730,049 cells) in
       ``make gates``, chiefly in the 256 array cells. A partial product
       written as a product was built as a ripple chain of full adders
       that missed the clock by up to 171.0 ps behind the broadcast
       operands.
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
   * - Flop arrays above 4,096 bits
     - The 16 pending table entries of mel_ctx (8,016 bits, since an entry
       holds the area and run of every head of a ring) are flops,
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
       carries the same gap. Hold at the ports, and removal at the reset
       port, are therefore checked in full only at WC, and a unit whose
       own tree is longer than 500 ps still pads its input paths for the
       difference at WC.
   * - Parts not laid out
     - mel_top whole (4,731,771 cells in the last whole-design synthesis),
       mel_sbuf at eight pages, and mel_array, mel_norm and mel_fmap whole.
       Their product modules are laid out alone and in the slices, and
       their own logic with stand-ins for the product modules. The logic
       of mel_top between the units stays unplaced, so the reset net from
       the synchronizer to the units is timed only in synthesis, without
       its buffer tree.
   * - Formal proofs bounded
     - The context cache is proved to 12 cycles in ``make formal`` and to 17
       in ``make formal-deep``, which CI does not run. The write engine is
       proved to 11 cycles and its copy client to 10, mel_rd to 9 with
       every client and to 11 with the FILL and COPY clients. A reduced
       build of mel_rd, with four entries, a cap of two and a copy turn of
       two, is proved to 13 cycles for the cap, the copy turn and entry
       reuse, and to 12 for every property in ``make formal-deep``. It
       reaches the cap and a due copy at step 7 with all five clients, and
       a due copy at step 8 with three.
       In the shipped build of mel_rd the cap of eight FILL and COPY bursts
       (reached at step 13) and a due copy (step 14) lie beyond every proof,
       so they are checked there only by their assertions in simulation. No
       mel_rd proof is unbounded. mel_sched is proved without a bound, by
       induction in builds of four jobs and of two, so its page setup, page
       reuse, waiting entries of one context and MIGRATE lie within the
       proof. No scheduler cover reaches a MIGRATE that moves state, which
       takes several hundred cycles, so that case is shown by the unit
       tests. An entry that takes a page after waiting for an older entry of
       its context is first reached at step 37, in the steered cover run of
       ``make formal-deep``. The order of the records of one context is proved
       by the same induction, for every entry but one refused at admission
       or aborted before its start, which the design lets give its record at
       once. The scheduler unit tests (sched_record_order_1 and _2) check
       that order as well, and the scoreboard checks it at the record
       writes of every top-level test.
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
   * - Features of later releases not built
     - A chunked parallel prefill path, BF16 spill of idle states with
       stochastic rounding and head dimension 256 are not in the RTL.
   * - A snapshot holds its head for the read-out
     - After the pass of a snapshot token the head's page waits until its
       state has been read out, 1,032 beats at d = 128, while other heads
       keep the array busy. Prefill on ring contexts is not held to the
       prefill target. On the prefill load with every context a ring of 10
       (target_prefill_ring in ``make targets``) the array is busy on
       85.47% of cycles against 98.13% on A/B contexts. Each head waits
       2,045 cycles on average at each of its eight snapshots, about twice
       the beats of a read-out because up to six pages read out at once on
       the one W channel, and 97% of the idle cycles fall while at least
       one head is held. The page cannot be handed to another head during
       the read-out, because the read-out reads that page and the held
       head's next pass continues from it. A handover after the read-out
       took 3,514 cycles on average in that run, more than the hold it
       would save, and the held head would then need a refill from its
       snapshot area.
   * - Heads idle beside a snapshot
     - In the same run 255,643 of the 356,416 idle cycles fell while six
       or seven heads were in mid-job and not held by a snapshot, although
       one head alone can issue a pass every 64 cycles. The design notes
       say that other pages keep the array busy during a read-out, so
       something else holds those heads back. It was found from the
       testbench's view of passes and records and not traced in the RTL.
   * - Ring proofs bounded
     - The first table write that changes a line of the context cache is
       reached at step 16, beyond the 12 cycles of ``make formal``. The bmc
       run of ``make formal-deep`` (``mel_ctx_deep``, 17 cycles) passed in
       26.5 minutes on one core, so the bounds of the cached current areas
       and runs and the rule that they change only on an OKAY table write
       are proved through that first update. Later updates are checked
       only in simulation, and the deep run is not part of CI. The deep
       scheduler cover of the page handoff was reached at step 37 on the
       scheduler before ring contexts were added and has not been run
       since.
   * - One mutant killed only by an assertion
     - M40 (the snapshot count of a page) is killed by the assertion
       ``a_snapshot_count`` of mel_sched_pages while the scheduler
       testbench's own checks pass. No port shows the fault, because the
       page checks for its last token before a due snapshot.
   * - Fetch monitor tolerances
     - The fetch monitor lets a register write or bus response reach the
       fetch path within 8 cycles, a figure that the interface does not
       give, and in the stress tests only 31 of 204 fetches had exactly
       one ring allowed, so there the check is loose. It also takes a
       write of CTRL to reach every ring at once, which the interface
       does not state.
   * - Unit tests taken from coverage in CI
     - ``.ci/run`` takes the unit tests that passed under coverage from the
       coverage record, so in CI those tests run only in Verilator, in two
       states and from zero, and not in the simulator's four states.
       ``make test`` alone runs them in the simulator. The tests that start
       from a random state are left out of the record and run in the
       simulator in CI as well.
   * - Split of mel_fmap not proved
     - mel_fmap was split into mel_fmap and mel_fmap_prep with no intended
       change in any cycle. The fmap unit tests and the top-level tests
       pass on the split RTL, but a Yosys miter of the old and new
       mel_fmap (equiv_induct on 18,944 points left after equiv_struct)
       did not finish, so the split is not proved equal to the RTL before
       it.
   * - E4M3 widening written twice
     - The exact E4M3-to-FP32 widening is a function in mel_fmap_map (for
       the lanes of q and k) and again in mel_fmap_v. One function in
       mel_pkg could serve both.
   * - One code expected for a job with several errors
     - The interface leaves free which error code a job or MIGRATE that
       meets several errors carries. The reference model picks one by rank
       (state read, token input read, state write, output write, and a
       job's own error before a failed write of its FAULTED entry), and
       the scoreboard compares the record with it. A test that gave one
       job errors of two codes at random times could therefore fail on a
       code that the interface allows. Only fault_write_error gives one
       job errors of two codes, a state read error and then a failed
       write of its FAULTED entry.
   * - Scheduler proof without pairs
     - The scheduler proof takes descriptors without EXT, with a lemma
       that admission then holds no pair and drops no entry. With EXT free
       its two induction tasks ended undecided at depth 3, so the
       admission of pairs, the take-over of an entry and its drop are
       checked by the csr, sched and top-level tests and by assertions,
       not by the proof.
   * - Simulator restarts
     - On a loaded machine the simulator now and then restarts a run behind
       a fault of its own and then runs it far slower. In one two-core CI
       run top_slverr_last_state_write_32 reached its CPU limit of 600 s
       that way, and passed in 22 s on a second try. The test runner runs
       a test that failed after such a restart once more and counts only
       that run, and it prints the first outcome (see tools/README.rst).
   * - Tests and builds outside CI
     - To keep ``.ci/run`` within 60 minutes on two cores, 18 top-level
       tests run only in ``make targets``: stress_2, stress_3 and
       random_traffic_2, which are further seeds of tests in CI, and the
       decode, cmd_sequence and reset_traffic tests of the five test
       builds, whose tests of the same name run in CI on the shipped
       build. The Verilator build of the top-level testbench and its two
       runs from zero state left ``make coverage-ci`` as well, because they
       reached no point that the unit tests miss, so only ``make coverage``
       builds mel_top in Verilator now.
