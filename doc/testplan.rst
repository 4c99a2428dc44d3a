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

Random stress
-------------

The stress test runs the engine in epochs on a working set of 24 contexts,
of head dimension 64 and 128 in turn, whose jobs and command records go to
the four rings. Each epoch submits jobs of 1 to 4,096 tokens (most of them
a single token, a few of more than 256) over partial head ranges, on seven
profile slots that together cover every feature map (the quadratic one
with a loaded table), gating mode, normalizer setting and rounding. A few
jobs carry a reserved bit, a zero head count, a token count of 4,097, an
unaligned base, a context past the build's count, a slot never committed,
a slot of the other dimension or a head range past the context. One draw
in five is a context command, which covers all six opcodes and INVALIDATE
with ALL. While the epoch runs, slots are committed again with new
parameters, often twice in a row so that the second commit supersedes the
first, and the ring weights change. The memory model draws new latency
and backpressure for each epoch and reorders responses across IDs.

Before each epoch, every context left INVALID, SUSPENDED or FAULTED is
brought back with RESET or RESUME. An epoch then arms bus errors, five of
the ten kinds below in turn, so every kind is armed in each run of three
epochs. The error job is the first job of its context in the epoch, and
SLVERR or DECERR is drawn at random. Every third epoch has no errors, no
commands and no commits, and ends in a joint reset in mid-traffic. After
it the testbench reads each context's table entry, applies the jobs up to
its host tag to the model and resubmits the rest.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Error
     - Injected on
     - Expected outcome
   * - state read, z read
     - one line of a non-FRESH head's selected state or z
     - STATE_READ
   * - input read
     - one line of the job's q, k or v
     - INPUT_READ
   * - state write, z write
     - one line of the other area of one head
     - STATE_WRITE
   * - output write
     - one line of the job's o
     - OUTPUT_WRITE
   * - table write
     - the context's entry
     - TABLE_WRITE, then CTX_FAULTED for later jobs until RESET
   * - context entry read
     - the entry of a context not used since reset
     - CTX_READ or CTX_FAULTED for its two jobs
   * - descriptor read
     - the last descriptor of one ring in the epoch
     - DESC_READ, the ring halts until RESTART
   * - record write
     - the second or third next record of one ring
     - the ring faults, and its dropped records plus the failed one equal
       the jobs that lost their record, which are applied to the model

The scoreboard checks the four invariants at the ports:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Check
   * - Selected areas
     - On every OKAY table-entry write, the state and z of each head the
       entry selects is hashed and compared with the model's state after
       the job named by the entry's host tag, and again for every context
       at the end. The AXI monitor also fails any entry that selects a line
       with a failed or missing write.
   * - One job of a context in the array
     - Each pass start (``pass_start`` and ``pass`` at the top) is matched
       to its job by the output address. A pass of a job while another job
       of its context has a pass in flight, or after a younger job of its
       context has entered, fails the assertion one_job_per_context.
   * - One profile version
     - The version in a record must not be older than the version the host
       had read as current before the descriptor fetch, nor newer than the
       last commit. The model runs the job on that version, so a job that
       used two versions mismatches.
   * - One record per entry
     - Every record matches one outstanding descriptor or command and one
       descriptor fetch, and at the end no fetch and no entry is left over.

The runs in ``make test`` (stress_1 to stress_3) take three epochs of 16
draws with at most 512 tokens. The runs in ``make targets``
(stress_long_1 to stress_long_3) take nine epochs of 40 draws with up to
4,096 tokens.

Builds
------

Every build in ``rtl/`` runs a subset of the top-level tests in ``make
test``. The shipped build (4,096 contexts, 8 pages, 16 jobs) runs all of
them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Build
     - Tests
   * - mel_p4, mel_p16, mel_c256, mel_j4, mel_j32
     - decode, prefill, cmd_sequence, state_write_error, reset_traffic and
       stress, each named with the build as a prefix (p4_decode). The
       stress run on these builds has two epochs, one with five error kinds
       and one with a joint reset.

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
