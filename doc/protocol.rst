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
line takes the new value. On an error the line keeps the old entry and the
context's fault bit is set, and no other write of the entry follows, so
memory keeps whatever the failed write left there. A failed command write
is handled in the same way.

A read or write error on state, z, token inputs or outputs leaves every
select as it was, and the job writes the entry with state FAULTED and its
code. That write is a table write of its own. If it fails too, the line
keeps the old entry and the fault bit still marks the context.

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

Four Murphi models are kept in ``dv/protocol`` and run by ``make model``,
the two of A/B contexts below and the two of section Ring contexts and
rollback.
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
   rumur --threads 2 --output build/model/off.c build/model/off.m
   cc -O2 -mcx16 -o build/model/off build/model/off.c -lpthread
   build/model/off

Ring contexts and rollback
--------------------------

The fields and commands of ring contexts are given in the interface
specification (section Ring contexts). This section gives the protocol
rules behind them, which mel_ctx and mel_sched follow and the two ring
models at its end check. The areas of a ring are called its slots here.

A ring context has R state areas with 2 <= R <= 10, slot s lying at the
ring base plus s times the slot stride. For each head the entry holds the
current slot ``cur`` and the run depth ``run``, at most R-2. Slots
``cur-1`` to ``cur-run`` (modulo R) hold the states one to ``run`` token
positions before the current one. A ring of two slots is the A/B pair, and
its run is always 0.

Jobs and the write-ahead
~~~~~~~~~~~~~~~~~~~~~~~~

A job of T tokens reads slot ``cur`` of each head and writes W = min(T, R-1)
slots, ``cur+1`` to ``cur+W``. Slot ``cur+i`` receives the state after token
T-W+i, so the last slot holds the state after the job. The commit write sets
``cur`` to ``cur+W`` and ``run`` to min(run+T, R-2) when T <= R-2, and to R-2
otherwise. The first job of a FRESH head sets ``run`` to min(T-1, R-2),
because the slot it read holds no state.

A spill into a slot of the head's run destroys a position that a ROLLBACK
may still select, so the entry in memory must stop naming that slot before
the spill is issued:

* A job needs a write-ahead when a head of its range has run > R-1-W. The
  write-ahead writes the whole entry with ``run`` set to min(run, R-1-W) for
  those heads and nothing else changed. FRESH heads and rings of two slots
  never need one.
* The write-ahead is issued when the job starts, so its round trip runs
  beside the fills. Like every entry write it waits while the line fills or
  while another write of the entry is outstanding.
* A spill into a slot of the run is issued only after the write-ahead has
  returned OKAY. Spills into free slots may go earlier, although mel_sched
  holds every spill of such a job until the OKAY.
* The line takes the shortened run on the OKAY. The commit write and a
  FAULTED write are built from the line, so a job that fails later keeps
  the shortened run in memory and in the line.
* When the write-ahead fails, no spill enters the run. The job waits for the
  spills it has issued and completes with TABLE_WRITE, and the context
  becomes FAULTED. The entry in memory may hold either run, and both are
  safe.
* The write-ahead is not a commit point. A RESET or DELETE aborts a job
  whose write-ahead is outstanding, and the job completes with ABORTED once
  the response has returned.
* mel_ctx answers an entry write only after the new entry has been copied
  into the line's RAM, as it does for A/B contexts. An answer at the write
  response would let the FAULTED write of a failing job read the old run
  from the RAM while the copy waits behind fill beats.

A failure, an abort or an engine reset leaves ``cur`` and the shortened run
as they were, whatever part of the job's spills has landed.

ROLLBACK
~~~~~~~~

ROLLBACK of n positions acts when every older entry of its context has
completed, as every command does.

* On a context that is not ACTIVE, or whose fault bit is set, it completes
  with the code of that state and writes nothing.
* When a head of its range is FRESH or has run < n, it writes the entry
  FAULTED with every slot unchanged, sets the fault bit and completes with
  ROLLBACK_RANGE. The jobs behind it complete with CTX_FAULTED.
* Otherwise it writes the whole entry with ``cur-n``, ``run-n`` and its own
  host tag, and the line takes the entry on the OKAY. It reads, writes and
  copies no state.
* RESET and DELETE abort an older ROLLBACK that has not issued its entry
  write, as they abort a job.

A command in a submission ring (a descriptor whose opcode is not 0) is
fetched, credited and ordered with the jobs of that ring. A command posted
through the CMD registers is ordered only against the entries fetched before
it, because descriptors of a ring are fetched while the command queue waits
for a completion slot.

MIGRATE of a ring
~~~~~~~~~~~~~~~~~

