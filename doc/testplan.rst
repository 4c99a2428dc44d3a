Test plan
=========

Directed top-level tests
------------------------

These tests cover the rows of the design review. Each one runs the full
engine against the AXI memory model, and expected states, outputs and
records come from the reference model. Every test also checks that each
fetched descriptor yields exactly one record, that no select in memory
names an area with a failed or missing write, and that the cycle watchdog
does not fire. Errors are injected on the named transaction only.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - partial_heads
     - A 32-head context: one job over heads 0 to 15, one over heads 16 to
       31, then one over all heads.
     - States of all heads and every select and FRESH bit match the model.
   * - invalidate_younger
     - INVALIDATE, then INVALIDATE with ALL, each posted behind an older job
       and ahead of younger jobs of the same context that are already
       admitted.
     - Both complete. Each fence record follows the records of the older
       jobs, and the younger jobs match the model.
   * - out_of_order
     - A long and a short job in one CQ under random B latency.
     - Every record read at the tail is new, and the tail never passes an
       unwritten slot.
   * - record_write_error
     - SLVERR on one record write while other rings carry traffic.
     - The CQ halts, jobs of other rings complete, jobs holding credits in
       the halted CQ release their entries and references, and a profile
       commit to their slot retires.
   * - reset_traffic
     - A joint reset in mid-traffic, a quiesce followed by a reset, and a
       register access and a doorbell in the first cycle after each reset.
     - The table selects only fully written areas. No response of the
       earlier traffic is counted after reset.
   * - top_reset_recovery (not yet written)
     - A joint reset between the OKAY of a job's table write and its
       record write. The testbench resubmits the jobs after each context's
       last committed host tag.
     - No token is applied twice, and the final states match the model.
   * - profile_supersede
     - A commit, then two more commits to the same slot while a long job
       holds the old buffer.
     - The last commit becomes current within 32 cycles of the drain, no
       job reports the superseded version, and status shows the count.
   * - multi_ring
     - Jobs of head dimension 64 and 128 interleaved.
     - States and outputs match the model.
   * - cmd_behind_desc_reset, cmd_behind_desc_suspend, cmd_behind_desc_migrate
     - A job of context C whose descriptor read is delayed, then RESET of
       C, SUSPEND of C and MIGRATE of C in three runs.
     - The job is aborted by the RESET, and runs ahead of SUSPEND and
       MIGRATE. The records follow fetch order per context.
   * - invalidate_evict
     - A job of C completes and leaves its line unpinned. INVALIDATE of C
       is posted with its refill read delayed, then jobs of other contexts
       fill every other line.
     - The line of C is not evicted before the refill returns, the fence
       record is written, and later jobs of every context match the model.
   * - invalidate_all_commit
     - INVALIDATE with ALL behind an older job of context A, while a younger
       job of context B is running. The refill read of B is delayed past
       B's table write, and in a second run B fails with a state read error.
     - B's commit (or FAULTED state) is in the table and the line, and the
       next job of B sees it.
   * - top_migrate_starve (not yet written)
     - MIGRATE of one context under the prefill load of the other seven,
       with every page busy.
     - The copy takes a page after at most 4 grants to the load, and the
       migration record is written.
   * - desc_error_halt
     - Three jobs of one context on one ring, with DECERR on the first
       descriptor. The ring is then restarted and the jobs resubmitted.
     - The first record is DESC_READ, the next two are SQ_HALTED, nothing
       is fetched before the restart, and the final state matches the
       model.
   * - ctx_read_error
     - Two jobs of a context that is not cached, with SLVERR on the table
       read.
     - Both complete with CTX_READ, and the table entry in memory is
       unchanged.
   * - ctx_read_error_refill
     - As ctx_read_error, then a third job of the context admitted after
       the error, then RESUME and a resubmission.
     - The third job completes with CTX_FAULTED, and after RESUME the
       resubmitted jobs commit with consecutive host tags.
   * - top_fault_write_error (not yet written)
     - A job whose state read gets SLVERR and whose FAULTED write gets
       SLVERR, then INVALIDATE of the context and a later job.
     - The later job completes with CTX_FAULTED and the table keeps the old
       selects.
   * - invalidate_evict (70 contexts)
     - Jobs of 70 different contexts fetched back to back, so that mel_ctx
       sees a miss in consecutive cycles and must evict.
     - No context holds two lines (assertion in mel_ctx), and every job
       matches the model.

Macro build
-----------

Five of the directed tests also run on the macro build, in which the RAM
wrappers hold the simulation models of the ASAP7 macros
(``dv/tb/asap7/tests.list``): decode_d128_h4_asap7, prefill_d128_t64_asap7,
prefill_d64_t512_asap7, norm_on_off_asap7 and feature_maps_asap7. Each has
the stimulus and checks of the test of the same name without the suffix.
The unit test common_ram_asap7 runs both wrappers in macro mode on five
two-port and three single-port shapes, checks every read against a
reference array, and checks the macro, fold, rows and columns that the
wrapper chose for each shape. common_fifo_asap7 runs the FIFO test with two
queues of more than 4,096 bits, which are kept in a RAM.

Target runs
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Run
     - Load
     - Checks
   * - target_reconfig
     - The prefill load with a profile commit every 2,000 cycles and
       context migrations.
     - Contexts on unchanged profiles lose at most 1% against the same
       load without commits and migrations, and every migration completes.
   * - target_decode
     - 64 contexts of 32 heads in one-token jobs.
     - R channel busy at least 80%, reported beside the W channel busy and
       the WREADY backpressure.
   * - d = 64 prefill run (not yet written)
     - The prefill load at d = 64.
     - Array busy reported.
