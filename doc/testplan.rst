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

Coverage
--------

``make coverage`` builds every registered unit and top-level test in
Verilator with line, branch and user coverage and runs it. Tests that share
a file list, top module and C sources share one build, so the top-level
testbench is built once and every top-level test runs on that binary with
its own plusargs and seed. The top-level build gets all ``JOBS`` build jobs,
an optimized model and the first start. The other builds take one job each
and are compiled without optimization, because the testbench processes of
some units become single functions of up to 200,000 lines. The tests of a
finished build run while the remaining builds compile. Each model runs on one
thread. Test time limits are three times those of ``make test``.

The FP primitives are counted in the fp unit build only, and the array cells
and adder trees in the array unit build only. In the top-level build the 256
cells would each carry their own points, and the build would grow several
times over.

Only passing tests add to the figures. The data of every passing test is
merged per source line, over all instances and parameter sets, and the
figures count the files in ``rtl/``. The run fails when a build fails, when a
test fails that is not listed in ``dv/coverage/known_failures.txt``, when the
merged data holds no RTL point, when a file in ``rtl/`` is in no passing
build, when lines or branches are below 90%, or when a cover point is not
hit. Lines and cover points can be excluded in ``dv/coverage/exclusions.txt``,
and every exclusion carries its reason. The report is written to
``build/coverage/summary.txt``, the missed points to
``build/coverage/missed.txt`` and annotated sources to
``build/coverage/annotate/``.

The cover points below are bound into every build that holds their unit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - c_cq_tail_wraps
     - A completion ring tail moves from the last slot back to slot 0.
   * - c_cq_no_credit
     - A sized ring that is not halted has no credit left.
   * - c_cq_halts
     - A record write fails and halts its ring.
   * - c_cq_drops
     - A record of a halted ring is dropped.
   * - c_cq_restarts
     - The host clears a halted ring and it restarts at the tail.
   * - c_prof_supersede
     - A commit arrives for a slot whose previous commit is still pending.
   * - c_prof_waits_on_old
     - A pending commit waits for jobs that still hold the old buffer.
   * - c_prof_retires_after_drain
     - A pending commit retires after the old buffer has drained.

Coverage results
~~~~~~~~~~~~~~~~

The unit tests were measured with ``make coverage`` restricted to unit
tests (``dv/coverage/coverage.py --jobs 2 --kinds unit``) on a machine shared
with other heavy work. The run merged 76 passing tests and took 38 minutes of
wall time, nearly all of it in the builds. It reached 94.6% of lines
(539 of 570) and 96.9% of branches (880 of 908), and every cover point was
hit. The figures per unit are below. No line is excluded.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Files
     - Lines
     - Branches
   * - mel_csr, mel_csr_cq, mel_csr_fetch
     - 105 of 110
     - 124 of 128
   * - mel_ctx, mel_ctx_fault
     - 58 of 59
     - 121 of 126
   * - mel_err
     - 16 of 23
     - 25 of 26
   * - mel_fmap, mel_fmap_fetch, mel_fmap_lane
     - 88 of 89
     - 163 of 164
   * - mel_norm, mel_norm_recip
     - 52 of 52
     - 79 of 84
   * - mel_prof
     - 16 of 16
     - 29 of 32
   * - mel_sched and its parts
     - 129 of 146
     - 196 of 204
   * - mel_array, mel_sbuf and the FP primitives
     - 66 of 66
     - 117 of 118
   * - mel_fifo, RAM wrappers, mel_rst_sync
     - 9 of 9
     - 26 of 26

The run still fails, for these reasons:

* The rd and wr unit testbenches do not compile since the copy clients
  were added to the package, because their client tables have one entry
  fewer than the package's client counts. mel_rd and mel_wr are therefore in no
  passing build, and formal_wr_sva_1 and formal_wr_sva_2 fail to build too.
* ctx_directed, csr_reset, csr_traffic_2 and formal_csr_sva_2 fail in
  Verilator only and are listed with their reasons in the known failures.
* The top-level tests were not measured. Their build was verilated in 17
  minutes of wall time (6 minutes of processor time) and gave 229 MB of C++
  in 260 files, whose compile with two jobs did not finish in the time
  available. mel_top itself is therefore in no passing build, and the
  figures above leave out everything the top-level tests add.

Formal proofs
-------------

``make formal`` runs every SymbiYosys file under ``dv/formal`` and fails when
a task fails, stays undecided or runs past 30 minutes. The properties, the
constraints on each unit's neighbours and the reduced configurations are
listed in the formal README beside the proofs. An unbounded proof holds in
every reachable state. A bounded one holds only for the cycles after reset
that its depth gives. Each property is also written as a concurrent
assertion and bound into the unit testbench in the ``formal_*`` tests, which
``make test`` runs.

.. list-table::
   :header-rows: 1
   :widths: 18 34 16 32

   * - Unit
     - Proof
     - Result
     - Simulation tests
   * - mel_fifo
     - Unbounded (PDR), depths 1, 3 and 4
     - proved
     - formal_fifo_sva
   * - mel_ctx
     - Bounded, 12 cycles, two jobs
     - no failure found
     - formal_ctx_sva_1, formal_ctx_sva_2
   * - mel_wr
     - Bounded, 11 cycles, two jobs
     - no failure found
     - formal_wr_sva_1, formal_wr_sva_2
   * - mel_prof
     - Unbounded, k-induction at depth 4, three jobs
     - proved
     - formal_prof_sva_1, formal_prof_sva_2
   * - mel_csr_cq
     - Unbounded, k-induction at depth 4, three jobs, four rings
     - proved
     - formal_csr_sva_1, formal_csr_sva_2

The proofs of mel_prof and mel_csr_cq close by induction only with lemmas
that tie the unit's registers to the checker's own count of references,
credits and records. A proof that fails its induction step with no failure
in the base case ends undecided, and ``make formal`` reports it as a failure.
The two mel_prof and mel_csr_cq proofs passed through ``make formal`` in 69 s
and 59 s. The fifo, ctx and wr proofs were not run again here. mel_rd and
mel_sched have no proofs. formal_wr_sva_1 and formal_wr_sva_2 do not build
at present, for the reason given under the coverage results.