MIGRATE to a ring of R' slots copies slot ``cur-k`` of the old ring to slot
R'-k (modulo R') of the new ring, for k from 0 to min(run, R'-2), and then
writes the entry with ``cur`` 0 and ``run`` min(run, R'-2). A copy error
leaves the context on its old ring and unchanged. With two slots on both
sides this is the copy into area A of an A/B context.

Host obligations for rings
~~~~~~~~~~~~~~~~~~~~~~~~~~

These add to the host obligations above. The second and third hold for A/B
contexts as well, because a failed entry write may still reach memory.

* A command that must act in order with the jobs of its context is placed
  in their submission ring. A command is posted only when the host holds
  the records of every entry of the context, and nothing more is sent for
  the context until its record has arrived.
* After an error record other than ABORTED, the host waits for the records
  of the context's other entries and posts RESUME or RESET. After its OK
  record the host reads the last committed host tag from the entry in
  memory, not from its own records.
* The new ring of a MIGRATE is kept apart from every ring that the entry in
  memory may name. After a MIGRATE completes with TABLE_WRITE, both of its
  rings stay allocated until a RESUME or RESET of the context completes
  with OK.

Decisions
~~~~~~~~~

The rollback design left the following open. The ring models were written
with the choice on the left, and the models pass with it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Decision
     - Reason
   * - A write-ahead only for jobs that write into a run, changing only the run
     - Short jobs on a long ring cost one entry write, as on an A/B context.
   * - Spills into free slots may precede the write-ahead's OKAY
     - Only a slot that the entry names must wait. Holding every spill of
       the job until the OKAY is a subset of what the model allows, so it
       is correct too.
   * - The write-ahead is not a commit point
     - The entry it leaves names only whole states, so an abort needs no
       rollback of it.
   * - Commit and FAULTED writes are built from the line
     - The line holds the shortened run after the OKAY, and a failed job
       must not restore the old run.
   * - ROLLBACK of a FRESH head is refused with ROLLBACK_RANGE
     - A FRESH head has no position behind it. The first job of the head
       counts only the states it wrote.
   * - ROLLBACK writes nothing on a context that is not ACTIVE or is faulted
     - A command that the state does not allow changes nothing, and the
       fault bit already holds the jobs behind it.
   * - RESET and DELETE abort an older ROLLBACK
     - Case M4 below.
   * - The new ring of a MIGRATE keeps the current state in slot 0 and the
       run in slots R'-1, R'-2 and so on
     - A context moved to two slots then matches an A/B context with every
       select A.
   * - A failed entry write may or may not reach memory
     - Section Errors of the interface specification allows either. The
       A/B message model lets a failed write leave memory unchanged.
   * - The host takes the last committed tag from memory after RESUME or RESET
     - Case M6 below.
   * - The rings of a MIGRATE that failed its entry write stay allocated
     - Case M5 below.

Models of ring contexts
~~~~~~~~~~~~~~~~~~~~~~~

The message model (``ctx_ring_msg.m``) has one context with one head, one
cache line, a ring of four slots and a ring of three, and three job-table
entries. It starts on the ring of four at ``cur`` 0 with a run of 2 or with
the head FRESH. The host sends up to two jobs of 1 to 4 tokens and up to two
commands (ROLLBACK of 1 or 2, MIGRATE to the other ring, RESET, RESUME and
INVALIDATE with ALL), each in the submission ring or posted, and RESUME
always posted. Posted commands
wait in a queue that the ring can pass. Reads, spills, copies, entry writes
and fills return in any order, up to two of them fail, a failed entry write
may or may not reach memory, and one joint engine reset can hit at any
point and land the entry write in flight or not. Each state is named by the
job and token that made it, so the model knows the state one position
before any other. It checks these properties:

* The entry in memory and a VALID line name, for ``cur`` and every slot of
  the run, only slots whose last write returned OKAY and that no write in
  flight touches (ownership).
* Slot ``cur-i`` holds the state i positions before the state in ``cur``,
  a ROLLBACK of n selects the state n positions back, a job reads a whole
  state from the slot that the line names, and a copy reads a slot of the
  run (data).
* Jobs and commands act in the host's order of their context, and each job
  or ROLLBACK that commits carries the host tag after the one in memory
  (order).
* From every state a state with every entry completed is reachable
  (deadlock).
* A VALID line with nothing outstanding equals the entry in memory while
  the fault bit is clear.

The cycle model (``ctx_ring_pipe.m``) has the update path of mel_ctx for one
line of a ring of four slots. An update is accepted in one cycle and reads
the old fields from the line's RAM, which forwards a copy of the same cycle.
The new entry is built in the next cycle in the job's register, and the
entry write leaves from that register. On an OKAY the entry is copied into
the RAM in the first cycle without a fill beat of another line, and the
read port takes the entry from the job's register until then. mel_sched
runs one entry at a time: a start that names the line for two cycles, the
write-ahead, at most one spill per cycle with responses in any order, and
the commit or FAULTED write, or a ROLLBACK. Three entries run in turn, with
up to two failed responses and fill beats in any cycle. While the fault
bit is clear, the model checks that every update is built from the entry in
memory and that a start sees that entry. It also checks that no spill in
flight targets a slot named by memory or the line, and that every entry is
answered.

What the ring models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message model ran past five minutes with four entries, and both were
cut to the sizes above. They leave out:

* more than one head, and jobs or ROLLBACKs over part of the heads (the
  runs of all heads are fields of one entry write, so one head shows the
  same races),
* rings other than four and three slots, ROLLBACK of more than 2, jobs of
  more than 4 tokens and more than three entries per run,
* a second context, eviction, fill errors, SUSPEND, DELETE and INVALIDATE
  of one context, which the A/B message model covers and rings do not
  change,
* descriptor fetch latency, descriptor errors and ring halts, completion
  records and credits, and the watchdog, whose outcome for the entry is
  that of an engine reset,
* the hold of a head's next pass until its snapshot spill has read the page
  out, and the z spill, which order data within a page rather than the
  entry,
* in the cycle model, a refill of the line itself (covered by the A/B cycle
  model), MIGRATE, and failed entry writes that reach memory.

Results of the ring models
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make model`` runs the ring models beside the A/B models, on two threads
each:

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - Model
     - States
     - Time
     - Result
   * - ctx_ring_msg
     - 2,226,960
     - 175 s
     - no error, every cover point hit
   * - ctx_ring_pipe
     - 11,846
     - below 1 s
     - no error, every cover point hit

Each ring model has one boolean constant per rule at its top, true in the
shipped model, and is run with one of them false as shown for the A/B
models. Each then fails as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Constant set to false
     - Case
     - Failure
   * - FIX_WRITE_AHEAD (ctx_ring_msg)
     - RB1
     - a job of 2 tokens at ``cur`` 0 with run 2 spills into slots 1 and
       2 while the entry still names slot 2. Were its commit write to fail,
       ROLLBACK 2 after RESUME would select the state after the job
   * - FIX_WAIT_FOR_WRITE_AHEAD (ctx_ring_msg)
     - RB1
     - the spill into slot 2 leaves while the write-ahead is in flight, so
       the entry in memory still names slot 2
   * - FIX_LINE_TAKES_WRITE_AHEAD (ctx_ring_msg)
     - RB1
     - the write-ahead returns OKAY but the line keeps run 2 against run 1
       in memory. Without that check the line names slot 2 while the spill
       into it is in flight, and a FAULTED write built from the line would
       put run 2 back into memory
   * - FIX_FRESH_RUN (ctx_ring_msg)
     - M3
     - the first job of a FRESH head, of 1 token, commits run 1, which
       names slot 0, where no state was ever written
   * - FIX_ROLLBACK_FAULT (ctx_ring_msg)
     - RB2
     - ROLLBACK 1 of a FRESH head is refused with the context left ACTIVE,
       and the job behind it commits tag 2 over tag 0
   * - FIX_RING_COMMANDS (ctx_ring_msg)
     - RB3
     - the host posts ROLLBACK and writes its next job to the ring, the
       job is fetched first and starts ahead of the ROLLBACK
   * - FIX_ANSWER_AT_COPY (ctx_ring_pipe)
     - P2
     - the write-ahead is answered at its response while fill beats defer
       the copy, a spill fails, and the FAULTED update reads run 2 from the
       RAM while memory holds run 1
   * - FIX_HOLD_SPILL_FOR_AHEAD (ctx_ring_pipe)
     - P3
     - the spill into slot 2 leaves while the write-ahead still waits in
       the job's register

The message model also failed three times with every constant true, and
each failure changed a rule above:

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Case
     - Trace
     - Rule
   * - M4
     - Job 1 (tag 1), ROLLBACK 1 (tag 2) and RESET (tag 3) in one ring.
       RESET aborts job 1 before it starts, ROLLBACK then acts on the entry
       without job 1 and writes tag 2, and an engine reset lands that
       write. The entry claims tag 2 while job 1 never ran, so recovery
       would skip job 1.
     - RESET and DELETE abort an older ROLLBACK that has not issued its
       entry write.
   * - M5
     - MIGRATE to ring 1 copies every slot, its entry write fails but
       reaches memory, and the FAULTED write fails without reaching it.
       Memory names ring 1 and the line ring 0. A second MIGRATE into
       ring 1 copies over the slots that memory names.
     - The rings of a MIGRATE that completes with TABLE_WRITE stay
       allocated until RESUME or RESET completes with OK.
   * - M6
     - The commit write of job 1 fails but reaches memory, the FAULTED
       write fails without reaching it, and INVALIDATE with ALL drops the
       unpinned line while the fault bit stays set. RESUME refills the
       line from memory, with job 1 committed, and the host, counting from
       its records, sends job 1 again. It commits a second time.
     - After RESUME or RESET the host reads the last committed tag from
       memory.
