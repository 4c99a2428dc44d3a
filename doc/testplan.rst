Test plan
=========

Directed top-level tests
------------------------

These tests cover the rows of the design review. Each one runs the full
engine against the AXI memory model, and expected states, outputs and
records come from the reference model. Every test also checks that each
fetched descriptor yields exactly one record, that no select in memory
names an area with a failed or missing write, and that the cycle watchdog
does not fire. A fetch monitor at the ports also checks every descriptor
fetch against the arbitration of the rings (see Fetch monitor). Errors are
injected on the named transaction only.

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
   * - ring_fair_full_table
     - Rings 1 to 3 fill the job table with jobs whose q reads are held for
       1,000 cycles, then all four rings are rung with room in every
       completion ring, at weights 3, 1, 2, 1. The same is repeated at
       weights 2, 1, 3, 1, with ring 0's weight written to 1 after its
       first fetch that follows another ring's.
     - The table is full when the rings are rung. While every ring has
       work, the fetches fall into rounds that each hold exactly every
       ring's weight, three at the first setting. At the second, the old
       weight holds up to the write and the new one from the round after.
       The test places the write to within a round, and the fetch monitor
       checks the order within each round. Records and states match the
       model.
   * - ring_first_round
     - After reset, one job is queued on each ring at weights 1 to 4 while
       CTRL.ENABLE is clear, every ring is rung, and the engine is then
       enabled. The same is repeated once every job has completed, which
       leaves the round open with every ring empty.
     - Nothing is fetched while the engine is off. The fetch monitor checks
       the first choice after reset, made among four eligible rings, and
       the second batch, which must continue the open round.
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
   * - top_migrate_starve
     - The prefill load (8 contexts of 8 heads, d = 128, latency 150) at
       128-token jobs, with a MIGRATE of an idle 8-head context posted
       20,000 cycles into it. The MIGRATE needs about 21,000 cycles and the
       load runs for about 560,000, so a MIGRATE that waits for the load to
       drain still fails.
     - The MIGRATE record precedes the last record of the load, and the
       new areas hold the model's state.
   * - mig_read_error, mig_read_error_d128
     - A context of 8 heads split between areas A and B, and SLVERR (DECERR
       at d = 128) on one copy read of head 5. Then a job, a second MIGRATE
       without errors and another job.
     - The MIGRATE completes with STATE_READ, no table write is issued, the
       entry is unchanged and unfaulted, and the selected areas match the
       model's last committed state. The later job and MIGRATE match the
       model.
   * - mig_write_error_h32
     - A 32-head context at d = 128, with SLVERR on the last state line and
       the z block of head 31 in the new area, which hold the last copy
       write.
     - STATE_WRITE, no table write, the entry and the selected areas as in
       the model, and a later 32-head job matches the model.
   * - mig_reset_fill, mig_delete_fill
     - MIGRATE of a context that is not cached, with its table read held
       for 2,000 cycles, and RESET (DELETE) of the context posted behind it.
     - The MIGRATE completes with ABORTED ahead of the RESET, and the entry
       and a later job match the model.
   * - mig_reset_commit
     - Sixteen migrations of 2-head contexts under a 60-cycle write
       response. RESET is posted twice in mid-copy, with the source read
       of head 1 held for 3,000 cycles, then 0 to 78 cycles after the last
       copy OKAY.
     - A RESET in mid-copy aborts the MIGRATE. A MIGRATE whose table write
       issued before the RESET was posted is never ABORTED, and record and
       table agree through the model.
   * - mig_reset_copy
     - A joint reset with half of an 8-head copy written, then a register
       access in the first cycle after the reset, recovery and a complete
       MIGRATE.
     - The table entry in memory is unchanged by the reset and names the old
       areas, whose state matches the model.
   * - mig_two
     - Two MIGRATEs in flight at once beside jobs of a third context, then
       jobs of both migrated contexts.
     - Both tables name their new areas, and states match the model.
   * - mig_behind_invalidate_all
     - INVALIDATE with ALL and then MIGRATE of one context, with the refill
       read of its entry held 600, 1,800 and 5,000 cycles, each followed by
       a job.
     - The table names the new areas after the MIGRATE and after the job,
       so the line did not fall back to the old ones.
   * - mig_overlap, mig_overlap_d128
     - A 4-head context whose heads 0 and 1 select B and heads 2 and 3
       select A is migrated to a new area A that starts 4, 8 or 12 KiB above
       its old area A, while two other contexts run jobs on another ring.
       The context is then reset and runs a job. The AXI monitor accepts a
       read and a write outstanding together only on the bytes that the
       MIGRATE both reads and writes.
     - The MIGRATE yields one record, with OK, within the cycle limit, and
       the response watchdog does not fire. Every read that touches the
       context's old or new areas lies in the state and z spans of the
       heads it copies, every such write lies in their spans in the new
       area A, and every line of those spans is written OKAY. The entry
       matches the model and names the new areas, and every span copied
       from bytes that the MIGRATE does not write matches the model. The
       other contexts and the job after the RESET match the model.
   * - ab_overlap, ab_overlap_d128
     - A 10-head context whose area B starts 4 KiB into its area A, so
       that the state of each head in B overlaps its own state in A (and at
       d = 128 the first 4 KiB of the next head's), and the z block of head
       h in B is that of head h + 8 in A. Head 9 is FRESH. Five jobs run on
       it one after another (heads 0 to 8, head 9 alone, heads 0 to 3,
       heads 4 to 9, all heads), each between jobs of two other contexts on
       both rings. The context is then reset onto separate areas and runs a
       job.
     - Every job completes with OK within the cycle limit, and the response
       watchdog does not fire. The records, apart from NONFINITE, and the
       table entries match the model. Every read that touches the
       overlapped areas lies in the spans that the running job reads, every
       such write lies in the spans it writes, and every line of those
       spans is written OKAY. The AXI monitor accepts a read and a write
       outstanding together only on the lines that the running job both
       reads and writes. Each element of the new state and z is computed
       from the same element of the old one, so a written line counts as
       defined when its source line is neither written by the same job nor
       undefined already. After each job every defined line of both areas
       matches the model. Outputs are compared only for the job on the
       FRESH head, which reads nothing and writes no line that it reads.
       The other contexts and the job after the RESET match the model.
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
   * - reset_after_write_error
     - A job commits both heads of a context to area B. The next job gets
       SLVERR on the first z line of head 1 in area A. RESET with the same
       head count follows, then a job over heads 1 and 2 and two jobs over
       both heads.
     - The failed job is STATE_WRITE, and the job past the head count
       completes with HEAD_RANGE. Heads that are FRESH or past the head
       count are not compared, because their selected area may hold what
       the failed job wrote. The last two jobs match the model.
   * - top_fault_write_error, top_fault_write_error_seed268
     - A job whose state read gets SLVERR and whose FAULTED table write
       also gets SLVERR, beside traffic of another context. Then a job,
       INVALIDATE of the context, two more jobs, RESUME and a last job.
     - The failed job's record carries STATE_READ and the entry in memory
       is unchanged. Every job before the RESUME completes with
       CTX_FAULTED, including those after the INVALIDATE has reread the
       ACTIVE entry. The RESUME writes the old entry back unchanged, and
       the last job and the other context match the model.
   * - top_table_write_resume
     - A state read error and a RESUME leave STATE_READ as the fault code
       in the entry of a 2-head context, and a one-head job leaves its
       selects mixed. A commit of the context then gets SLVERR on its table
       write, beside traffic of another context. A job, a RESUME with no
       INVALIDATE, a job, an INVALIDATE and a last job follow.
     - Every record matches the model, TABLE_WRITE for the failed commit
       and CTX_FAULTED for the job before the RESUME included. After each
       step the entry in memory equals the model's, so the RESUME writes
       the entry as it was before the failed write, with its old fault
       code, and the fault bit no longer blocks the jobs after it.
   * - ab_table_write_landed, ab_table_write_landed_cached
     - A one-head job leaves the selects of a 2-head context mixed. A
       commit of the context then gets SLVERR on its table write, which the
       memory model still stores, beside traffic of another context, and a
       later write of the entry would get SLVERR without being stored.
       INVALIDATE with ALL follows in the first run only, then a job,
       RESUME, the failed job again only when the host tag in memory does
       not cover it, and a last job.
     - The failed job carries TABLE_WRITE, its commit is the only write of
       the entry and holds the job's host tag in memory. The next job
       completes with CTX_FAULTED, also after INVALIDATE has reread the
       landed ACTIVE entry. RESUME writes the landed entry in the first run,
       so the job counts as done, and the entry from before the failed
       write in the second, so the job is resubmitted. Either way the entry
       ends one commit past the one before the failed write, and the
       entry, the selected state and the last job match the model, which
       keeps the engine's copy of the entry apart from memory after a
       failed write that was stored.
   * - ab_migrate_landed, ab_migrate_landed_invalidate
     - A 4-head context at d = 64, with heads 0 and 1 in area B, head 2 in
       area A and head 3 FRESH, is migrated. The MIGRATE's table write gets
       SLVERR but is stored, and a later write of the entry would get SLVERR
       without being stored. INVALIDATE with ALL follows in the second run
       only, then a job, RESUME and a job over all four heads.
     - The copy of the three heads in use is written OKAY, and the MIGRATE
       completes with TABLE_WRITE after one write of the entry, which names
       the new areas in memory. The next job completes with CTX_FAULTED.
       After RESUME the entry names the old areas in the first run and the
       new ones in the second, the selected area of each head in use holds
       the model's state, and the last job matches the model.
   * - top_fault_engine_reset
     - Five 2-head contexts on two rings. A commit of context 0, whose
       selects are mixed, gets SLVERR on its table write, and a job of
       context 1 gets SLVERR on one state line, beside traffic of two
       other contexts. A job of each follows. A joint reset is then
       asserted after two of eight traffic jobs have completed, with the
       others in flight, and the host resubmits the jobs after each
       context's committed host tag. Context 2, idle and
       cached before the reset, has its entry rewritten in memory by the
       host (head 0 FRESH, head 1 in its other area). A job of contexts 0,
       1 and 2 follows, then RESUME of context 1 and a job of each.
     - The failed jobs carry TABLE_WRITE and STATE_WRITE, and the jobs
       after them CTX_FAULTED, while the entry of context 0 in memory still
       reads ACTIVE. The reset changes no entry in memory. After it,
       context 0 runs and commits with its selects inverted from the entry
       in memory, context 1 completes with CTX_FAULTED from its entry until
       RESUME, which keeps STATE_WRITE as the fault code, and context 2
       runs from the rewritten entry. Contexts 0 and 2 read their entry
       before any state, and read state only from the selected area of
       each non-FRESH head. Records, states and outputs match the model.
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
   * - top_cache_churn, top_cache_churn_failed_starts
     - Four phases of one-token decode jobs at d = 64 on 1 to 3 heads, most
       of them on a hot set of three contexts that moves each phase, beside
       160 cold contexts taken in turn, so the cache keeps evicting and
       refilling. The host keeps 6 to 20 entries in flight on four rings,
       and the memory model draws new latency and backpressure for each
       phase and reorders responses. INVALIDATE, INVALIDATE with ALL,
       MIGRATE and RESET (some with new areas) hit the hot contexts. The
       second run adds jobs that fail their start check on the head range
       or the dimension, SUSPEND and RESUME, DELETE and RESET, an entry
       rewritten by the host with a head made FRESH between SUSPEND and
       INVALIDATE, and SLVERR or DECERR on the entry read of two unused
       contexts with five jobs each.
     - Every record, table write, selected area and output matches the
       model, and jobs of a context complete in ring order. The first
       record of a context whose entry read failed is CTX_READ and its
       entry is not written. A monitor at the AXI port counts descriptors
       that arrive while a table read of their context is open, and the
       distance in cycles from each descriptor to the table read landings,
       record and table write acknowledgements of its context. The test
       fails if none of these meet.

Fetch monitor
~~~~~~~~~~~~~

The fetch monitor runs in every top-level test and sees only the register
port and the AXI manager port. It checks that the descriptors of each ring
are fetched in ring order and never past SQ_TAIL, that no fetch claims a
completion slot the host has not released, and that every fetch is the one
that the weighted round-robin of the interface specification (section
Admission and order) allows. For the last check it keeps a reference of
the round, which holds the fetches left to each ring and the ring served
last, and moves it at each descriptor read. Whether a ring is eligible is
taken from the writes of CTRL, SQ_TAIL, SQ_HEAD, SQ_SIZE, SQ_CTRL,
SQ_WEIGHT, CQ_SIZE, CQ_HEAD, CQ_STATUS and CMD_POST, from failed descriptor
reads, which halt their ring, and from the responses to record writes. A
ring that has a descriptor, a completion slot and fetches left in the round
must therefore be served before a new round starts.

The engine chooses a ring some cycles before the descriptor read that the
monitor sees, and the interface gives neither that delay nor the delay from
a register write to the fetch path. The monitor allows what the interface
leaves open, as listed below, and keeps every state of the round that the
fetches so far allow. A fetch fails the test when no kept state allows it.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Not seen at the ports
     - Taken by the monitor
   * - The cycle in which a fetch was chosen
     - Any cycle after the earliest choice of the fetch before it, up to
       its descriptor read
   * - Delay from a register write, a failed descriptor read or a record
       write response to the fetch path
     - Up to 8 cycles, in which a ring whose eligibility changed counts as
       either, and a new round may take the old or the new weights. A write
       of CTRL counts for every ring at once, because one register bit
       starts and stops the whole fetch path
   * - The completion slot of a posted command
     - Taken at any time before its record, so the slots held lie between
       a count from the records written and one from the commands posted,
       and a ring whose credit depends on which counts as either
   * - The slot of a failed record write
     - Given back or not
   * - A restart of a halted ring
     - Taken at any time, until the ring is fetched from or SQ_STATUS
       reads HALTED clear

After reset the reference holds the round that the interface specification
gives, with no fetches left and ring 3 served last. It moves only when a
descriptor is chosen, so a time in which no ring is eligible ends no
round. A command goes ahead of the rings, which delays a choice without
changing the round. Copies of the RTL whose first round starts at ring 1
or at ring 3 failed ring_first_round with the monitor's message. The first
of them passed it under the earlier monitor, which let the first round
start at any ring. Each test prints how many fetches were checked and how
many of them had exactly one ring allowed. In a run of all 119 top-level
tests, those of the macro build included, the monitor checked 3,535
fetches, 1,960 of them with one ring allowed (multi_ring 17 of 24,
ring_fair_full_table 94 of 114, ring_first_round 6 of 8). In stress_1 to
stress_3 only 31 of 204 had one ring allowed, because doorbells, weight
writes and errors keep falling between the choices there.
Ring contexts and rollback
--------------------------

The ring tests build contexts on rings of 3, 4 and 10 areas, with RESET and
MIGRATE posted or placed as command descriptors in the submission ring of
the context. After each record the testbench compares the table entry in
memory and every area it names (the current area and each area of the run
of every head in use) with the reference model, whose shadow memory holds
the state at every position a ROLLBACK can return to. The comparison is
made whenever no other entry of the context is in flight. For a command
descriptor the record must name its submission ring and ring index, and
for a posted command ring and index 0. The AXI monitor checks on every
state or ``z`` write into a ring that neither the entry in memory nor the
last entry written OKAY names the bytes written, and on every OKAY entry
write that each named area has no failed or missing line. A job aborted by
RESET or DELETE, or cut by an engine reset, has its write-ahead applied to
the model only when the monitor saw that entry written OKAY, or found it in
memory after the reset.

Every ring test also counts the state and ``z`` writes of each job that the
model ran through its heads and whose record is OK or TABLE_WRITE. The
job's commit write is found on the AXI port by its host tag. Its writes are
the bursts into its ring issued between that commit and the entry write of
the context before it, which is the write-ahead when the job has one. The
model gives the entry the job started from and its W. Each head of the job
must have areas cur+1 to cur+W written, with every line of its 4d^2 bytes
of state and 4d bytes of ``z`` in each written exactly once, and nothing
else in the ring may be written. A test prints how many ring jobs it
checked and how many heads wrote each number of areas, and fails when it
checked no ring job. A job in flight at an engine reset has no record, so
it is counted only when it is resubmitted and runs again.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - model_ring
     - The model alone: entry packing, jobs of 1 to 9 tokens and longer on
       rings of 3, 4 and 10, every ROLLBACK the run allows, the write-ahead
       with SLVERR on it, on the commit behind it and on a snapshot write,
       SLVERR on the FAULTED write of a refused ROLLBACK, MIGRATE between
       rings of 10, 4, 3 and an A/B pair, refused RING and stride values
       and command descriptors.
     - Every area a context names holds the state that a token-by-token
       recomputation gives for its position, and every code and entry
       field follows the ring rules. A refused ROLLBACK whose FAULTED write
       fails completes with TABLE_WRITE, as any command whose entry write
       fails, and leaves the entry as it was.
   * - ring_contexts
     - Rings of 3, 4 and 10 (one at d = 128) set up by RESET as a
       descriptor and posted. On each ring a FRESH first job of 1 token and
       ROLLBACK 1 with a job behind it, jobs of 1 to R+1 tokens (1 to 9 on
       the ring of 10) and one of 24, then for n = 1 to R-2 a job of R-1
       tokens and ROLLBACK n, a posted ROLLBACK and a ROLLBACK of one head. On a ring of 10, a 3-token first
       job and ROLLBACK 2, ROLLBACK of 0 and 9 positions, of no heads and
       past the head count, and ROLLBACK of a FAULTED, SUSPENDED, deleted
       and A/B context. Command descriptors with a reserved bit, opcode 9,
       RING 2 or 11 and a stride of 0, and a job on an entry with RING 2.
     - Codes, cur and run in memory after each step, ROLLBACK_RANGE with
       the context FAULTED and the job behind it CTX_FAULTED, no entry write
       for a refused state, BAD_DESC and BAD_CMD changing nothing, and
       CTX_INVALID for the bad RING, besides the model comparison.
   * - ring_rb1
     - A ring of 10 at cur 0 with run 8 and a 64-token job (``+rb1_tokens``,
       512 in ring_rb1_t512 of ``make targets``)
       whose commit entry write gets SLVERR, then RESUME, ROLLBACK 1 and
       ROLLBACK 8. A second context with the same job is stopped by a
       quiesce and joint reset after its first state write into the ring,
       then ROLLBACK 8.
     - The first AW into areas 2 to 9 comes after the B of the write-ahead,
       the job gets TABLE_WRITE, memory holds cur 0 and run 0, and both
       ROLLBACKs are refused. After the reset the ROLLBACK is refused or
       lands on the state the model gives.
   * - ring_rb2
     - ROLLBACK 6 on a run of 5 with a verify job behind it in the ring.
       Rings of 10 with run 8 migrated to a ring of 10, to a ring of 4 and
       to an A/B pair, each followed by ROLLBACK descriptors.
     - ROLLBACK_RANGE, CTX_FAULTED for the job and an entry unchanged but
       for state and fault code. ROLLBACK 8 succeeds after the move to 10,
       ROLLBACK 3 is refused and ROLLBACK 2 succeeds after the move to 4,
       and ROLLBACK 3 is refused after the move to A/B.
   * - ring_rb3
     - Completion ring 1 holds three unread records and rings 2 and 3 two
       each, four INVALIDATEs posted to ring 1 fill the command queue, and
       three rounds of verify jobs of 5 tokens, each with a ROLLBACK
       descriptor of 1 to 4 positions behind it, run on ring 0.
     - CMD_STATUS shows no free entry and a fifth CMD_POST gets SLVERR,
       every entry of ring 0 completes while the queue stays full, and each
       state matches the model.
   * - ring_m4
     - A job, ROLLBACK 1 and RESET of one context in one ring, with the
       RESET rung 0 to 3,000 cycles after the others, and in every other
       round a joint reset as soon as the ROLLBACK's entry write returns. A
       write-ahead held 2,000 cycles and answered SLVERR. A write-ahead
       answered OKAY followed by SLVERR on a snapshot write.
     - No entry write carries the ROLLBACK's host tag without the job's
       commit, a ROLLBACK succeeds only after its job did, and an aborted
       job takes its ROLLBACK with it. The held write-ahead gives
       TABLE_WRITE and leaves the entry as it was, so ROLLBACK 8 succeeds
       after RESUME. The snapshot error gives STATE_WRITE and a FAULTED
       entry with run 4, and ROLLBACK 4 succeeds after RESUME.
   * - ring_random_1
     - Twelve contexts on four rings, eight on rings of 3, 4 or 10 and four
       A/B pairs, 1 to 3 heads. Three epochs of 24 draws: verify jobs of 1
       to 13 tokens over partial head ranges, ROLLBACK descriptors of 1 to
       4 positions (now and then 0 or 9), RESET and DELETE right behind a
       job, MIGRATE to a ring of 3, 4 or 10 or an A/B pair, SUSPEND and
       RESUME, and two bus errors an epoch, the four kinds in turn: the
       entry (on the write-ahead, the commit or a later write), a state
       write, a ``z`` write and a state read. Each epoch ends with posted
       RESUME or RESET and a few posted ROLLBACKs. A last epoch of jobs
       ends in a joint reset, with or without a quiesce.
     - Every record and, whenever the context is idle, its entry and named
       areas match the model. After the reset each context is settled by
       the host tag in memory and the rest is resubmitted.

ring_random_1 is the only row of the random ring loop in the test lists,
so ``make test`` runs it on one seed.

E4M3 tensors and job pairs
--------------------------

The host writes a job with EXT and its extension slot into consecutive
slots of a ring, slot 0 being the one after the last, and publishes both
with one SQ_TAIL write unless a test says otherwise. E4M3 tensors are
filled with random patterns of exponent fields 4 to 9 and scales of 2^-4
to 1, and every output scale word starts from a marker value, so that a
word the engine never writes differs from the model's. The reference model
runs each pair with both slots. When the profile version in the record has
FP8_OUT, the d bytes of every output row and the scale words of every head
are compared, with the strides of the extension slot. A pair's record must
be matched by a read of its extension slot. Where the extension may come
alone (a pair split by SQ_TAIL, or a failed first slot), a BAD_DESC command
record (kind 1) with host tag 0, context 0 and the ring index of the
extension slot is expected for it.

The fetch monitor takes a read of the slot after a fetched job with EXT, at
the fetch position and once that job's data has arrived OKAY, as either a
fetch or the extension read. It keeps the round as it was for the second
case, so a read that the round does not allow passes as an extension read,
and a later fetch fails if the engine took a turn for it. The completion
credit of such a slot, and of a slot after a job with EXT fetched before
that job's data, counts as unknown until the next record of the ring. A
ring whose next slot is such an extension counts as either eligible or not,
because the interface lets the engine fetch that slot as a descriptor until
it admits the first slot and takes it over then. The
AXI monitor lets a write beat that touches the output scale words of a job
enable whole 4-byte words only, each of them a scale word. Every other
write except a record has all strobes set.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - fp8_decode_d64, fp8_decode_d128
     - One-token jobs of 4 heads with FP8_IN, FP8_OUT and both, beside a
       BF16 job, three rounds on two rings of 8 slots.
     - States, outputs, scale words and records match the model, and at
       least one pair has its extension slot after the wrap.
   * - fp8_prefill_d64, fp8_prefill_d128
     - Jobs of 48 (d = 64) or 32 (d = 128) tokens and 2 heads in the same
       three mixes, the FP8_OUT profile rounding toward zero and the
       profile with both bits using the quadratic map.
     - As above.
   * - fp8_dense_f1, fp8_dense_f1_d128
     - E4M3 q, k and v packed as ``[T][H][d]`` beside BF16 g and output
       packed as ``[T][H][2d]``, in vector and in scalar gating, and once
       with an E4M3 output. Each context also runs a job with the usual
       layout.
     - States and outputs match the model.
   * - fp8_input_edges, fp8_input_edges_d128
     - Every other byte of the q, k and v rows is one of 0x00, 0x80, 0x01,
       0x81, 0x07, 0x08, 0x7E, 0xFE, 0x7F, 0xFF, 0x38 and 0xB8, and every
       other row scale one of +0, -0, the smallest and largest subnormals,
       -1, -2, +inf, -inf, a quiet and a signalling NaN, 2^-126 and 1, under
       the identity, ReLU, ELU+1 and quadratic maps.
     - States, outputs, NONFINITE and records match the model.
   * - fp8_output_rows, fp8_output_rows_d128
     - One-token jobs with the identity map, no gating and no normalizer,
       to nearest and toward zero, giving a row of zeros (q = 0), a row
       with one NaN (one v element 0x7F), a row with one infinity (one v
       element 448 with scale 2^120) and a row of magnitude below 2^-124.
     - Outputs match the model, and the model's rows are the ones aimed
       at: all bytes zero with scale 1.0, exactly one byte 0x7F or 0xFF in
       the NaN and infinity rows, and the scale word 2^-126 of a row
       exponent clamped at -126.
   * - fp8_interleave
     - Four contexts of each head dimension on two rings of 8 slots, two
       jobs each of 4 to 30 tokens under two BF16 and three E4M3 profiles,
       queued four contexts at a time before the doorbells.
     - States and outputs match the model, and a pair crosses the wrap.
   * - fp8_profile_flip
     - A 1,024-token job holds version 1 of each of two slots while FP8_IN
       and FP8_OUT are flipped on both, then flipped back. Jobs with the
       old and the new EXT setting follow each flip, and two run while the
       second flip waits.
     - The first flip is current at once with the old buffer held once,
       and the second is pending until the long jobs end, which report
       version 1. Jobs with the EXT setting of the current buffer run on
       it, those with the other setting complete with BAD_DESC and version
       0, and the jobs during the pending flip run on version 2.
   * - fp8_ring_rollback
     - A ring of 4 areas and a ring of 5 set up by RESET in the submission
       ring, E4M3 jobs of 1 to 5 tokens, ROLLBACKs of 1 and 2 positions and
       a MIGRATE to a ring of 4, all in one submission ring.
     - Entries, every area they name, outputs and records match the model.
   * - fp8_bad_desc
     - Pairs with EXT against a profile with neither bit, and jobs without
       EXT against FP8_IN and against FP8_OUT. Reserved bits in each slot,
       extension opcodes 0 and 14, a lone extension slot and a command
       descriptor with EXT. Misaligned q and o scale bases and E4M3
       strides, and a pair with both a reserved bit and a misaligned
       stride.
     - Each completes with BAD_DESC or BAD_ALIGN (BAD_DESC where both
       apply), version 0 for BAD_DESC, and changes nothing. A pair on each
       profile then runs.
   * - fp8_scale_errors
     - SLVERR on a beat of k scales of an FP8_IN job, on the output scale
       beat of an FP8_OUT job, and on the q scales of an FP8_OUT job, which
       never reads them.
     - INPUT_READ, OUTPUT_WRITE and OK, as the model gives. Both failed
       contexts complete their next job with CTX_FAULTED and run again
       after RESUME.
   * - fp8_pair_last_credit_f2
     - Two records of ring 0 are left unread in a completion ring of 4, so
       a pair takes its last credit, while 18 jobs of 48 tokens on the
       other three rings fill the job table.
     - The pair's record is written before the host releases a slot, and
       the fetch monitor saw at least one extension read outside the
       round.
   * - fp8_pair_quiesce_f2
     - CTRL.QUIESCE is written as soon as the first slot of a pair is read,
       once on the last credit of its completion ring and once with free
       credits, with a memory latency of 100 cycles. The quiesce is cleared
       2,000 cycles after STATUS shows RD_IDLE and WR_IDLE.
     - RD_IDLE and WR_IDLE are reached, the extension slot is not read
       while the quiesce holds (it may have been fetched as a descriptor
       before it), STATUS.IDLE is not set without the pair's record, and
       after the quiesce the slot is read and the pair completes and
       matches the model. On the last credit the extension read is seen
       outside the round.
   * - fp8_pair_tail_split_f2
     - Nine pairs, each published by an SQ_TAIL write that covers the first
       slot and a second one 0 to 320 cycles later, while the other three
       rings run BF16 jobs.
     - Each pair either runs and matches the model or completes with
       BAD_DESC, its extension slot then giving a BAD_DESC record of its
       own. The test prints how many pairs were split.
   * - fp8_first_slot_error_f3
     - SLVERR on the first slot of a pair that takes the last credit, then
       SQ_CTRL.RESTART without an SQ_HEAD write.
     - One DESC_READ record, HALTED set, no record for the extension slot
       before the restart, one BAD_DESC after it, and every table entry
       unchanged. A pair then runs on the ring.
   * - fp8_two_slot_ring_f5
     - Pairs on a ring of 2 slots, each first slot published alone and its
       extension slot after the first slot's record, at both slot
       positions.
     - The first slot and the extension slot each complete with BAD_DESC,
       and the context is unchanged. A pair on a larger ring then runs.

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
     - the second or third next record of one ring, which carries neither
       the descriptor read error nor the context entry read error (the
       model cannot apply a job whose entry read failed)
     - the ring faults, and its dropped records plus the failed one equal
       the jobs that lost their record, which are applied to the model

The scoreboard checks the five invariants at the ports:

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
   * - Record order
     - In every top-level test, each record written on the W channel must
       follow the records of the older entries of its context (of every
       context for INVALIDATE with ALL) unless it carries an admission code
       or ABORTED, where an entry is older when it lies earlier on the same
       ring, when its descriptor was read before the other's descriptor read
       or CMD_POST, or when it is a command queued before the other was
       posted or rung in.

Ring contexts are checked at every record in ring_random_1, where the
host runs the model. After each job or command
that wrote the entry of a ring context OKAY, the model keeps that entry and
a 64-bit hash of the state and of z of every head in the current area and
in each area of its run. The scoreboard hashes the same areas in device
memory when the engine's entry write is answered OKAY, because a later job
may spill into them before the host reads the record. At the record of a
step that completed OK the engine must have written exactly the model's
entry, so a wrong ``cur`` or ``run`` of any head fails there, and every
area hash must match. Areas outside the run and FRESH heads are not
compared. The scoreboard applies the same check in every top-level test,
but the stress working set holds A/B pairs only, so the stress runs check
no ring context. A state word flipped by the memory model in a spill
that joins the run failed ring_random_1 at the record of the job that wrote
it, at each of three points tried, while the comparison of idle contexts
alone passed all three.

The run in ``make test`` (stress_1) takes three epochs of 16 draws with at
most 512 tokens. stress_2 and stress_3 are the same run with other seeds,
and stress_long_1 to stress_long_3 take nine epochs of 40 draws with up to
4,096 tokens. All five run in ``make targets``.

The ring RTL passed 28 further runs beyond ``make test``: stress_long_1 to
stress_long_3, the rows of stress_1 and ring_random_1 with ten more seeds
each (2101 to 2110 and 1101 to 1110), and ring_random_1 on mel_c256,
mel_j4, mel_j32, mel_p4 and mel_p16, which allow rings of 10 because the
ring size does not depend on the build. The rows with other seeds or
builds are not in any test list, so ``make test`` does not repeat them.
Seeds 1103 and 1110 of ring_random_1 first failed on a refused ROLLBACK
whose FAULTED write was answered SLVERR, where the model gave
ROLLBACK_RANGE and the engine TABLE_WRITE. The model now gives TABLE_WRITE,
the code that section Errors of the interface specification gives a
command whose entry write fails, and the 28 runs passed with it.

ring_random_2 to ring_random_4 in ``make targets`` are ring_random_1 with
seeds 4101, 4104 and 4107, three of ten further seeds (4101 to 4110) of
which only 4107 failed. Four runs of six epochs (seeds 4111 to 4114)
passed. Seed 4107 failed first. In its third epoch a ROLLBACK of an A/B
pair is refused and its FAULTED write is answered SLVERR, so the ROLLBACK
gets TABLE_WRITE and the fault bit is set over the cached ACTIVE entry. A
job behind it gets CTX_FAULTED, and a MIGRATE to a new A/B pair then
completes OK and writes the entry with state FAULTED and fault code 0,
where the model wrote the cached state ACTIVE. The interface specification
did not say which. It now gives the engine's rule (section Errors): while
the fault bit is set the cached entry is written as FAULTED, so that the
entry in memory agrees with the fault bit after an engine reset. The model
follows it, and seed 4107 passes.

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
       and one with a joint reset. ``make test`` runs the prefill,
       state_write_error and stress tests of each build, and ``make
       targets`` the decode, cmd_sequence and reset_traffic tests (see CI).

Macro build
-----------

Five of the directed tests also run on the macro build, in which the RAM
wrappers hold the simulation models of the ASAP7 macros
(``dv/tb/asap7/tests.list``): decode_d128_h4_asap7, prefill_d128_t64_asap7,
prefill_d64_t512_asap7, norm_on_off_asap7 and feature_maps_asap7. Each has
the stimulus and checks of the test of the same name without the suffix.
The unit tests common_ram_1r1w_asap7 and common_ram_1p_asap7 run the
testbenches of common_ram_1r1w and common_ram_1p on the macro build, where
``MEL_ASAP7_MACROS`` gives them five two-port and eight single-port shapes.
They check every read against a reference array, and the macro, fold, rows
and columns that the wrapper chose for each shape against a least-area
tiling worked out for the testbench. The single-port shapes take every
macro that can win, which leaves out 64x256 and 256x256 because a tiling of
64x21 or 256x32 macros is always smaller. common_fifo_asap7 runs the FIFO
test with two queues of more than 4,096 bits, which are kept in a RAM.

Unit tests
----------

Each unit has a testbench of its own under ``dv/unit`` with behavioural
neighbours. The scheduler testbench keeps a reference of every context,
advanced over the submissions in fetch order, and checks each record's code
against it, the context table against it at the end, lookups and
admissions in fetch order, starts and updates only after the older entries
of the context have retired, records of one context in fetch order, and no
page for two entries of one context.
Its copy model checks that a MIGRATE reads only non-FRESH heads, fills a
free half of the copy buffer, drains each half once to the same offset of
the new area A, and writes the table only after every copy has returned.
The write engine testbench fails a ready raised for two clients at once or
for a request that has not waited a cycle, and a request taken after the
first cycle of a quiesce or fatal error.
Its reference follows ring contexts as the interface specification gives
them: the commit of ``cur`` and ``run``, the write-ahead of a job whose
range reaches into a run, ROLLBACK accepted and refused, and commands
placed in the rings as descriptors. Its context cache model applies AHEAD,
ROLLBACK and COMMIT updates to its table and checks each against the
reference, and it fails a spill of a job that needs a write-ahead before
the OKAY answer of that write-ahead.
A second set of checks is bound into mel_sched in every scheduler test. It
takes each head's areas from the start fields of its entry and checks that
spill i of a head leaves after the pass of token T-W+i has finished, writes
area ``cur+i`` at the head's state and ``z`` offsets, is a snapshot exactly
when i is below W, and waits for the write-ahead. It also checks that no
pass of a page starts while its snapshot is read out, and that a migration
reads and writes each burst of areas ``cur-i`` and ``-i`` once and nothing
else.
The table lists the unit tests of the copy engine, the context cache, the
pass order, the record order, the refused commands, ring contexts, the
address carries, the take-over of an extension slot, the response watchdog and
the macro RAMs.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - sched_pass_order
     - Eight jobs of four heads and 12 tokens on eight contexts across the
       four rings, so that several pages ask for passes at once.
     - Each pass goes to the page that a round-robin model gives, starting
       at page 0 after reset and moving past each granted page. At least 20
       passes are chosen among two or more pages.
   * - sched_record_order_1, sched_record_order_2
     - Sixty one-token jobs on four contexts of four heads, a third of them
       with a head range past the context and a third with a profile of
       the other dimension, while the record port is ready in about one
       cycle of seven.
     - Every record follows the records of the older entries of its
       context, so a job that fails its start check never passes the
       record of the job it waited for.
   * - sched_copy_heads
     - MIGRATE of a 32-head context at d = 128 and of one at d = 64, each
       with some heads FRESH, and a job behind each.
     - Exactly the non-FRESH heads are copied, 1,032 beats for a d = 128
       head and 260 for a d = 64 head, every beat once and with the data of
       its source offset. The jobs behind read the new areas.
   * - sched_copy_rd_err
     - MIGRATE of an 8-head context (test copy_read_error) whose copy read
       of head 5 returns an error, then a job of the context.
     - The migration completes with STATE_READ, the failed half is never
       written out, the table is not written, and the job runs on the old
       areas.
   * - sched_copy_wr_err
     - MIGRATE of a 6-head context (test copy_write_error) whose last copy
       write returns an error, then a job of the context.
     - The migration completes with STATE_WRITE without a table write, and
       the job runs on the old areas.
   * - sched_copy_abort, sched_copy_abort_2
     - A RESET behind a long MIGRATE, landing before its commit point, and
       a RESET of another context held back until the table write of its
       MIGRATE has been issued, each with a job behind.
     - The first migration completes with ABORTED and writes nothing. The
       second completes with OK, and its context keeps the new areas
       through the RESET.
   * - sched_copy_two
     - Two MIGRATEs of different contexts waiting at once, jobs behind
       each, and a second MIGRATE of the first context.
     - The migrations share the copy engine in turn, each half holds one
       migration's data at a time, and every context ends on the areas of
       its last migration.
   * - sched_migrate_load
     - Eight jobs of eight heads and 64 tokens with a fill latency of 1,200
       cycles saturate the read channel, which gives a copy one burst in
       eight. Two MIGRATEs of 2-head contexts run beside them, with the
       copy write channel ready half of the time.
     - Each migration is recorded before a quarter of the cycles that the
       load takes to its last record.
   * - sched_copy_reorder_1, sched_copy_reorder_2
     - The migration mix and the copy of every head shape with the beats of
       the two open copy reads interleaved, and a copy completion in the
       same cycle as its last beat.
     - As sched_copy_heads, and the run shows both cases taking place.
   * - sched_addr_carry_1, sched_addr_carry_2, sched_addr_carry_3
     - The multi-job, prefill and migration mix runs with every tensor
       address, state area and new area of a MIGRATE placed just below a
       4 GiB boundary, so that head offsets carry into the upper 32 bits.
       The state records carry from head 4 of area A, head 1 of area B and
       head 2 of a new area A, and every z record carries.
     - Each head task's tensor, gate and output addresses against the
       descriptor address plus the head offset, and the fill, spill and
       copy addresses against the area plus the head offset, as in every
       run.
   * - sched_ring_cmds, sched_ring_cmds_2
     - Commands of every opcode as descriptors among jobs and posted
       commands, opcodes 8 to 15, one reserved bit of every reserved field,
       RESET with NEW_AREAS and MIGRATE to rings of 1, 2, 11 and 15 areas,
       to a stride of 0 and to a stride with upper bits, a posted RESET to
       a ring of ten areas, and a command descriptor whose read fails
       followed by a command and a job of its ring.
     - Codes OK, BAD_DESC, BAD_CMD, BAD_CTX, DESC_READ and SQ_HALTED, each
       command record with its ring, ring index, kind and host tag, and the
       context table as the reference gives.
   * - sched_rollback, sched_rollback_2
     - ROLLBACK of 1 and 2 positions on rings of three, four and ten
       areas, posted and from a ring, then ROLLBACK of 0, 9 and 15
       positions, of no head, past the head count, over a FRESH head and
       past a run, each followed by RESUME, ROLLBACK of 8 positions on one
       head of the ring of ten, ROLLBACK of SUSPENDED, FAULTED, INVALID and
       A/B contexts and of entries with RING 1 and 12, and a ROLLBACK
       behind a long job with a RESET behind it.
     - OK with the update of ``cur``, ``run`` and the host tag,
       ROLLBACK_RANGE with a FAULTED context, the state codes without an
       update, CTX_INVALID for the bad rings, ABORTED for the ROLLBACK that
       the RESET passes, and SUSPEND, DELETE and RESET accepted on a bad
       ring.
   * - sched_ring_jobs_1 to 3
     - Seventy jobs of 1 to 12 tokens, ROLLBACKs and RESUMEs on five rings
       of 3 to 10 areas with random current areas, runs and FRESH heads.
     - Codes, spill areas and snapshots, the write-aheads that the
       reference expects and no other, and the context table at the end.
   * - sched_ahead
     - Seven jobs whose every head reaches into its run, with write-ahead
       answers 700 cycles late.
     - No spill of a job before its write-ahead returns OKAY, and at least
       three write-aheads answered while a spill of their job waited.
   * - sched_ahead_fail
     - A job whose write-ahead fails, then a job, RESUME and a job of the
       context.
     - TABLE_WRITE without a further table update, CTX_FAULTED for the
       next job, and OK after RESUME.
   * - sched_ahead_abort
     - A RESET let in once the job before it has sent its write-ahead,
       whose answer takes 3,000 cycles.
     - The job completes with ABORTED after the answer, and the job
       behind the RESET runs on the reset context.
   * - sched_ring_migrate, sched_ring_migrate_2
     - MIGRATE from a ring of ten to a ring of four, from a ring of four
       with FRESH heads to a ring of ten, from a ring of three to an A/B
       pair and from an A/B pair to a ring of ten and on to a ring of
       three, with current areas that wrap when the run is copied. A ring
       of ten moves to another ring of ten with runs of eight, and a
       ROLLBACK of eight follows. Each move is followed by a job.
     - Every copy read and write against the areas that the reference
       names, the migrated entry, codes and the context table at the end.
   * - sched_snapshot_stop, sched_snapshot_stop_2
     - Jobs of five and six tokens on rings of four and ten whose first
       snapshot write fails, with the state buffer answering 300 to 450
       cycles after the spill, then RESUME and a job on each context.
     - STATE_WRITE with the context faulted, OK after RESUME, and both
       failures raised while the snapshot was still being read out.
   * - sched_admit_take_alloc
     - Two pairs on mel_sched_admit whose extension slot is taken over in
       the cycle that it is allocated, into an entry last held by a job of
       another ring and into one last held by a posted command, with a job
       of the ring behind the second pair.
     - Each pair is admitted once with OK and takes its extension from the
       taken entry, which is dropped without admission, the job behind
       follows, and both take-overs fall in the cycle of the allocation.
   * - csr_desc_carry
     - Four rings whose bases lie just below a 4 GiB boundary, one of them
       below 2^63, fetched through two wraps each. Ring 0 is first fetched
       alone.
     - Every descriptor address against the ring base plus 64 times the
       index, the indices of each ring in order, and ring 0 fetched every
       second cycle while alone.
   * - fmap_addr_carry
     - Heads whose q, k, v or g rows cross a 4 GiB boundary (one of them
       at 2^63), packed and strided, and two heads with token strides near
       2 GiB and 4 GiB, whose token offsets pass 32 bits.
     - Every operand against the model, read from the testbench's own
       memory at the base plus the token offset.
   * - sched_cmd_errors, sched_cmd_errors_2
     - Commands with opcodes 0 and 9, RESETs with head counts 0 and 33, a
       SUSPEND and an INVALIDATE of a context past the count, and an
       INVALIDATE with ALL of one. A context FAULTED by a state read error
       then gets SUSPEND, a job, RESUME twice and a job, and a second
       context is suspended twice. Jobs with 4,097 tokens, a profile of the
       other dimension and heads past the context's count.
     - Codes BAD_CMD, BAD_CTX, CTX_FAULTED, CTX_SUSPENDED, CTX_INVALID for
       RESUME of an ACTIVE context, BAD_TOKENS, DIM_MISMATCH and
       HEAD_RANGE, with OK for the INVALIDATE with ALL, the first RESUME
       and the last job, and the context table as the reference gives.
   * - fmap_deep
     - Two strided, vector-gated heads of 40 tokens at d = 64, every
       request accepted and beats returned in 3% of the cycles, so that 64
       reads of one fetch page are in flight.
     - Outputs match the model, and 64 reads of one page are in flight at
       some point.
   * - fmap_long_gate, fmap_long_abort
     - Scalar-gated token streams long enough to wrap the gate ring, and
       long streams cut by aborts.
     - Every pass of every head up to its abort is checked against the
       model, and no pass is missing.
   * - ctx_shared_1, ctx_shared_2
     - Two contexts sharing the cache under random fills, updates and
       failed reads, so that a refill runs through a line lost to a failed
       read while the context's new line has a write in flight.
     - Cache contents and responses match the testbench's reference of
       the table.
   * - ctx_single
     - One context under random lookups, updates, refills and failed
       transfers, so that every lookup hits or waits on the same line.
     - Cache contents and responses match the testbench's reference of
       the table, and every table access falls inside the one entry.
   * - ctx_ring
     - Entries filled and written back unchanged, every eighth with a RING
       of 1, 2 or 11 to 15. Eight commits on an A/B pair. On rings of 3, 4
       and 10, COMMIT and AHEAD of 1 to 12 tokens on heads that are all
       FRESH, none FRESH or mixed, and ROLLBACK of every distance from 1
       to the smaller of R-2 and 8 with head 0 passing area 0. On a ring
       of 4, a failed entry write of each update kind.
     - Every entry write and the cached line after each update against the
       testbench's reference. Entries written back byte for byte. An A/B
       commit inverts the select bits of its heads and clears their FRESH
       bits. A failed write is answered with an error, leaves ``cur``,
       ``run`` and FRESH as they were and shows the context FAULTED. The
       test fails unless A/B commits, FRESH commits, wraps of the current
       area, capped runs, write-ahead cuts, rollbacks and rollback wraps
       have all occurred.
   * - ctx_ahead_copy
     - A write-ahead on a ring of 4 cuts the run of head 0 from 2 to 1. Its
       write response is held until six fills of other contexts are
       waiting, then the response and the six fill beats arrive in
       consecutive cycles, and a FAULT of the same job is sent as soon as
       the write-ahead is answered.
     - The write-ahead is answered no earlier than six cycles after its
       response, so the fill beats held off its copy into the line RAM,
       and the FAULT writes run 1 with the context FAULTED.
   * - err_watchdog_top
     - A stall with the watchdog limit at 2^32 - 1, its count forced to
       2^32 - 16 and left to run on for 64 cycles.
     - FATAL rises exactly when a stall counter kept by the testbench
       reaches the limit, and stays high while the count saturates.
   * - err_watchdog_late
     - The same stall with the limit at 0, then a limit of 16 written once
       the stall has passed 2^32 cycles.
     - FATAL rises at the next edge.
   * - common_ram_1r1w_asap7, common_ram_1p_asap7
     - As common_ram_1r1w and common_ram_1p, on the macro shapes above.
     - Every read, and the macro, fold, rows and columns of each shape.
   * - rd_copy_cap
     - Eight fill bursts whose data the memory holds fill the cap, with
       more fill bursts waiting. A copy read waits while seven token bursts
       pass it, and a token and a descriptor request follow. The memory then
       returns one fill burst, and random traffic follows.
     - The token and descriptor bursts appear on AR within 64 cycles while
       the cap is full, no fill or copy burst appears before the return,
       and the first fill or copy burst after it is the copy.
   * - wr_copy_id
     - 48 spill bursts whose responses the memory holds fill the four
       places of every write ID. A copy write waits while seven records
       pass it, and a record and a table write follow. The memory then
       answers one burst of the next write ID, and random traffic follows.
     - The record appears on AW within 64 cycles, no table or copy write
       appears before the response, and the first write after it other
       than a record is the copy.
   * - wr_copy_held
     - As wr_copy_id, with a spill, a z spill, an output and a table write
       split and waiting beside the due copy, and eight records on the four
       rings. Then AW is held while four records fill the AW queue and a
       fifth waits, one write ID is freed and AW is released. Last, a copy
       write is made due among 64 one-beat bulk and table writes, and its
       write data is withheld until 64 cycles after its AW.
     - The eight records appear on AW within 64 cycles and no other write
       does. After the release the first write other than a record is the
       copy, with at most the four queued records ahead of it. The copy
       without data appears on AW, at least three bursts follow it, and the
       next W beat belongs to the copy.
   * - sbuf_snapshot_1, sbuf_snapshot_2
     - The random page traffic of sbuf_random_1, with snapshot spills of
       pages that then take more array reads and writes before their last
       spill. A page takes at most four snapshots in one task.
     - Every spill beat and array read against the page contents kept by
       the testbench, so a snapshot must leave the page as it was, and at
       least one snapshot taken.
   * - norm_snapshot_1, norm_snapshot_2
     - Runs of two, three and eight pages, with a snapshot spill of
       ``z`` after 40 or 80 percent of the passes that are not a head's
       last, while the other pages' passes go on.
     - Each snapshot and last spill of ``z`` and every output element
       against the reference model, so ``z`` must come through a snapshot
       unchanged.

E4M3 reference model
--------------------

The E4M3 functions of the reference model are checked against ml_dtypes
(its ``float8_e4m3fn`` type), an implementation of the OCP formats that
shares no code with the model, and against exact rational arithmetic in
Python. The tests install ml_dtypes with pip when it is missing, so the CI
machine needs it beside NumPy. Jobs are checked against a recomputation in
Python that takes the FP32 operations from the model, which model_fp_ops
checks on their own, and the E4M3 conversions from ml_dtypes and the exact
arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checked against
   * - model_fp8
     - Every widened pattern. 40,000 random values narrowed at random row
       exponents, and every midpoint between E4M3 neighbours with the
       values just above and below it, 2^-6, 2^-10, 448 and signed zeros.
       Rows of up to 128 values with NaNs, infinities and zeros.
     - ml_dtypes for widening and for narrowing to nearest, a search over
       every finite E4M3 value for both rounding modes, the smallest row
       exponent found by exact search, 2^s for the scale word, and the
       exact FP32 product for the input scaling
   * - model_job_fp8
     - Jobs with FP8_IN, FP8_OUT or both, at d = 64 and 128, with dense
       ``[T][H][d]`` E4M3 tensors beside BF16 tensors. Scales of zero,
       subnormals, NaN and infinity. Rows whose outputs equal v, so ties,
       the subnormal range, a peak of 448 and just above it, and the
       clamp of s at -126 are reached. Every admission rule of a pair and
       errors on E4M3 rows and scale beats.
     - The recomputation, for states, ``z``, output bytes, scale words,
       records and the words past the last output scale, which must keep
       their values
   * - model_numpy
     - The six configurations below, each one 2,048-token job on a fresh
       context of one head.
     - A float64 recurrence on the widened BF16 inputs, or on the
       dequantized E4M3 inputs (the pattern's value times its row scale)

An E4M3 output is measured in E4M3 ulps at the row scale the model wrote:
the ulp of ``|r| / 2^s`` in E4M3 (at least 2^-9) times ``2^s``, for the
float64 value ``r``. The targets are 99.9 percent of outputs within 1 ulp,
in BF16 or in E4M3. Seed 1 gives these figures.

.. list-table::
   :header-rows: 1
   :widths: 52 16 12 20

   * - Configuration
     - Within 1 ulp
     - Misses
     - Largest error
   * - d = 64, vector gating, normalized
     - 100.000%
     - 0
     - 0.796 BF16 ulp
   * - d = 64, scalar gating, unnormalized
     - 99.998%
     - 2
     - 1.131 BF16 ulp
   * - d = 128, vector gating, normalized, toward zero
     - 99.995%
     - 12
     - 2.791 BF16 ulp
   * - d = 64, vector gating, normalized, FP8_IN
     - 100.000%
     - 0
     - 0.524 BF16 ulp
   * - d = 64, scalar gating, unnormalized, FP8_OUT
     - 100.000%
     - 0
     - 0.500 E4M3 ulp
   * - d = 128, vector gating, normalized, toward zero, FP8_IN and FP8_OUT
     - 100.000%
     - 1
     - 1.000 E4M3 ulp

Every configuration uses ELU+1 and epsilon 1e-3 (``0x3A83126F``). Elements
of q and k are drawn from U(-2, 2) and of v from U(-1, 1), and decays from
[0.9, 1) as in the BF16 configurations. With FP8_IN each row is quantized
to E4M3 to nearest with the FP32 scale ``max|x| / 448``, written 4 bytes
per token from each scale base. The E4M3 rows are d bytes apart (E4M3
token stride d) and the BF16 rows 2d bytes apart. A top-level test that
runs the three E4M3 configurations in this way and matches the model bit
for bit gives the block the same figures, as top_long_2048 does for the
BF16 ones.

Target runs
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Run
     - Load
     - Checks
   * - target_reconfig
     - The prefill load, with context 0 split into jobs of 64 and 448
       tokens. During the second run, a profile commit every 2,000 cycles
       to slot 1, which two d = 64 decode contexts hold with a one-token job
       each, 16,000 cycles apart, a MIGRATE of context 0 between its two jobs and
       eight MIGRATEs of idle 8-head contexts.
     - The prefill contexts lose at most 1% against the first run, which
       has none of these. Every commit becomes current within 32 cycles of
       the last record acknowledgement of a job on its old bank (or of its
       own posting), timed by the AR of the PROF_STATUS read that first
       shows it. At least one commit waits for a drain and one supersedes a
       pending one. Every MIGRATE completes before the last record of the
       load, and the migrated areas match the model.
   * - target_decode
     - 64 contexts of 32 heads in one-token jobs.
     - R channel busy at least 80%, reported beside the W channel busy and
       the WREADY backpressure.
   * - target_rollback
     - 64 contexts of 32 heads at d = 64 on rings of 10, three rounds of a
       verify job of 5 tokens per context, each followed in the same
       submission ring by a ROLLBACK of 0 to 4 positions (0 sends none).
     - Every context runs through the model. Context 0 (the sample,
       ``+sampled`` of 1 by default) has inputs of its own, and its entry,
       the areas the entry names and its outputs are compared with the
       model after each of its records. The other 63 contexts reuse the
       inputs of its first job, with outputs of their own. The record of
       every job and ROLLBACK is compared with the model's. At the end of
       the run the table entry of every context in memory must equal the
       model's in all 64 bytes: state, FRESH, ``cur`` and ``run`` of every
       head, host tag, commit count and the other fields. Every area of
       every head in use, the ten of the ring whether the run names them
       or not, must hold the model's state and ``z``, compared by a 64-bit
       FNV-1a hash over the 32-bit words of the head's state and ``z`` in
       that area (20,480 areas). A failure names the context, the head, the
       area and its run position. In a scratch copy of the testbench, run
       with 8 contexts and two rounds, one byte flipped in the current area
       of one head in the memory model and one expected hash changed in
       another context each failed the run with that context, head and
       area named. The model's copy of the 640 ring areas (64 contexts of
       10) takes about 330 MiB, 528 KiB an area for 32 heads of state and
       ``z`` in 4 KiB pages, and the memory model holds the same areas. The
       full run peaks at about 2.2 GB resident, so the check fits within the
       machine's memory.
       W channel busy at least 80%. A ROLLBACK counts as runnable once the
       W beat of the record of the job ahead of it has passed and the R beat
       of its own descriptor has arrived, both seen at the port. From there
       to the W beat of its own record it may take at most 64 + 2 x 128
       cycles plus the round trip (AW to B) of its own entry write. The
       longest ROLLBACK is printed with its round trip.
   * - target_prefill_d64
     - The prefill load at d = 64.
     - Array busy is reported for information, because the 85% target is
       set for d = 128. The sampled context matches the model.
   * - target_prefill_ring
     - The prefill load (8 contexts of 8 heads, 512-token jobs, d = 128,
       150-cycle memory latency) with every context a ring of 10 areas
       (``+ring_areas``) at ``cur`` 0 and run 0. Each head writes W = 9
       areas: eight snapshots after tokens 504 to 511 and its last spill
       after token 512.
     - Array busy is reported for information, because the 85% target is
       set for A/B contexts. The sampled context matches the model, its
       entry and the nine areas the entry names (the current area and the
       eight of the run) included. The run also reports, from the pass
       interface and the AXI port, each head's snapshot hold (from the
       snapshot pass leaving the normalizer to the head's next pass), its
       step between passes away from the snapshots, the time a page takes
       from one head's last pass to the next head's first, the spill
       beats into the rings, and the idle cycles of the array split by how
       many heads were held and how many were between their first and
       last pass and not held.
   * - target_prefill_fp8, target_decode_fp8
     - The prefill and decode loads with FP8_IN and FP8_OUT set.
     - Array busy at least 85% in prefill and R channel busy at least 80%
       in decode. The sampled context matches the model.
   * - target_prefill_fp8_d64
     - The E4M3 prefill load at d = 64 (review finding F4).
     - Array busy is reported for information.
   * - target_long_2048_fp8_in, target_long_2048_fp8_out
     - One 2,048-token job in each E4M3 configuration of the NumPy accuracy
       check, quantized the same way: d = 64 with FP8_IN and d = 128 with
       both in the first run, d = 64 with FP8_OUT in the second.
     - States, ``z``, outputs and scale words match the model bit for bit,
       so the model's accuracy figures hold for the block.
   * - target_numpy_fp8
     - The NumPy accuracy check of the model, E4M3 configurations included.
     - At least 99.9% of outputs within 1 ulp in each configuration.

Time limits
-----------

Each row of a ``tests.list`` gives the test's time limit in seconds (the
sixth field). The limit counts CPU time, the user and system time of every
process of the run: the simulator's compile step, the simulation and any
process they start, with the time of those that have already ended. The
runner reads it from ``/proc`` once a second. A loaded machine stretches the
wall time of a run but not its CPU time, so it cannot time a test out, and a
hang is caught by the testbench's cycle watchdog.

