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
     - ``make synth`` reads the macro build and stops at the context line
       store of mel_ctx (17,472 bits), which synthesis refuses as a memory.
       The units of the datapath were synthesized one by one
       (``make synth-unit``) at the slow corner. ``make pnr`` lays out only
       the units listed in the README, and the array only as a slice.
   * - Units that miss 333 MHz in synthesis
     - mel_fmap misses by 157 ps (total negative slack 56,826 ps), on the
       token request choice of mel_fmap_fetch, where the token counters set
       the wanted pages, a round-robin pick takes one, and the pick updates
       the counters and forms the request in the same cycle. A registered
       want vector would cut it. mel_norm misses by 10 ps (290 ps in all)
       between the first two stages of the z update FMA, which meet their
       clock when the FMA is synthesized alone.
   * - Gate-level run of mel_top not yet possible
     - ``make gates`` runs decode_d128_h1 and the reset check
       tb_mel_top_reset on the synthesized mel_top, but synthesis of mel_top
       stops at the context line store of mel_ctx. The same recipe passed on
       mel_sbuf (147,899 cells with 1,024 fakeregfile_64x64 macros), where
       sbuf_random_1, sbuf_reset and the reset check tb_mel_sbuf_reset ran on
       the netlist from unknown state
       (``make gates GATE_TOP=mel_sbuf GATE_TESTS="sbuf_random_1 sbuf_reset"``).
       A trial build with the context lines of mel_ctx held in RAM
       synthesized to 3,008,251 cells and passed both mel_top checks, the
       reset check in 92 s and decode_d128_h1 in 604 s.
   * - mel_prof does not route
     - Detailed routing of mel_prof, which holds 24 fakeregfile_128x64
       macros, leaves M4 spacing faults between the wires to the macro pins
       and the macro obstruction. The first attempt was stopped at 995
       violations after eight iterations, and the second, with every macro
       moved onto the M5 tracks, at 3,307 after five. The faults lie in the
       76 nm gap between each pin and the M4 obstruction of the macro.
       ``make pnr`` fails on this unit.
   * - Most units not laid out
     - The array is laid out only as mel_array_slice (two cells and the
       readout tree of one column, 42,546 cells after repair), because the
       full array holds 256 cells of about 8,700 cells each. mel_sched,
       mel_ctx, mel_rd, mel_wr, mel_fmap, mel_norm and mel_sbuf have not been
       laid out.
   * - Macros timed at one corner
     - The ASAP7 memory macros have typical libraries only (0.7 V, 25 C), so
       paths into and out of them mix slow cells with typical macros.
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
     - mel_sched_jobs and mel_ctx each hold more than 690 lines of logic,
       past the 600 at which a unit is split.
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
   * - Coverage not in CI
     - ``make coverage`` builds every test in Verilator and checks 90% of
       lines and branches, but it does not pass yet. The csr, err and prof
       unit testbenches report a failure after passing in Verilator,
       ctx_directed fails in Verilator only, and the top-level testbench
       takes over 20 minutes to compile there, so no top-level figure has
       been taken. The units measured so far reach 94.2% of lines and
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
   * - Burst split written twice
     - mel_rd and mel_wr each carry their own 4 KiB burst split, which one
       shared block could serve.
   * - Coverage testbenches in Verilator
     - The csr, err and prof unit testbenches print a failure after passing
       when run in Verilator, because the code after ``$finish`` still runs
       there.
