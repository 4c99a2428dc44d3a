Context consistency protocol
============================

The context table in device memory is the only durable record of a
context. mel_ctx keeps copies of table entries in a 64-line cache and writes
every change through to memory. A job reads its heads from the selected
areas, writes them to the other areas and has the selects flipped by one
table-entry write. This page states the rules that keep the cache, the
table and the areas consistent while jobs, commands, errors and resets
meet on one context, and the models that check them.

Entries and admission
---------------------

Jobs and context commands share the job table, which keeps entries in
allocation (fetch) order. An entry is admitted, which means validated,
given its profile reference and pinned in the cache, only after every older
entry has been admitted or has completed. A command has no descriptor, but
it still waits for the descriptors of every older job, because the context
of a job is unknown until its descriptor lands.

An entry becomes runnable only when every older entry of its context has
completed. A job samples the context fields (state, areas, per-head select
and FRESH, head count, dimension) only then. INVALIDATE with ALL belongs to
no context, so it does not hold back younger jobs, which wait on the
refilled lines instead.

The host must place every job of one context on one ring, because the order
between rings is the arbitration order.

Cache lines
-----------

A line is INVALID, FILLING or VALID and carries a pin count and an
outstanding-write flag. Every admitted entry except INVALIDATE with ALL holds
one pin until it completes, so INVALIDATE of one context pins the line it
refills. A pin never makes a command wait, because no command waits for a
line to be unpinned. A lookup that hits a FILLING line pins it and waits
for the fill. A victim must be VALID or INVALID, unpinned and without an
outstanding write, so a FILLING line is never retagged.

Table reads and writes never overlap on one entry:

* A table write (commit, FAULTED, command) that finds the line FILLING is
  held until the fill returns, and is then built from the refilled value.
* A table entry is never read while a write to it is outstanding. The
  writer keeps its pin until the write returns, and INVALIDATE waits for
  the write.

A lookup must not use line tables that a request ahead of it is about to
change. The cycle model has separate lookup and update stages and needs a
one-cycle hold of the lookup when the update stage has the same context,
allocates a line, or when the lookup itself needs a victim. mel_ctx
reaches the same rule in one stage: it takes a lookup into a register,
decides it in the next cycle on the line state registered at the last
edge, and holds it there in any cycle in which an update is accepted or a
fill lands on its line.

Commit and faults
-----------------

When every state, z and output write of a job has returned, mel_ctx writes
the whole 64-byte entry with the job's heads' selects flipped, their FRESH
bits cleared, the job's host tag and the commit count plus one. On OKAY the
line takes the new value. On an error the line keeps the old selects and
the context becomes FAULTED.

Making a context FAULTED is itself a table write. If that write fails too,
the line shows FAULTED and the table still holds the old selects and state.
A read or write error on state, z, token inputs or outputs leaves every
select as it was and makes the context FAULTED in the same way. A failed
command write also leaves the entry as it was and makes the context
FAULTED.

mel_ctx keeps one fault bit per context on chip (4,096 bits). The bit is
set when the context becomes FAULTED, whether or not the FAULTED write
succeeded, and on a context-table read error. It is cleared only when a
RESET, DELETE or RESUME write of the context returns OKAY. A job that
becomes runnable with the bit set completes with CTX_FAULTED. The bit is
needed because a FAULTED state held only in a line is lost when the line is
evicted or refilled, and later jobs would then run on a state that misses
the failed job's tokens.

Context-table read errors
-------------------------

When a fill returns SLVERR or DECERR, every admitted entry of the context
completes with CTX_READ. An entry that has started stops issuing, waits for
its outstanding responses and writes nothing to the table. The line becomes
INVALID once those pins are released, nothing is written to the table, and
the fault bit of the context is set. A later entry refills the line, and a
job then completes with CTX_FAULTED until the host clears the fault.

Descriptor read errors
----------------------

A descriptor that returns an error completes with DESC_READ and halts its
submission ring. Younger entries of that ring that are already fetched
complete with SQ_HALTED without running, after their own descriptor reads
have returned. Nothing more is fetched from the ring until the host
restarts it through its control register.

Commands
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Ordering and effect
   * - RESET, DELETE
     - Abort the older unfinished jobs of the context, wait for them to
       complete, then write the entry
   * - SUSPEND, MIGRATE
     - Wait for the older entries of the context, then act
   * - RESUME
     - Clears SUSPENDED or FAULTED and the fault bit
   * - INVALIDATE
     - Waits for the older entries of the context and for an outstanding
       write of its entry, takes no pin, refills the line in place
       (FILLING) and completes with a fence record when the fill returns
   * - INVALIDATE with ALL
     - Waits for every older entry, refills pinned lines in place, drops
       unpinned ones and completes with a fence record after the refills

No command waits for a pin. An aborted job that has not started completes
at once with ABORTED. A started one stops issuing passes, drops its pages
without spilling them, waits for all its outstanding responses and
completes with ABORTED. A job whose table write is already outstanding
when the abort arrives is past the abort point: it completes with the
outcome of that write.