``make test``, ``make test-unit``, ``make targets``, ``make mutants`` and the
netlist runs of ``make gates`` allow each run ``SIM_CPU_SCALE`` CPU seconds
(two) for every listed second, because the simulator keeps an output thread
busy beside its simulating thread. A test that runs as a row of a batch (see
CI) keeps its limit: the runner counts the CPU time of the row's processes,
and the build that the rows share counts to none of them.

A wall-clock limit of ten times the CPU limit stands behind it and ends a
run that sleeps or blocks. A run that reaches either limit is killed with
every process of its session and fails as a time-out, and the runner names
the limit. Every result line gives the CPU and wall seconds of the run, and
the last line of each log repeats them with the exit status or the limit. A
row of a batch is killed alone, and its log is the row's output, with the
batch's log beside it.

The equivalence proofs of the mutant runner, the formal runner's limit per
``.sby`` file and the merge and annotation steps of the coverage run are
limits on a tool, not on a test, and stay on wall time.

Coverage
--------

``make coverage`` builds every registered unit and top-level test in
Verilator with line, branch and user coverage and runs it. Tests that share
a file list, top module and C sources share one build, so each top-level
configuration is verilated and compiled once and every top-level test of it
runs on that binary with its own plusargs and seed. A build whose file list
holds no file of ``rtl/`` (the AXI memory model, the DPI model check) carries
no point and is left out. Each model runs on one thread, and its CPU limit is
three times the listed seconds (``--timeout-scale``). Each verilation and each
compile step of a build has a CPU limit of 3,600 s (``--build-timeout``),
summed over its compiler processes. The result lines give CPU and wall
seconds, and the summary gives the CPU time of all steps beside the wall
time of the run.

