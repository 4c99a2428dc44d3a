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
   * - top_reset_recovery
     - Twelve jobs of four contexts on one ring. A joint reset is asserted
       half a cycle after the OKAY of the third to sixth table write seen
       on the B channel, before the job's record can be written. Records
       are read from memory behind their acknowledgements, so no register
       access is open at the reset. The testbench then resubmits the jobs
       after each context's last committed host tag.
     - The aimed job is committed in the table and has no record. Jobs up
       to each committed tag and the resubmitted jobs match the model, and
       each context ends with one commit per job and the host tag of its
       last job, so no token is applied twice.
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
   * - top_fault_write_error, top_fault_write_error_seed268
     - A job whose state read gets SLVERR and whose FAULTED table write
       also gets SLVERR, beside traffic of another context. Then a job,
       INVALIDATE of the context, two more jobs, RESUME and a last job.
     - The failed job's record carries STATE_READ and the entry in memory
       is unchanged. Every job before the RESUME completes with
       CTX_FAULTED, including those after the INVALIDATE has reread the
       ACTIVE entry. The RESUME writes the old entry back unchanged, and
       the last job and the other context match the model.
   * - top_commit_held_queued
     - Two jobs of different lengths hold version 1 of slot 0. Three
       commits follow: the first becomes current at once, the second waits
       on the held buffer and the third supersedes it. A job is admitted
       while the commit is pending.
     - PROF_STATUS after each step (version, PENDING, superseded count and
       old reference count). The holders report version 1, the admitted
       job version 2 and later jobs version 3 with the third commit's
       parameters. Version 3 is current within 32 cycles of the
       acknowledgement of the last holder's record, bounded above by the
       return of the first status read that shows it.
   * - top_reset_race_fill
     - Two jobs of a cold context are queued while its table read is held
       back 2,000 cycles, and RESET with new areas is posted once the read
       is issued. The race is repeated on four more contexts with the read
       held 30 to 600 cycles.
     - The queued jobs complete with ABORTED ahead of the RESET record,
       the next job runs from FRESH heads in the new areas, and the monitor
       sees no read and write of the entry outstanding together.
   * - top_slverr_last_state_write_32
     - SLVERR on the last state line of head 31 in the target area of a
       32-head job at d = 128, while three contexts on the other ring keep
       submitting. Then RESUME and the same job again.
     - The record carries STATE_WRITE, the selects and FRESH bits in memory
       are unchanged and the entry is FAULTED with the code. The other
       contexts match the model, and the rerun matches it bit for bit,
       which holds only if the old area is still current.
   * - top_decay_edges
     - At d = 64 and 128, vector and scalar gating with log-decays of -inf,
       -0, +0 and -200, the last token with a = 0 throughout. A job with g
       of +0 and -0 under vector gating beside the same job and start
       state under a profile without gating.
     - States, outputs and records match the model. After the last token
       each state equals phi(k) v^T and z equals phi(k) of that token,
       computed from the model's FP32 operations. The a = 1 job matches the
       ungated job bit for bit.
   * - top_small_denominator
     - One-token jobs on fresh contexts with the identity map at d = 64 and
       128: q = -k, q = 0, and q = -k and q = +k scaled by 2^-20, with
       epsilon 1e-3, then q = 0 and q = -k with epsilon 0.
     - Outputs, states and records, NONFINITE included, match the model.
   * - top_interleave_d64_d128
     - Four contexts of each head dimension on two rings, two jobs each of
       24 to 52 tokens under four profiles, queued before the doorbells.
     - States and outputs match the model, and output writes of at least
       two jobs of each dimension are in progress at one time.
   * - top_long_2048
     - One 2,048-token job in each configuration of the NumPy accuracy
       check (d = 64 vector gating normalized, d = 64 scalar gating
       unnormalized, d = 128 vector gating normalized and rounded toward
       zero), with inputs drawn the same way and decays in [0.9, 1).
     - States, ``z`` and every output match the model bit for bit, so the
       model's NumPy accuracy figure holds for the block.
   * - invalidate_evict (70 contexts)
     - Jobs of 70 different contexts fetched back to back, so that mel_ctx
       sees a miss in consecutive cycles and must evict.
     - No context holds two lines (assertion in mel_ctx), and every job
       matches the model.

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
   * - target_prefill_d64
     - The prefill load at d = 64.
     - Array busy is printed for information, because the 85% target is
       set for d = 128 (97.12% measured). The sampled context matches the
       model.
