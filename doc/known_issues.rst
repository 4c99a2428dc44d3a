Known issues
============

Every item below is open. A release needs all features, no known data
corruption or hang, and every target met, so the block is not yet a
release.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - A state read error breaks an operand slot count in mel_fmap
     - top_fault_write_error_seed268 fails, and so does state_read_error
       when run with seed 231 instead of its registered seed. In both, a
       two-head job at d = 64 gets SLVERR on one line of head 1's state,
       and from that job's failure to the end of the run the mel_fmap
       assertion a_slots of page 2 fires on every cycle. Records, states
       and outputs still match the reference model. The fault follows the
       memory timing of the seed, not the random start state, and the same
       tests pass with their other seeds.
   * - Migrations starve under the prefill load
     - In the reconfiguration run (``make targets``, target_reconfig) the
       prefill contexts lose 0.58% against the load alone, within the 1%
       target, but the eight migrations posted during the load finish
       99,186 cycles after it. Every page is held by a head for about
       250,000 cycles, so a copy gets a page only where heads finish, and
       the bounded wait of four grants gives it about two pages there. The
       first measurement, which waited for the migrations as part of the
       load, gave 5.22%. Finishing migrations inside such a load needs a
       page share for copies, which the page rules do not give yet.
   * - Full design not synthesized, timed or laid out
     - ``make synth`` has not been run on mel_top, and ``make pnr`` has no
       flow yet. Only the FP32 primitives, one array cell, one readout
       tree, mel_rd, mel_wr and mel_err were synthesized and timed, and the
       RAM wrapper has no mapping to the ASAP7 macros yet.
   * - Long paths not yet timed
     - A read of the RTL found paths that have not been synthesized and may
       need a register at 333 MHz: the start choice in mel_sched, which
       selects a job, reads its cached context fields through a 64-way
       select, checks them and feeds the per-context blockers in one cycle;
       the dispatch choice, which computes four 64-bit addresses in the
       same cycle; the admission checks with the same-cycle profile
       answer; and the R-channel ID lookup of mel_rd, two chained selects
       from the port.
   * - mel_ctx timed with an assumed RAM
     - mel_ctx synthesized alone meets 333 MHz with 174 ps of setup slack,
       but its RAM wrapper was a black box with assumed pin times. The
       closest path in the layout estimate of synthesis (42 ps) runs from
       the read-beat port to the read enable of a RAM copy, which drops a
       read that meets a write of the same line. It has to be timed again
       against the register file macro.
   * - Pending table entries held in flops
     - The 16 new entries that mel_ctx holds per job for its table writes
       (4,368 bits) are flops, not a RAM, because the write data, the copy
       into the cache and the read port can each take one in the same
       cycle.
   * - Units above the size guide
     - mel_sched_jobs, mel_fmap and mel_norm each hold 690 to 850 lines of
       logic, past the 600 at which a unit is split.
   * - Migration tests ahead of the copy buffer
     - mig_read_error, mig_read_error_d128 and mig_write_error_h32 fail
       because a failed copy still faults the context and writes the table.
       mig_reset_fill, mig_delete_fill and mig_reset_commit fail because a
       RESET or DELETE does not yet abort an older MIGRATE. They are listed
       in ``dv/tests/known_failures.list`` until the copy buffer lands.
   * - Migration page rule checked by assertion only
     - That a copy never takes the last free page while a head with tokens
       waits, except after four grants, is checked by assertions in
       mel_sched and by the completion time of migrations, not by a
       scoreboard.
   * - Coverage not in CI
     - ``make coverage`` builds every test in Verilator and checks 90% of
       lines and branches, but it does not pass yet. The csr, err and prof
       unit testbenches report a failure after passing in Verilator, and
       the top-level testbench takes over 20 minutes to compile there, so
       no top-level figure has been taken. The units measured so far reach 94.2% of lines and
       97.5% of branches. CI runs lint, tests, the elaboration check, the
       mutants and the formal proofs, but not coverage.
   * - Formal proofs bounded and partial
     - The context cache is proved to 12 cycles and the write engine to 11
       cycles, with two jobs. The FIFO is proved unbounded. mel_rd,
       mel_prof and mel_sched have no proofs yet.
   * - Assertions that restate their logic
     - Some mel_sched assertions (pass start and spill strobes against the
       receivers' ready, one page grant per cycle, profile acquire on a
       committed slot) check a condition that the logic beside them already
       forces, so they can fail only after that logic changes.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
   * - Coverage testbenches in Verilator
     - The csr, err and prof unit testbenches print a failure after passing
       when run in Verilator, because the code after ``$finish`` still runs
       there.
   * - Operand slot assertion fires under bus errors
     - In the stress runs stress_1 (seed 301), j4_stress (seed 314),
       stress_long_1 (seed 81) and stress_long_2 (seed 82) the assertion
       a_slots of mel_fmap reports a broken operand slot count for one
       page, soon after jobs with injected state, z and input read errors
       start, and keeps firing. States, outputs and records still match
       the model. The four runs are listed as known failures.
   * - Older descriptor halted after a descriptor read error
     - In stress_2 (seed 302) a read error on the descriptor at index 3 of
       ring 1 makes the job at index 2, which was fetched ahead of it,
       complete with SQ_HALTED instead of running. Only younger
       descriptors may be halted. stress_2 is listed as a known failure.