A build, which verilates, compiles and then deletes what its tests do not
need, and a test each take one of ``JOBS`` workers. The compile of a build
that holds the array runs ``--compile-jobs`` compiler processes. Work is taken
longest first. The tests of a finished build go ahead of any waiting build,
the builds that hold the array go first, and the other builds follow by the
summed time limits of their tests. Once a build has compiled, only its binary, its
logs and Verilator's list of the sources it read are kept, and the C++,
objects, archives and precompiled headers (up to a gigabyte for a top-level
build) are deleted. A later run reuses a binary whose commands and sources
are unchanged. The run-time library of Verilator is compiled by the first
build of a run and linked into the others, and a build without the array
compiles as one file, which needs no precompiled header.

``make coverage RESUME=1`` continues a run that was stopped. A test is not run
again when its log from the last run starts with the same command and shows a
pass, and its data is newer than its binary. Its data is merged as before, and
the summary gives the number of tests taken over. A test that failed, timed
out or was cut off shows no pass and runs again.

The run writes a record of its tests to ``build/coverage/tests.tsv``, one row
a test with its status, its CPU and wall seconds and its fields from the test
list. A test that ``make test`` starts from a random state (``@random_init``)
is left out, because it runs here from zero. ``make test COVERED=<record>``
takes the tests of the record from it instead of running them: such a test
passes only when its row shows a pass and its fields match the test list, and
a missing record fails the run. CI runs ``make test`` in this way after
``make coverage-ci``. The unit tests with a random start then run in both.