MIGRATE copies each non-FRESH head from ``area[select[h]]`` to the new area
A through the copy buffer, so it takes no page. Once every copy read and
copy write has returned OKAY it writes the entry with the new areas and
every select A. A copy half that received a read error is not written out,
and a failed copy completes with STATE_READ or STATE_WRITE without a table
write, so the context stays on its old areas with its fault bit unchanged.
A RESET or DELETE that arrives before the table write is issued aborts the
MIGRATE, which then waits for its outstanding responses and completes with
ABORTED. One that arrives later finds the MIGRATE past its commit point.

Reset and recovery
------------------

The engine is reset together with the AXI subordinate side, or after a
quiesce (fetch and issue stopped, every transaction drained, the port idle
in status). After a watchdog fault only the joint reset is safe. A table
write in flight at a joint reset may or may not land, and either way the
table selects a fully written area for every head. The host then reads each
entry and resubmits only the jobs after its last committed host tag.

Host obligations
----------------

* Jobs of one context go on one ring.
* RESUME is posted only when the host holds the records of every job of
  the context, and resubmission starts after the last committed host tag.
* After an error record of any kind but ABORTED, the host resubmits the
  context's jobs from the last committed host tag. Jobs already submitted
  behind the failed one complete with an error and are not committed.
* A table entry in memory is changed only for a context that is suspended,
  deleted or not cached, and is followed by INVALIDATE.

Models
------

Two Murphi models are kept in ``dv/protocol`` and run by ``make model``.
Each has one boolean constant per fix at its top, true in the shipped
model. Setting one to false reproduces the case the fix closes.

The message model (``ctx_msg.m``) has two contexts, three job-table
entries (two jobs and up to two commands), one cache line, two table
reads in flight and up to two injected AXI errors. The first command may
be of any kind. A second one is posted only to race a MIGRATE, as a RESET
or DELETE of its context behind it, or as the MIGRATE itself behind
INVALIDATE with ALL. Responses return in any
order, and a table read is served by memory and returned as two steps, so a
write can land between them. The host submits, posts one command, commits
the profile twice, restarts a halted ring and may assert one joint reset.
It checks these properties:

* A context (in the table and in a VALID line) only selects an area whose
  last writes all returned OKAY, and every read of an area finds the state
  of the last commit.
* No context selects an area filled from a failed copy read.
* No two entries of one context hold pages or write its entry at once.
* A job keeps one profile version while it holds its reference.
* Every fetched descriptor gets exactly one record, and from every state a
  state with every entry completed is reachable (deadlock and starvation).
* A VALID line with nothing outstanding equals the table entry, except that
  the line may show FAULTED where the table write of it failed.
* Entries act in host order on each context, and every commit carries the
  host tag that follows the one in the table, so no job is skipped or
  applied twice.

The cycle model (``ctx_pipe.m``) has the lookup and update stages of the
mel_ctx pipeline with two lines, two contexts, up to two pins per context,
pin, unpin, table-write and INVALIDATE requests, one fill and one write
response per cycle, and a memory that serves a fill at any cycle before it
returns. It checks one line per context, pin counts equal to the holders,
fresh VALID lines, no read and write overlap on an entry, and that the
pipeline always drains.

What the models leave out
-------------------------

Both models were cut to run in minutes, and they leave out:

* more than one head per context (the per-head selects are bits of one
  table write, so one head shows the same races),
* a job's separate state, token and output transfers, which are one read
  and one write per job,
* the completion-ring write and its errors, the watchdog and a second
  submission ring,
* host edits of the table in memory,
* page allocation, and the copy buffer's share of the AXI channels, which
  are timing rather than ordering properties,
* errors, commands other than INVALIDATE and the ALL form in the cycle
  model, whose versions are counted modulo 2.

Results
-------

Runs on two threads:

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - Model
     - States
     - Time
     - Result
   * - ctx_msg
     - 1,736,200
     - 149 s
     - no error, every cover point hit
   * - ctx_pipe
     - 154,554
     - 14 s
     - no error, every cover point hit

With one fix switched off the models fail as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Constant set to false
     - Case
     - Failure
   * - FIX_ADMIT_ORDER
     - S1
     - a RESET acts while an older job's descriptor is outstanding (order)
   * - FIX_FILLING_NO_VICTIM
     - S2
     - the fill of the evicted context lands in the retagged line, which
       then selects an unwritten area
   * - FIX_HOLD_WRITE_ON_FILL
     - S3
     - the FAULTED write lands, then the earlier refill data overwrites the
       line (stale line)
   * - FIX_COPY_ERROR_CLEAN
     - C3
     - the copy half with a read error is written out and committed, and
       the table selects the garbled area
   * - FIX_RING_HALT
     - S5
     - the next job of the ring commits with a host tag two past the table
   * - FIX_FILL_ERROR_CLEAN
     - S6
     - the error data becomes a VALID line (stale line)
   * - FIX_FAULT_BIT
     - M1, M2
     - a job commits on a state that misses a failed job or RESET
   * - FIX_LOOKUP_INTERLOCK
     - P1
     - two back-to-back pins take the same victim line

A model is run with one fix off by editing a copy:

.. code-block:: sh

   sed 's/^  FIX_RING_HALT: true;/  FIX_RING_HALT: false;/' \
       dv/protocol/ctx_msg.m > build/model/off.m
   rumur --output build/model/off.c build/model/off.m
   cc -O2 -mcx16 -o build/model/off build/model/off.c -lpthread
   build/model/off
