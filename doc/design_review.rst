Design review
=============

The architecture was reviewed against the requirements before design work
started. Rows R1 to R10 are the first review, S1 to S6 the second review of
the consistency protocol, M1, M2 and P1 were found by the protocol
models, and C1 to C3 come from the review of the migration copy buffer.
RB1 to RB4 come from the review of ring contexts and rollback, and M3 to
M6, P2 and P3 were found by the ring models. Their rows are covered by the
model runs and by the top-level ring tests, and M5 and M6, which hold for
A/B contexts as well, by top-level tests on A/B contexts. F1 to F5 come from
the review of E4M3 tensors and job pairs.
A name marked "model" in the last column is a Murphi model in
``dv/protocol``, which ``make model`` runs, and not a test of ``make
test``. The models are described in the consistency protocol page, and the
tests are specified in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 32 8 30 24

   * - Row
     - Case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A job over heads 0 to 15 flips the one select bit of a 32-head
       context, and the next job reads heads 16 to 31 from an area nothing
       wrote.
     - high
     - Select and FRESH are kept per head. A commit flips only the job's
       heads, and MIGRATE copies each head from the area it selects.
     - partial_heads
   * - R2
     - INVALIDATE waits for a pin held by a younger job, which waits for
       INVALIDATE to complete.
     - high
     - INVALIDATE waits only for older entries and an outstanding entry
       write, takes no pin and refills in place. No command waits for a pin.
     - invalidate_younger, ctx_msg model
   * - R3
     - CQ slots reserved at fetch let the tail pass an unwritten slot when
       a younger job finishes first.
     - high
     - Only a credit is taken at fetch. The slot is given when the record
       is written, one write ID serves each CQ and the tail advances over
       acknowledged records in order.
     - out_of_order
   * - R4
     - An error on a record write leaves the jobs of that CQ holding their
       job-table entries, pins and profile references.
     - high
     - The CQ halts and its SQ stops fetching, but every job holding a
       credit there still completes and releases its resources, and its
       record is dropped and counted.
     - record_write_error
   * - R5
     - After an engine reset alone, a stale OKAY of an old job is counted
       for a new one, which flips before its last write returns.
     - medium
     - The engine is reset only together with the AXI subordinate side or
       after a quiesce. After a watchdog fault only the joint reset is safe.
     - reset_traffic, ctx_msg model (joint reset)
   * - R6
     - A reset between the table-entry acknowledgement and the record write
       makes the host apply the job's tokens twice.
     - medium
     - The entry holds the host tag of the last committed job and a commit
       count, and the host resubmits only later jobs.
     - top_reset_recovery (a reset aimed between the table write's OKAY and
       the record), reset_traffic, ctx_msg model
   * - R7
     - Migration bursts delay token inputs until the prefill prefetch runs
       dry, and copies can take every free page.
     - high
     - Token inputs of computing pages go first in mel_rd, fill and copy
       bursts in flight are capped, and the prefetch covers the backlog. A
       copy takes no page. It streams through its own two-half copy buffer
       and gets at least one burst in every eight on each AXI channel while
       it waits and can be issued. A copy held by the cap holds back only
       fills, so token inputs still pass it. A copy write held by a full
       write ID or AW queue holds back only the writes that the same queue
       holds, so records still pass it.
     - target_reconfig in ``make targets``, top_migrate_starve,
       sched_migrate_load, rd_copy_1, rd_copy_cap, wr_copy_1, wr_copy_id,
       wr_copy_held
   * - R8
     - The write channel must carry about 79% in decode, so any gap between
       bursts loses the decode target.
     - medium
     - mel_wr issues AW ahead of W with no idle cycle between bursts, and
       the decode run states its WREADY backpressure.
     - target_decode in ``make targets``
   * - R9
     - With commits every 2,000 cycles to a slot whose old bank is held by
       a long job, a two-deep queue refuses almost every commit.
     - medium
     - One pending commit per slot, which a newer commit supersedes and a
       counter records. Four buffers always suffice.
     - profile_supersede
   * - R10
     - A d = 64 pass lasts 16 cycles, which leaves the 16-lane unpack no
       slack and needs about 38 bursts in flight against 32.
     - medium
     - mel_fmap has more than 16 lanes or a separate unpack path, and token
       inputs are fetched several tokens per burst.
     - prefill_d64_t512 and multi_ring (d = 64 and 128 interleaved); the array busy figure of a d = 64 prefill is not measured yet
   * - S1
     - A command acts on a context while an older job of that context is
       still being fetched, so the job runs after the command.
     - high
     - Entries are admitted in fetch order, and nothing acts until every
       older descriptor has landed or failed.
     - cmd_behind_desc_reset, cmd_behind_desc_suspend, cmd_behind_desc_migrate, ctx_msg model
   * - S2
     - A line being refilled by INVALIDATE is evicted and retagged, and the
       refill data lands in the other context's line.
     - high
     - A FILLING line is never a victim.
     - invalidate_evict, ctx_pin_race (unit), ctx_msg model
   * - S3
     - An INVALIDATE-all refill read is served before a younger job's table
       write and returns after it, which undoes the write in the line.
     - high
     - A table write is held while a read of the entry is outstanding and
       is built from the refilled value.
     - invalidate_all_commit, invalidate_all_fault, ctx_msg model
   * - S4
     - A migration copy never gets a page while the prefill load always has
       a head waiting.
     - medium
     - After being passed over for 4 page grants the copy takes the next
       freed page. The copy buffer has since taken the copy off the pages.
     - top_migrate_starve, target_reconfig in ``make targets``
   * - S5
     - After a descriptor read error, the context's next job on that ring
       commits without the tokens of the failed job.
     - high
     - The ring halts, younger fetched jobs of it complete with SQ_HALTED,
       and fetch resumes only after the host restarts the ring.
     - desc_error_halt, ctx_msg model
   * - S6
     - A context-table read error either fills the line with the error data,
       which a commit then writes back, or leaves the line FILLING forever.
     - high
     - Every admitted entry of the context completes with CTX_READ, the
       line is dropped and nothing is written to the table.
     - ctx_read_error, ctx_msg model
   * - M1
     - A job's state read fails and its FAULTED write fails as well. A
       refill by INVALIDATE (or an eviction) replaces the FAULTED line with
       the ACTIVE entry from memory, and the next job commits on a state
       that misses the failed job's tokens.
     - high
     - One fault bit per context on chip, set whenever the context becomes
       FAULTED and cleared only by a successful RESET, DELETE or RESUME.
       A job that starts with the bit set completes with CTX_FAULTED.
     - ctx_fault (unit), ctx_msg model, top_fault_write_error and
       top_fault_write_error_seed268 (top level)
   * - M2
     - A fill for a RESET (or a job) returns an error. The entries admitted
       then complete with CTX_READ, but a job admitted afterwards refills
       the line and commits on a state that misses the RESET or the failed
       job.
     - high
     - The same fault bit is set on a context-table read error.
     - ctx_read_error_refill, ctx_fault (unit), ctx_msg model
   * - P1
     - Two pins in consecutive cycles both see a line INVALID in the lookup
       stage and allocate it twice. A hit or a victim seen in the lookup
       stage can likewise be changed by the update ahead of it.
     - high
     - mel_ctx decides a lookup in one stage on the registered line state,
       and holds the lookup in its register in a cycle in which an update
       is accepted or a fill lands on its line, so no line is allocated
       twice.
     - ctx_pin_race (unit), ctx_pipe model
   * - C1
     - INVALIDATE with ALL refills context C while a MIGRATE of C, admitted
       after it, issues its table write with the new areas. The write's
       OKAY puts the new areas in the line, the refill data then restores
       the old ones, and the next job of C writes them back to the table.
     - high
     - No table write is issued for an entry while a read of it is
       outstanding. The write waits for the refill and is built from the
       refilled entry.
     - mig_behind_invalidate_all, ctx_msg model
   * - C2
     - A RESET that keeps the areas arrives between the issue of a
       MIGRATE's table write and its response. The MIGRATE reports ABORTED
       while the table names the new areas, so the host frees areas that
       the context still uses.
     - medium
     - The issue of the table write is the commit point. An abort that
       arrives later is not applied, and the MIGRATE completes with the
       outcome of its write before the RESET reads the entry.
     - mig_reset_commit, mig_reset_fill, mig_delete_fill
   * - C3
     - A copy read of head 5 returns SLVERR, the half is drained to the new
       area with OKAY and the entry is committed with head 5 selecting
       garbage. Every write returned OKAY, so the select check alone
       passes.
     - medium
     - A migration writes the table only after every copy read and copy
       write returned OKAY, and a half with a read error is not drained. A
       failed MIGRATE completes with STATE_READ or STATE_WRITE and leaves
       the context on its old areas, with its state and fault bit
       unchanged.
     - mig_read_error, mig_read_error_d128, mig_write_error_h32, ctx_msg model
   * - RB1
     - A job on a ring of 10 with run 8 writes slots 1 to 9, every write
       returns OKAY, and its commit write fails. The entry keeps run 8, and
       after RESUME a ROLLBACK 1 selects a slot that holds the state 512
       tokens on. An engine reset in the middle of the spills leaves the
       same run.
     - high
     - Write-ahead. Before a spill enters a slot of a head's run, the entry
       is written with the run shortened to min(run, R-1-W) and that write
       has returned OKAY. If it fails, the job fails with TABLE_WRITE.
     - ctx_ring_msg and ctx_ring_pipe models, ring_rb1, ring_rb1_t512
       (512 tokens, ``make targets``)
   * - RB2
     - A MIGRATE drops the run to 0, the host's ROLLBACK 3 is refused with
       the context left ACTIVE, and the next verify job commits on a state
       that holds three rejected tokens.
     - high
     - A refused ROLLBACK faults the context, so the jobs behind it
       complete with CTX_FAULTED, and MIGRATE copies the run.
     - ctx_ring_msg model, ring_rb2
   * - RB3
     - The host posts ROLLBACK while the command queue waits for a full
       completion ring and rings the doorbell of the next job, which is
       fetched and commits first.
     - high
     - Context commands may be placed in a submission ring as descriptors
       and are ordered with the ring's jobs.
     - ctx_ring_msg model, ring_rb3
   * - RB4
     - Under the verify load the entry beat and the record beat of a
       ROLLBACK each wait behind a queued 64-beat burst on W.
     - low
     - The bound is 64 + 2 x 128 cycles plus one entry write round trip.
     - target_rollback
   * - M3
     - The first job of a FRESH head counts the slot it read in its run,
       so the entry names a slot that never held a state.
     - high
     - The first job of a FRESH head sets run to min(T-1, R-2).
     - ctx_ring_msg model, ring_contexts
   * - M4
     - RESET aborts a job, but a ROLLBACK between them acts on the entry
       without the job and writes its tag. After an engine reset the entry
       claims the ROLLBACK's tag while the job never ran.
     - medium
     - RESET and DELETE abort an older ROLLBACK that has not issued its
       entry write.
     - ctx_ring_msg model, ring_m4
   * - M5
     - A MIGRATE's entry write fails but reaches memory and the FAULTED
       write fails without reaching it. A second MIGRATE into the same new
       ring copies over the slots that memory names.
     - medium
     - Both rings of a MIGRATE that completes with TABLE_WRITE stay
       allocated until RESUME or RESET completes with OK.
     - ctx_ring_msg model, ab_migrate_landed, ab_migrate_landed_invalidate
   * - M6
     - A commit write fails but reaches memory, the FAULTED write fails
       without reaching it, and INVALIDATE with ALL drops the line. RESUME
       refills the committed entry, and the host, counting from its
       records, sends the job again.
     - medium
     - After RESUME or RESET the host reads the last committed tag from
       the entry in memory.
     - ctx_ring_msg model, ab_table_write_landed, ab_table_write_landed_cached
   * - P2
     - A write-ahead is answered at its response while fill beats defer the
       copy into the line's RAM, and the FAULTED write of the failing job
       reads the old run.
     - high
     - An entry write is answered only after the copy into the RAM.
     - ctx_ring_pipe model
   * - P3
     - A spill into the run leaves while the write-ahead still waits in
       mel_ctx.
     - high
     - mel_sched holds a spill into the run until the write-ahead is
       answered with OKAY.
     - ctx_ring_pipe model
   * - F1
     - A host packs E4M3 q, k and v densely as ``[T][H][d]`` beside BF16 g
       and a BF16 output. If g is read with the token stride of the E4M3
       tensors, vector and scalar gating take the decays of other heads and
       tokens.
     - high
     - The descriptor's strides serve g and every tensor kept in BF16, and
       the extension slot's strides serve the E4M3 tensors. The head task
       carries the token stride of g on its own.
     - fp8_dense_f1, fp8_dense_f1_d128
   * - F2
     - The first slot of a pair takes the last completion credit of its
       ring or the last free job-table entry, or a quiesce arrives between
       the two slots. An extension read that waits for a credit, an entry,
       the round or CTRL.ENABLE never comes, so the pair never completes
       and STATUS.IDLE is never set.
     - high
     - The extension read takes no turn, credit or entry and is issued
       whatever CTRL.ENABLE, SQ_CTRL.ENABLE or the completion ring say.
       Under CTRL.QUIESCE it waits as every transaction does, and the pair
       runs once the quiesce is cleared, so no hang follows. A pair whose
       extension slot is not published when the first slot is admitted
       completes with BAD_DESC at once.
     - fp8_pair_last_credit_f2, fp8_pair_quiesce_f2,
       fp8_pair_tail_split_f2
   * - F3
     - The read of a pair's first slot returns SLVERR, so EXT is not seen.
       After a restart that keeps SQ_HEAD, the extension slot is fetched as
       a descriptor of its own, and its scale bases would be taken as the
       fields of a job or a command.
     - high
     - Opcode 15 marks an extension slot. Such a slot fetched as a
       descriptor completes with BAD_DESC and changes nothing.
     - fp8_first_slot_error_f3
   * - F4
     - With E4M3 inputs a token row of a d = 64 prefill is one beat instead
       of two, and the array busy figure of that load was not known.
     - low
     - None. The figure is measured for information beside the d = 128
       target.
     - target_prefill_fp8_d64 in ``make targets``
   * - F5
     - A ring of two slots holds at most one published slot, so the
       extension slot of a pair is never covered by SQ_TAIL when the first
       slot is admitted.
     - medium
     - Every pair on such a ring completes with BAD_DESC, and its extension
       slot does too once published. A ring that carries pairs has at least
       4 slots.
     - fp8_two_slot_ring_f5