The builds that hold the array, the top-level builds and the array unit
build, differ from the others in three settings, all in
``dv/coverage/coverage.py``:

* The array cell and the adder tree are hierarchical blocks
  (``dv/coverage/hierarchy.vlt``). Each is verilated once and compiled with
  optimization. The rest of the model is compiled without it in the
  top-level builds and with ``-O1`` in the array unit build.
* Verilator's liveness optimization is switched off. Verilator inlines the
  testbench tasks at every call, and on the resulting processes that one
  pass took about 240 of the 300 s of a verilation.
* Loops of more than four passes are not unrolled, which halves the C++.

The models of the array, sbuf, fp and scheduler unit builds are compiled with
``-O1`` (``OPTIMIZED_TOPS``), and the other models without optimization. With
``-O1`` their tests ran 1.8 to 17 times faster (sbuf_random_2 in 2.5 s of
CPU time against 35.5 s, sched_prefill in 10.3 s against 36.7 s), each build
took 7 to 76 s longer to compile, and the eight tests compared wrote the same
coverage data. The ctx unit build took 551 s to compile with ``-O1`` against
71 s without, and the fmap unit build 57 s longer, about what its tests would
gain, so both are left without, as are the builds whose tests take a few
seconds.

Every build, and ``make lint`` as well, reads ``dv/verilator.vlt``, which
splits the per-level arrays of the FMA, the prefix adder and the
leading-zero count into one variable a level. Kept whole, each array looks
like a combinational loop to Verilator, and breaking these loops took about
200 s of each verilation or lint run of the whole design.

