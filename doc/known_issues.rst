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
       flow yet. Only the FP32 primitives, one array cell and one readout
       tree were synthesized and timed, and the RAM wrapper has no mapping
       to the ASAP7 macros yet.
   * - Long paths not yet timed
     - A read of the RTL found paths that have not been synthesized and may
       need a register at 333 MHz: the start choice in mel_sched, which
       selects a job, reads its cached context fields through a 64-way
       select, checks them and feeds the per-context blockers in one cycle;
       the dispatch choice, which computes four 64-bit addresses in the
       same cycle; the admission checks with the same-cycle profile
       answer; the table-write address of mel_ctx, which reaches the
       burst split of mel_wr combinationally; the lookup and update ports
       of mel_ctx, which compare 64 tags after a 64-way select; the fault
       bit read (a 4,096-way select after a 64-way one); and the R-channel
       ID lookup of mel_rd, two chained selects from the port.
   * - Context lines held in flops
     - The 64 cached context entries of mel_ctx (17,472 bits) are flops
       with several wide read ports, not a RAM behind a wrapper, and
       synthesis refuses them as a memory above its 4,096-bit limit.
   * - Units above the size guide
     - mel_sched_jobs, mel_fmap, mel_ctx and mel_norm each hold 690 to 850
       lines of logic, past the 600 at which a unit is split.
   * - Tests not yet written
     - top_reset_recovery (a reset aimed between a table write and its
       record), top_migrate_starve (a migration under the full prefill
       load at the top level), top_fault_write_error (a failed FAULTED
       write at the top level), and the array busy figure of a d = 64
       prefill. The first three cases are covered by the protocol model
       and by unit tests of mel_sched and mel_ctx.
   * - Migration page rule checked by assertion only
     - That a copy never takes the last free page while a head with tokens
       waits, except after four grants, is checked by assertions in
       mel_sched and by the completion time of migrations, not by a
       scoreboard.
   * - Coverage run does not pass
     - ``make coverage`` runs in CI ahead of the tests and checks 90% of
       lines and branches, but it does not pass yet. The unit tests reach
       94.6% of lines and 96.9% of branches. The rd and wr unit testbenches
       do not compile since the copy clients were added to the package, and
       the top-level coverage build (229 MB of C++) has not yet been compiled
       to the end, so mel_rd, mel_wr and mel_top have no figure. The test
       plan lists the tests that fail in Verilator only.
   * - Formal proofs bounded and partial
     - The context cache is proved to 12 cycles and the write engine to 11
       cycles, with two jobs. The FIFO, mel_prof and the completion ring of
       mel_csr are proved unbounded. mel_rd and mel_sched have no proofs
       yet.
   * - Assertions that restate their logic
     - Some mel_sched assertions (pass start and spill strobes against the
       receivers' ready, one page grant per cycle, profile acquire on a
       committed slot) check a condition that the logic beside them already
       forces, so they can fail only after that logic changes.
   * - INVALIDATE takes a pin
     - INVALIDATE of one context pins its line while it runs, as the
       consistency protocol page states. The ALL form takes no pin.
   * - Burst split written twice
     - mel_rd and mel_wr each carry their own 4 KiB burst split, which one
       shared block could serve.
