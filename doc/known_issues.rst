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
   * - Reconfiguration target missed
     - The prefill load with a profile commit every 2,000 cycles and eight
       context migrations takes 5.22% more cycles than the load alone,
       against a limit of 1% (``make targets``, target_reconfig). The same
       run with the commits and no migrations (``+migrations=0``) loses
       nothing (-0.02%), so the loss comes from the migration copies. Where
       the copies cost the array its time has not been found.
   * - Full design not synthesized, timed or laid out
     - ``make synth`` has not been run on mel_top, and ``make pnr`` has no
       flow yet. Only the FP32 primitives, one array cell and one readout
       tree were synthesized and timed. Synthesis refuses the flop array of
       the mel_ctx line fields (17,472 bits) as a memory over its
       4,096-bit limit, and the RAM wrapper has no mapping to the ASAP7
       macros yet.
   * - Admission path not timed
     - In mel_sched the descriptor select, the admission checks and the
       same-cycle profile answer form one combinational path that has not
       been synthesized and may need a pipeline stage at 333 MHz.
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
   * - mel_fmap above the size guide
     - mel_fmap holds about 685 lines of logic after the fetch path was
       split out; the operand stream is the next candidate to split.