The FP primitives are counted in the fp unit build only
(``dv/coverage/datapath.vlt`` in every other build), and mel_array.sv in the
array unit build and the top-level builds. The array cells and adder trees
hold nothing but instances, so they carry no point of their own. In the
top-level build the 256 cells would each carry the points of their FP
primitives. Testbench sources carry no points.

Only passing tests add to the figures. The data of every passing test is
merged per source line, over all instances and parameter sets, and the
figures count the files in ``rtl/``. The run fails when a build fails, when a
test fails that is not listed in ``dv/coverage/known_failures.txt``, when the
merged data holds no RTL point, when a file in ``rtl/`` is in no passing
build, when lines or branches are below 90%, or when a cover point is not
hit. These checks apply to a run restricted with ``TESTS`` as well. Lines,
functions and cover points can be excluded in
``dv/coverage/exclusions.txt``, and every exclusion carries its reason. A
function that only sets localparams runs while the design elaborates and
never in simulation, yet Verilator gives its body line points, so such
functions are excluded by name: the macro choice of the two RAM wrappers,
the select groups of mel_fp_fma and mel_fp_add and the join masks of
mel_fp_compound_add. These masks held the four lines of mel_fp_compound_add
that earlier runs counted as never hit. The rest of that adder is continuous assignments
without a conditional operator, which carry no line or branch point, so the
file has no point left. The report is written to
``build/coverage/summary.txt``, the missed points to
``build/coverage/missed.txt`` and annotated sources to
``build/coverage/annotate/``.

``make coverage-ci``, which CI runs, takes every unit test
(``--kinds unit``) with the same checks. The formal twins of the unit tests
(``formal_*``), which run the unit testbenches with the proofs' properties
bound in, are left out. Over the unit tests alone the other unit tests hit
1,904 of the 1,944 line and branch points, and the twins hit none of the
other 40 and no cover point that the others miss. No top-level test is run
either. Ten top-level tests that ``make coverage-ci`` ran before
(prefill_d128_t64, cmd_sequence, decode_d128_h4, decode_d64_h32,
multi_ring, gating_modes, record_write_error, out_of_order, mig_read_error
and top_commit_held_queued) added no point to the unit tests. For the first
two this was checked on the RTL with ring contexts, by merging the data of a
``make coverage-ci`` run that still held them without their two files: the
figures and every cover point count came out the same. Their build of
mel_top took about 1,000 s of CPU time, and with their runs close to half of
the run.
``make test`` still runs all of them.

mel_top.sv is then in no build of the run. It holds only instances and
wiring, which carry no line or branch point, so the run takes it as wiring
(``--wiring``) instead of failing it as unbuilt. A file taken as wiring fails
the run when it holds a process, a loop, a function, a task, an ``if``, a
``case`` or a conditional operator, so that mel_top.sv is built again once
it has a point to count. The top-level testbench is therefore built in
Verilator only by ``make coverage``. A full
``make coverage`` takes far longer, because a top-level test runs four to
twelve times longer than in ``make test`` and the seven top-level
configurations each need their own build.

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
   * - c_ctx_ahead_shortens
     - A write-ahead shortens the run of a head of a ring context.
   * - c_sched_rollback_max
     - A ROLLBACK of 8 positions is applied.
   * - c_sched_rollback_refused
     - A ROLLBACK is refused with ROLLBACK_RANGE.
   * - c_sched_snapshot_beside_pass
     - A snapshot spill reads a page out while another page's pass is in
       the array.

Coverage results
~~~~~~~~~~~~~~~~

``make coverage-ci``, run by ``.ci/run`` on two cores of a machine shared
with other jobs, merged 114 passing tests, every unit test but the formal
twins and the two top-level tests that it ran then, in 1,062 s of wall
time. It reached 98.0% of lines (743 of 758) and 97.9% of branches (1,161 of
1,186), and every cover point was hit. Twelve functions are excluded, all of
which only set localparams. The top-level build took 76 s to verilate and
886 s to compile and was the longest step, and the array unit build 7 s and
108 s, against 362 s and 1,434 s before its cells and trees became
hierarchical blocks. Each unit build took under a minute. The whole of
``build/`` held at most 868 MB during the run, sampled every 30 s, while the
top-level build compiled, and ``build/coverage`` held 88 MB at its end,
against 5.2 GB before the builds were pruned.

With ring contexts, ROLLBACK, the write-ahead and snapshots in the RTL,
``make coverage-ci JOBS=4`` was run from an empty ``build/coverage`` on a
shared eight-core machine whose load average fell from about 13 to 1 during
the run. It merged 140 tests, every unit test but the formal twins and the
two top-level tests of ``COVERAGE_CI_TOP``, in 533 s of wall time and
2,838 s of CPU time. The top-level build took 89 s to verilate and 388 s to
compile. The run reached 98.4% of lines (839 of 853) and 97.9% of branches
(1,306 of 1,334), with all twelve cover points hit and the 14 functions
above excluded. In ``.ci/run`` on a clean clone with six jobs on eight
shared cores, the same 140 tests merged in 576 s with the same figures.

A later run on the same RTL, with the unit tests and the same two top-level
tests and with the array, sbuf, fp and scheduler models compiled with
``-O1``, took 2,540 s of CPU time with ``JOBS`` = 2 on a shared machine,
1,396 s of it in the mel_top build and its two tests. It reached the same
figures and the same count for every cover point. The present
``make coverage-ci`` command, given ``--resume`` on that run, merged the 138
unit tests alone and reached the same figures and counts again. Run afresh
with ``JOBS`` = 2 on the same machine, it took 1,124 s of CPU time and 629 s
of wall time, with the same figures and counts. Those runs were made on
the RTL before the mends of the clock paths (the area offset function and
the registered operands of the snapshot step and the update answer). On
the final RTL, in the two-core ``.ci/run`` of the test plan's CI section,
the 138 unit tests reached 98.4% of lines (837 of 851) and 97.9% of
branches (1,306 of 1,334), with all twelve cover points hit.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Files below 95% of lines or branches
     - Lines
     - Branches
   * - mel_csr_cq
     - 36 of 37
     - 30 of 32
   * - mel_csr_fetch
     - 41 of 44
     - 47 of 48
   * - mel_fmap_map
     - 5 of 5
     - 5 of 6
   * - mel_fp_lzc
     - no line points
     - 3 of 4
   * - mel_norm_den
     - 17 of 17
     - 15 of 18
   * - mel_prof
     - 16 of 16
     - 29 of 32
   * - mel_sched_jobs
     - 62 of 64
     - 69 of 74

Before sched_ring_migrate and sched_snapshot_stop were added, no test of the
run moved a ring context with a run, and no page was stopped while its
snapshot was read out. Those cases held six branch points of mel_sched_copy,
one of mel_sched_retire and a line and a branch of mel_sched_pages. Four
points of the ring and rollback logic are still not hit. Three of them are
the failing side of a check that the scheduler never reaches: the error
answer of mel_ctx to an update opcode that is not defined, the branch of the
function behind ``a_update_keeps_ring`` in mel_ctx that finds a current area
or run outside its ring, and the branch of the function behind
``a_rollback_range`` in mel_sched_jobs that finds a head of the ROLLBACK
that is FRESH or whose run is shorter than the ROLLBACK. The fourth is the
default arm of the next state of the copy cursor in mel_sched_copy, whose
six states leave two encodings unused. None of them is excluded.

The full ``make coverage`` on the release RTL, with ``JOBS`` = 5, ran in one
part of 44 minutes (11,613 s of CPU time) and ran every one of the 245
simulation tests of the test list of that time, top_migrate_starve at 128
tokens a job as in ``make test``. Every test passed. They reached 98.5% of
lines (775 of 787) and 98.0% of branches (1,202 of 1,226), with 14
exclusions, and every cover point was hit. The four tests of failed table
writes that reach memory came into the list after that run.

top_long_2048 timed out at 1,080 s in the first two parts, while the load
average was 30 to 70 on eight cores and each Verilator model got about a
third of a core. The test ran with ``--timeout-scale 10`` in the fifth part,
when the load had fallen to about 12, and passed in 919 s. Its output and
state match the model bit for bit, so the time-outs came from the load.

Formal proofs
-------------

``make formal`` runs every SymbiYosys file under ``dv/formal`` except the
``*_deep.sby`` files, and fails when a task fails, stays undecided or runs
past 30 minutes. ``make formal-deep`` runs the ``*_deep.sby`` files, which
are too long for CI. The properties, the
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
     - Bounded, 12 cycles, two jobs, and 17 cycles in ``make formal-deep``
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

   * - mel_wr (COPY client)
     - Bounded, 10 cycles, two jobs
     - no failure found
     - formal_wr_sva_1, formal_wr_sva_2
   * - mel_rd
     - Bounded, 9 cycles with all five clients and 11 cycles with the FILL
       and COPY clients. Covers to 17 cycles.
     - no failure found
     - formal_rd_sva_1 to 3
   * - mel_sched
     - Unbounded, k-induction at depth 3, with four jobs and four pages and
       with two jobs and two pages. Neighbours as free inputs, MIGRATE
       allowed, descriptors of any opcode. Covers to 24 cycles, the record
       order of one context, a write-ahead and a ROLLBACK among them.
     - proved
     - formal_sched_sva_1 to 11

The proofs of mel_prof and mel_csr_cq close by induction only with lemmas
that tie the unit's registers to the checker's own count of references,
credits and records. A proof that fails its induction step with no failure
in the base case ends undecided, and ``make formal`` reports it as a failure.
The cover tasks of mel_rd and mel_sched show at which step each case is
first reached, and the formal README lists them. Entry reuse (steps 8 and
9) lies within ``make formal``. The cover task of mel_sched reaches every
scheduler cover but the page handoff within its 24 steps, from a command
taken from a ring (step 8), a ROLLBACK update (step 11) and a write-ahead
answered OKAY (step 14) to a page set up again after its release (step
22). The cap of eight FILL and COPY bursts (step 13) and a due copy (step
14) of the shipped read engine lie beyond its runs, so those cases are
checked only by their concurrent assertions in simulation. The page
handoff, a page taken by an entry that waited for an older entry of its
context, was reached at step 37 by ``make formal-deep`` in a steered
environment, on the scheduler as it was before ring contexts were added.
The per-stream order of mel_rd is proved within each AXI ID, since beats of
different IDs may return in any order and every beat carries its offset.

The assertion tests of the two newest proofs:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Checks
   * - formal_rd_sva_1 to 3
     - The mel_rd unit testbench in random, throughput and copy modes, with
       IDs reordered by the memory model.
     - Burst order and addresses per client, the place of every beat, one
       completion per request, no reuse of a request or burst entry before
       its last beat, at most eight FILL and COPY bursts in flight, the
       turn of a due copy, and a ready raised only for one waiting client
       with a free split and a free request entry, and not after a stop.
   * - formal_sched_sva_1 to 11
     - The mel_sched unit testbench in the multi, migrate_mix, reset,
       record_order, errors, cmd_errors, ring_cmds, rollback, ring_jobs
       and ahead_abort tests.
     - Admission and lookups in fetch order, one holder per page, no pages
       for two entries of one context, pages only for entries that hold a
       cache line, one record per allocation, no table update or record
       while a copy read of the entry is open, the records of one
       context in admission order, no spill while the entry's
       ``ahead_wait`` is high, one write-ahead per allocation, and
       ROLLBACK updates only for ranges their fields allow.

Lint
----

``make lint`` reads the product and the verification code with slang, which
runs with ``-Werror``, so any warning fails the step. Every build in
``rtl/`` and the macro build are read with mel_top as the top module.
Verilator with ``-Wall`` also lints the default build and the macro build.

The verification code is read by ``dv/lint.py`` in the builds that the
simulator, the coverage run, the gate-level run and the proofs make of it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Sources
     - How slang reads them
   * - Testbench, unit testbenches, formal twins, AXI memory bench and DPI
       model bench
     - One run for each file list named in a ``tests.list`` or in
       ``dv/tb/targets.list``, with the top modules of its tests.
   * - Cover points (``dv/coverage``)
     - Bound into every test build that holds their unit, as in the coverage
       run.
   * - Port monitor of the gate-level run (``dv/gate/mel_top_xmon.sv``)
     - Bound into every test build that holds mel_top.
   * - Reset checks of the gate-level run (``dv/gate/*_reset.f``)
     - With the RTL in place of the netlist, and the macro models.
   * - Proof harnesses (``*_formal.sv``, ``*_track.sv``, ``*_check.sv``,
       ``*_inv.sv``)
     - One run for each distinct ``read_slang`` command of every ``.sby``
       file, deep runs included, with its defines (SYNTHESIS), parameter
       overrides, top module and the sources of its ``[files]`` section.

The bound properties (``*_sva.sv``) are read in the formal twins, since no
proof reads them. The step fails when a run reports a warning or an error,
when a ``.sby`` file holds no ``read_slang`` command, or when a ``.sv`` file
under ``dv`` is read by no run. No warning class is waived. A file counts as
read once slang has parsed it, so a module that no build instantiates or
binds would pass that check without being elaborated.

The 48 runs of the verification code took 13 s on one core and 6 s on two.
The whole step (``make -j2 lint JOBS=2``) took 428 s on a shared machine,
nearly all of it in the two Verilator runs.

CI
--

``.ci/run`` runs the steps in two lanes that share the machine's cores, each
lane with the full job count, and each simulator run is held to one core of
its runner's set. The main lane runs ``make coverage-ci`` and then ``make
test`` with ``COVERED=build/coverage/tests.tsv``, so a unit test that passed
under coverage is taken from the coverage record and not run again (see
Coverage). ``make formal``, ``make lint``, ``make mutants`` and ``make
elab`` wait in one queue in that order, longest first. The side lane takes
its next step from the queue, and so does the main lane once ``make test``
has ended, so neither lane idles while steps are waiting. The CPU limits of
the tests (see Time limits) keep a test that shares its cores with the other
lane from timing out. The logs are printed at the end in the order lint,
elaboration, mutants, proofs, coverage and tests, each with its wall and CPU
seconds, so that the closing line of ``make test`` ends the output.

Each lane has the full job count, so both cores stay busy until the last
step ends, and the run's wall time is close to half its CPU time: the run of
3,995 s below used 7,960 s of CPU time. Moving steps between the lanes
changes little; the CI time falls only with the CPU time of the steps. These
structural changes take CPU time out of the steps:

- The tests of a bench without C sources run as the rows of one simulator
  batch (``SIM_BATCH`` in ``tools/tools.mk``), which builds once for all rows
  whose build options agree, in ``make test``, ``make test-unit``, ``make
  targets`` and the baseline runs of ``make mutants``. A random start state
  is a build option, so a test with ``@random_init`` still builds on its own.
  Each row keeps its test's seed, plusargs, random start state and CPU limit
  with the wall-clock limit behind it: the runner counts the CPU time of each
  row's processes, as it does for a single run, and ends a row past either
  limit, which then fails as a time-out. A row passes on the same marks as a
  single run. Its result line gives the largest CPU sample the runner took,
  once a second, so a row shorter than a second shows 0.0 s.
- A bench with C sources (tb_top and the fp, array, norm, fmap and model
  units) cannot share a build in the simulator (see ``tools/README.rst``),
  and each of its tests still builds the design, which is about half the CPU
  time of a short top-level test (6.4 s of 11.5 s for decode_d128_h1 with
  the model already built). The C sources are now built once a run of the
  runner into a shared object that every run loads, where each run built
  them before, which saved about 1 s of CPU time a run.
- The mutant runner built every mutant once without running it, to tell a
  build error from a kill, and the run then built it again. The simulator's
  status file now tells a refused build, so each mutant builds once.

The Verilator lint and the proofs were measured and left as they are:

- Verilator 5.052 with ``--lint-only`` runs nearly its whole pipeline on the
  flattened design: inlining, scoping, DFG, gate optimisation and the
  scheduling stages, up to emit. The time grows with the instances of the
  array, not with one construct or with the table sizes: mel_array_cell alone
  took 0.9 s of CPU time, mel_array with a 4 by 4 array 14 s (a trial copy,
  which stopped at a width error), mel_array as shipped more than 56 s (it was stopped by a limit of
  20 minutes of wall time on the loaded machine), and every
  other unit alone at most 11 s (mel_fmap; mel_norm 9.6 s, mel_ctx and
  mel_sched 1.5 s). ``-fno-inline`` on the 4 by 4 copy took 12.9 s against
  14.2 s, and ``--hierarchical`` with the coverage run's hierarchy blocks was
  stopped after 114 s of CPU time without a result. With ``-O0``, which
  turns off the optimisations, Verilator reported six UNOPTFLAT warnings
  (apparent combinational loops in mel_fp_add and mel_sched_jobs, which the
  optimisations resolve), so the optimisations take part in the check and stay on. The two
  lint runs of the shipped builds were left as they are.
- In the bounded proofs, yosys spends a large part of each proof building the
  AIG that abc's bmc3 reads: 51 s of CPU time of the 144 s of mel_ctx's bmc
  task (1.26 million AIG cells from about 1,300 register bits, with the
  memories mapped for proof), and 44 s of the 74 s of mel_rd. That model is
  what the proof checks, so it was not changed. The proofs are split between
  the lanes only as whole steps.

A clean clone of these changes (``wt-ci`` at ef57ef5), with an empty home
folder and held to cores 0 and 1 (``taskset``) of the eight-core machine,
ran ``.ci/run`` in 2,761 s (46.0 minutes), with 4,961 s of CPU time in its
steps, and failed, on two faults that the changes did not cause. Other
sessions loaded the machine throughout (a load average of 13 to 23 on the
other six cores), and their processes, which no CPU set held, ran on cores 0
and 1 at times, so the figures are not those of a quiet machine and compare
only roughly with the run of 3,995 s below: ``make coverage-ci``, which these
changes leave alone, took 657 s of CPU time there against 936 s.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Lane
     - Step
     - Wall
     - CPU
   * - main
     - ``make coverage-ci`` (138 tests)
     - 503 s
     - 657 s
   * - main
     - ``make test`` (138 tests run, 131 taken from the record; 268 passed,
       1 failed)
     - 1,737 s
     - 2,288 s
   * - side
     - ``make formal`` (10 proofs passed)
     - 2,486 s
     - 1,305 s
   * - main, after ``make test``
     - ``make lint`` (failed: one Verilator run was killed)
     - 449 s
     - 304 s
   * - main
     - ``make elab``
     - 48 s
     - 33 s
   * - side
     - ``make mutants`` (38 killed, 6 equivalent, the 2 waivers)
     - 275 s
     - 374 s

The two faults:

- In ``make test``, top_slverr_last_state_write_32 reached its CPU limit of
  600 s. Its log shows that the simulator met an internal fault and started
  again at a slower level (``poppy: note: starting anew (at level 5, behind
  an internal fault: a turn of policy did not end (visit))``). The same
  command, with the same shared object of the C model, passed when run again
  alone, as did the test with the C sources named as before. The same note
  stands in the logs of other work trees whose runs name the C sources, so
  the fault is the simulator's, and it can strike any run. Without the 600 s
  of that test, ``make test`` used about 1,700 s of CPU time.
- In ``make lint``, the kernel's out-of-memory killer ended the Verilator
  run of the macro build (4.2 GB resident), with the machine's 24 GB taken
  by the sessions beside it. The Verilator run of the default build passed
  in 235 s of CPU time. ``make -j2 lint JOBS=2`` run
  again in the same clone on cores 2 to 7 passed, with the two Verilator
  runs at 208 s and 216 s of CPU time and 4.1 and 4.2 GB each, and
  top_slverr_last_state_write_32 run again there passed in 22.2 s of CPU
  time.

Both lanes ended within 24 s of each other: the main lane took ``make lint``
and ``make elab`` from the queue after ``make test``, and the side lane took
``make mutants`` after ``make formal``. Not measured: a run on a quiet machine,
and a run with the 20 to 30 top-level tests of the FP8 feature. A short
top-level test used 9 to 17 s of CPU time in this run, so 30 of them would
add about 400 s of CPU time, about 200 s on two cores.

A clean clone of the release code, with an empty home folder, passed
``.ci/run`` in 2,374 s, held to two cores (``taskset``) of an eight-core
machine. For its first two minutes ``make coverage`` was finishing on the
other six cores, and after that nothing else ran. The steps took 4,745 s of CPU time.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Lane
     - Step
     - Wall
     - CPU
   * - main
     - ``make coverage-ci`` (120 tests)
     - 857 s
     - 1,184 s
   * - main
     - ``make test`` (144 tests run, 111 taken from the record)
     - 1,517 s
     - 2,205 s
   * - side
     - ``make formal``
     - 1,071 s
     - 701 s
   * - side
     - ``make lint``
     - 603 s
     - 390 s
   * - side
     - ``make mutants``
     - 414 s
     - 236 s
   * - side
     - ``make elab``
     - 51 s
     - 29 s

The same code passed ``.ci/run`` in 783 s on a clean clone with all eight
cores and nothing else running: ``make coverage-ci`` 244 s and ``make test``
343 s in the main lane, ``make formal`` 433 s, ``make lint`` 292 s,
``make mutants`` 49 s and ``make elab`` 8 s in the side lane, with 5,026 s
of CPU time.

A top-level test took 19.4 s of CPU time on average in that run (107
tests), so each further short top-level test adds about 10 s to the main
lane on two cores. The same 135 tests (all but top_migrate_starve) took
3,378 s of CPU time in a ``make test`` with ``JOBS`` = 3 on all eight cores,
against 2,024 s on two cores, so the CPU figures of a run that is not held
to two cores overstate its two-core time.

The code with ring contexts and ROLLBACK needed about 7,900 s of CPU time in
``.ci/run``, 66 minutes on two cores, so CI was cut by the changes below.
The figures are CPU times in the terms of the eight-core CI run of that
code, whose times the first row and the moved tests take. The other rows were
measured before and after side by side, on a shared machine at a load average
of 10 to 20.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Change
     - Step
     - Before
     - After
   * - The mel_top build and its two top-level tests are left out of the
       coverage run, which they added no point to (see Coverage).
     - coverage-ci
     - 1,124 s
     - none
   * - The array, sbuf, fp and scheduler unit models are compiled with
       ``-O1`` (the four builds and their 58 tests).
     - coverage-ci
     - 825 s
     - about 510 s
   * - The equivalence proofs of M43 and M46 group the data ports of their
       FIFOs.
     - mutants
     - 237 s
     - 83 s
   * - The mel_ctx cover task writes no VCD.
     - formal
     - 471 s
     - 335 s
   * - norm_basic and fmap_basic stop at a cycle watchdog of 20,000 cycles
       (``+max_cycles``) instead of 300,000 and 400,000. They end within
       700 cycles, and M13 and M15 hang them until the watchdog.
     - mutants
     - 26 s
     - 6 s
   * - stress_2, stress_3 and random_traffic_2 run in ``make targets``.
     - test
     - 204 s
     - none
   * - The decode, cmd_sequence and reset_traffic tests of the five test
       builds run in ``make targets``.
     - test
     - 522 s
     - none

The moved tests are further seeds, or the tests of a build whose stimulus
and checks the test of the same name on the shipped build makes in
``make test``. Every test build keeps its stress run, its prefill test and
its state write error test in ``make test``, so each build still runs
decode and prefill jobs, commands, bus errors and a joint reset there. The
second row scales the times of the CI run by the ratios measured side by side
on each of the four builds and two or three of its tests (2.7, 2.1, 1.5 and
1.1 times the compile time, 3.5, 15, 5 and 1.8 times the test speed for the
scheduler, sbuf, fp and array builds). Together the changes remove about
2,450 s of CPU time in the terms of that run, about 1,900 s on a quiet
machine.

An earlier clean clone of the ring code, with the side lane at half the job
count and the simulator runs not held to one core, passed ``.ci/run`` in
3,678 s (61.3 minutes) on two cores of an otherwise quiet machine. A clean
clone of the final code, with an empty home folder, passed ``.ci/run`` in
3,995 s (66.6 minutes), held to two cores (``taskset``) of an eight-core
machine on which nothing else ran. Both miss the aim of 60 minutes (see the
known issues). The side lane was the longer, and ``make test`` used 3,847 s
of CPU time against 3,699 s in the earlier run, so holding each simulator
run to one core did not lower its CPU time when both lanes share the cores.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Lane
     - Step
     - Wall
     - CPU
   * - main
     - ``make coverage-ci`` (138 tests)
     - 797 s
     - 936 s
   * - main
     - ``make test`` (131 tests run, 138 taken from the record)
     - 2,957 s
     - 3,847 s
   * - side
     - ``make formal``
     - 2,306 s
     - 1,639 s
   * - side
     - ``make lint``
     - 1,061 s
     - 692 s
   * - side
     - ``make mutants`` (38 killed, 6 equivalent, the 2 waivers)
     - 598 s
     - 792 s
   * - side
     - ``make elab``
     - 29 s
     - 54 s

A clean clone of the code with E4M3 inputs and outputs at commit 598d7ac,
whose later commits change documents, the layout settings and two shared
tasks of the admission testbench (clearing an entry and checking an ask),
passed
``.ci/run`` with an empty home folder in 2,819 s (47.0 minutes), held to
cores 0 and 1 (``taskset``) while the other six cores ran only a few short
synthesis and layout runs. The steps used 5,617 s of CPU time. An earlier
run of the same kind on commit 67de4fb, before the unit test of the
extension take-over, passed in 2,286 s of steps (38.1 minutes), with
``make formal`` at 1,681 s against 2,038 s here, so two runs of nearly the
same code differ by 23%.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Lane
     - Step
     - Wall
     - CPU
   * - main
     - ``make coverage-ci`` (165 tests)
     - 669 s
     - 885 s
   * - main
     - ``make test`` (318 passed, 156 taken from the record)
     - 1,757 s
     - 2,270 s
   * - side
     - ``make formal`` (10 proofs passed)
     - 2,038 s
     - 1,329 s
   * - side
     - ``make lint``
     - 587 s
     - 516 s
   * - side
     - ``make elab``
     - 82 s
     - 51 s
   * - main, after ``make test``
     - ``make mutants`` (43 killed, 7 equivalent, the 2 waivers)
     - 389 s
     - 566 s
