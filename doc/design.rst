Melonite-SSM design notes
=========================

The engine is eleven units under ``mel_top`` on one clock and one
synchronized reset. Every type that crosses a unit boundary is declared in
``mel_pkg``, and every unit takes the build configuration ``mel_cfg_t CFG``
and its request and response structs as type parameters. The units talk
through valid and ready handshakes, except for a few strobes (pass start,
completion events) that the receiver always takes. The read engine and the
write engine drive broadcast buses (read beats, read completions, write
responses) that every unit watches for its own destinations.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Function
   * - mel_csr
     - AXI4-Lite registers, four submission and four completion rings,
       weighted round-robin descriptor fetch, the extension slots of
       descriptor pairs, the command queue, completion
       slots and tails, interrupt coalescing, profile staging, status and
       performance counters
   * - mel_prof
     - eight profile slots of four buffers each, versions, reference counts,
       pending and superseded commits, parameters by buffer index and the
       quadratic table RAM
   * - mel_ctx
     - the 64-entry context cache with pins, fills, write-through of every
       entry change, the hold of a write behind an outstanding read, the
       per-context fault bits, and the commit, write-ahead and rollback of
       A/B and ring contexts
   * - mel_sched
     - the job table in allocation order, admission checks, descriptor
       pairs, profile acquire, context pin, per-context order, head tasks
       over pages, page states, the pass arbiter, spills, commits, aborts,
       commands, the migration copy engine and retirement
   * - mel_rd
     - AXI read channels: five clients, bursts of up to 64 beats that never
       cross 4 KiB, 32 outstanding bursts over IDs 4 to 15, at most eight
       fill and copy bursts in flight, one burst in eight for a waiting copy,
       routing of every beat to its destination offset
   * - mel_wr
     - AXI write channels: six clients, AW ahead of W, no idle cycle
       between bursts, one ID per completion ring, one burst in eight for a
       waiting copy, write responses counted per job
   * - mel_sbuf
     - the resident pages, each 16 banks of a 64 by 512-bit RAM, with a
       tile read and a tile write per cycle for the array, a fill port, a
       spill port and page clear by a mask of written words. A spill reads
       the page out and leaves its contents as they were
   * - mel_fmap
     - token-input and row-scale prefetch into a raw buffer per page, BF16
       and E4M3 widening, the row scaling of E4M3 inputs, the feature maps
       and the exponential in 16 lanes, and two operand slots per page that
       stream into the array in tile order
   * - mel_array
     - 256 FP32 cells, the tile sequencer, the wavefront hold, the readout
       trees and the row-tile sum
   * - mel_norm
     - the normalizer store per page, z update, denominator, reciprocal,
       output scaling, BF16 rounding or E4M3 conversion with its row
       exponents and scale words, output packing and the z spill, which
       reads the store in place and leaves it as it was
   * - mel_err
     - the first error reported for every job, completion record
       formatting and writes, the record drop of a faulted ring, and the
       response watchdog

Unit boundaries
---------------

Every control bit of mel_csr, the array's busy flag and the beat strobes of
the performance counters leave their unit from a register. The strobes of
the R and W beats are registered in mel_rd and mel_wr, so the counters see
a beat one cycle after it. The signals that still cross a unit port
combinationally are handshakes and the data they carry: the allocation and
context readies into the job table, the task, record and spill readies, the
start of a pass, which the scheduler gives from the operand, array and
normalizer readies in the same cycle so that passes run back to back, and
the outputs of FIFOs, whose valids compare registers. The readies of the
read engine and of the write engine are registers.
In the last whole-design run of ``make gates`` the latest path across a
unit port runs from the line read of the context cache
(``u_ctx/read_line_q``) into the blocker bits of the job table, with
176.0 ps of slack.

The extension ask of a descriptor pair (``ext_req_valid``) leaves
mel_sched_admit from registers. mel_csr answers it on ``ext_rsp`` in the
same cycle from registers of its fetch path, and the answer is registered
on the scheduler side. The drop of an entry taken over as an extension
(``drop_valid``) is formed at the allocation-order queue in the cycle of
its pop and goes into the entry and credit counters of mel_csr.

Job flow
--------

mel_csr fetches a descriptor when the scheduler has a free job-table entry
and the paired completion ring has an unclaimed slot. The ring's work and
the completion credit reach the arbiter from registers, so a slot freed by a
finished record is seen a cycle later. Each ring keeps bits 31 to 6 of its
next descriptor address and their carry in a register, summed from the ring
base and head a cycle behind them, and a write of either register holds the
ring out of arbitration for that cycle. The offer of a fetched descriptor
carries that lower half and the upper half of the base, and the carry is
added to the upper half as the offer is pushed into the descriptor read
queue. A ring can still be fetched every second cycle. The descriptor read
names the entry as its destination, so the descriptor lands directly in the
job table. Entries are admitted in allocation order. Admission checks the
fields, takes a profile reference in the same cycle as the current-buffer
lookup, and pins the context in the cache, which fills the entry on a miss.
A job with EXT set is admitted together with its extension slot (section
Descriptor pairs).

An entry starts when every older entry of its context has retired, and only
then reads the cached context fields. An entry retires from its context's
order at its table write response, before its record is loaded, so each
entry also keeps the set of older entries of its context whose records are
not yet loaded, and loads its own record only once that set is empty. A job
refused at admission or aborted before its start loads its record at once. Each head of a started job is a head
task on a free page. The task clears the page when the head is FRESH,
otherwise it fills the page from area ``cur`` (1,024 beats of state
and 8 of ``z`` at d = 128). mel_fmap prefetches the head's token inputs and
prepares the operands of the next token while the array runs the current
one.

The pass arbiter starts one pass (one token of one head) at a time. The
array takes one tile per cycle, row tile outer and column tile inner, so a
pass takes 64 cycles at d = 128 and 16 at d = 64, and passes of different
pages and dimensions follow each other without a gap. mel_norm turns the
pass's readout into an output row and writes it.

A head reads area ``cur`` and writes W = min(T, R-1) areas, where R is the
ring's area count and an A/B pair counts as a ring of two. After the pass
of token T-W+i, for i from 1 to W-1, the page is spilled as a snapshot to
area ``cur+i`` and keeps its head. After the head's last pass the page is
spilled to area ``cur+W``, which for an A/B pair is the other area. The job
commits when every head is spilled and every write of the job has
returned: mel_ctx writes the table entry with ``cur`` of the job's heads
advanced by W, which flips the select of an A/B head, and updates the cache
on the OKAY response. mel_err then writes the completion
record. The job-table entry, the profile reference and the pin are released
when the record's write response returns.

mel_err keeps the first error reported for each job. mel_rd reports a read
error once the last beat of every burst of its request has arrived, mel_wr
reports a write error with its response, and the scheduler reports its own
codes (admission refusals, context and table entry errors) as it loads the
record. A state fill is one request of many bursts, so the
kept code need not be that of the first error response at the port.

Descriptor pairs
----------------

A job descriptor with EXT set is admitted only together with its extension
slot, slot i + 1 of the same ring. Once the first slot is the held entry of
mel_sched_admit and its descriptor has landed without error, the scheduler
asks mel_csr for the extension, naming the entry, ring and ring index of the
first slot. The ask has no ready, because mel_csr answers it in the same
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Port
     - Direction
     - Contents
   * - ``ext_req_valid``, ``ext_req``
     - mel_sched to mel_csr
     - the ask, with the entry, ring and ring index of the first slot
   * - ``ext_rsp_valid``, ``ext_rsp``
     - mel_csr to mel_sched
     - the answer in the cycle of the ask: the way and, for TAKE, the entry
       taken over
   * - ``drop_valid``, ``drop_job``
     - mel_sched to mel_csr
     - an entry taken over leaves the allocation order, and its completion
       credit is returned

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Way
     - Slot i + 1 is
     - Action
   * - TAKE
     - in the job table as the next entry allocated from the ring after
       the first slot, or in the offer while the job table takes the offer
       in this cycle
     - its entry's descriptor becomes the extension, and the entry is later
       dropped without admission or record
   * - READ
     - in the offer while no entry is free, or not yet fetched and covered
       by SQ_TAIL
     - mel_csr reads the slot into the entry of the first slot. A waiting
       offer is withdrawn and its claim returned
   * - MISSING
     - not yet fetched and not covered by SQ_TAIL
     - the first slot completes alone with BAD_DESC

mel_csr_fetch finds a fetched slot i + 1 through a link per entry. Each
ring keeps the last entry allocated to it, and every allocation of a ring
descriptor links the new entry behind that one. The answer is formed from
registers (the link of the first slot's entry, the offer, SQ_HEAD and
SQ_TAIL), and no ring is fetched in the cycle of the ask, which keeps
SQ_HEAD and the offer still while they are compared and leaves the round as
it was. The link is looked at first. When it is set, a waiting offer of the
same ring holds a later slot and is left alone.

The extension read is one beat with the entry of the first slot as its
destination and a beat offset of 1, which is how the job table tells it from
a descriptor. It is registered in the cycle after the answer and pushed into
the descriptor read queue, which has four places, a power of two. A ring is
fetched only while fewer than two reads are queued, so a place is always
left for the extension
read, and the read never waits behind descriptor reads claimed after it. A
READ at SQ_HEAD moves SQ_HEAD by one and clears the ring's work flag for a
cycle, as a fetch does. The withdrawn offer of a READ gives the read its
address, because SQ_HEAD has already moved past it. A quiesce waits for the
read, because the fetch path reports busy while it is registered and not yet
queued.

The extension read takes no arbitration turn, completion credit or job-table
entry, and it is issued whatever CTRL, SQ_CTRL.ENABLE or the completion ring
say. A first slot that waited for any of them could deadlock admission. The
held entry stops admission for every younger entry. A full job table then
frees no entry, and the credits of the completion ring can all be claimed by
entries behind it. A turn goes only to a ring with a credit, and to none
while an offer waits for an entry or a quiesce is set. An offer that waits
for an entry is withdrawn for the same reason, because the entry it waits
for may be freed only after the pair is admitted.

mel_sched_admit keeps the state of the held pair:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Pair state
     - Meaning
   * - NONE
     - the held entry is no pair (a command, a failed descriptor read or
       EXT clear)
   * - ASK
     - the ask is raised for one cycle and its answer registered. When
       admission has seen the ring halted, no ask is made and the entry
       records SQ_HALTED
   * - WAIT
     - waiting for the extension beat (READ) or for the descriptor of the
       entry taken over (TAKE)
   * - DONE
     - the extension and its checks are registered, and the entry may be
       admitted

The ask is raised in the first cycle the entry is held. When the extension
arrives, its reserved fields and opcode, the alignment of its scale bases
and strides, and its read error are registered from the beat, and a TAKE
copies the taken entry's descriptor into the extension register of the first
entry in the same cycle. A TAKE of an entry whose descriptor has landed is
admitted two cycles after the ask at the earliest. MISSING goes to DONE at
once. A failed extension read sets the descriptor error flag of the entry,
which gives the pair the record of a failed descriptor read and halts the
ring. The test of EXT against FP8_IN and FP8_OUT uses the profile answer of
the admission cycle, as BAD_PROFILE does.

An entry taken over is marked absorbed. When it reaches the head of the
allocation order with its descriptor landed, it is popped without
admission and freed, and ``drop_valid`` names it to mel_csr, which returns
its completion credit and counts it out of the ring's entries (the count a
ring restart waits on). A withdrawn offer returns its credit in the cycle of
the answer. A ring can therefore return two credits in one cycle.

Scheduler
---------

mel_sched is split into the job table (``mel_sched_jobs``) and the stages
around it. Each stage registers its choice before the wide logic behind it,
so no path at 333 MHz runs from an arbiter through a 16-way entry select
into an adder or a table write.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - mel_sched_admit
     - the allocation-order queue and one held entry whose descriptor or
       command checks are done a cycle ahead, and the extension ask of a
       pair. The profile answer of the admission cycle only adds
       BAD_PROFILE and the test of EXT against the E4M3 bits
   * - mel_sched_start
     - picks a runnable entry, names its cache line on ``ctx_read_cslot``
       for two cycles and uses the fields in the second, so a start takes
       three cycles. The start checks, the write-ahead test of a job and
       the range test of a ROLLBACK are made on those fields
   * - mel_sched_disp
     - picks a running entry, registers the operands of its next head and
       adds up the head's task and its fill and spill records in two
       halves, so a task is offered four cycles after its pick (see
       Dispatch addresses). A task of a job that has stopped is dropped
       from the register
   * - mel_sched_pages
     - page states, fills, the pass arbiter, spills and snapshots. At each
       pass start a page's output address steps by the output's token
       stride and its scale address by 4, both in their lower 32 bits, and
       a carry out of either is added to the upper half in the next cycle,
       in which the page starts no pass
   * - mel_sched_copy
     - the migration copy engine
   * - mel_sched_retire
     - table updates, write-aheads included, completion records and the
       release of the profile reference and the pin

A page abort is held until the page has no pass in flight, because the
feature map clears its operand slot counts on abort.

Entry states
~~~~~~~~~~~~

Every job-table entry runs through the states below once per allocation.
Jobs pass through RUN and DRAIN, migrations through COPY and DRAIN, and the
other commands go from ORDER to UPDATE.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Entry state
     - Meaning
   * - FREE
     - not allocated
   * - DESC
     - allocated, waiting for its descriptor and then for admission. An
       entry taken over as an extension goes back to FREE from here
   * - LOOKUP
     - admitted, waiting for the cache line of its context
   * - ORDER
     - waiting for the older entries of its context, then started
   * - RUN
     - a job whose head tasks are dispatched and run on pages
   * - COPY
     - a MIGRATE waiting for the copy engine or being copied
   * - DRAIN
     - waiting until every write of the entry has been answered, and the
       write-ahead too, then choosing its table update
   * - UPDATE
     - waiting for the update port. A RESET or DELETE can still abort a
       MIGRATE or ROLLBACK here
   * - UPWAIT
     - the table update is issued and unanswered
   * - RECORD
     - waiting for the record port, behind the records of older entries
       of its context
   * - RECWAIT
     - the record is issued. The entry is freed on its response

The update answer of mel_ctx (valid, job and error) is registered as it
enters the job table, and UPWAIT, the write-ahead bits and the result code
all act on the registered copy. An answer therefore takes effect one cycle
after mel_ctx gives it. Each answer is still seen exactly once, because
mel_ctx gives at most one per cycle.

Context commands
~~~~~~~~~~~~~~~~

An entry is a command when it was posted, or when its descriptor lands
with a nonzero opcode and without a read error. The beat is decoded as it
lands, so admission reads only registers: the entry's command, MIGRATE and
ROLLBACK flags and a flag for a set reserved bit are registered from the
beat, and the command fields are written into the entry's allocation record
in place of a posted command. The completion ring is the one the entry was
allocated with, which is the ring paired with its submission ring. From
then on the entry is handled as a posted command of the same opcode. Only
its record differs, which carries the submission ring and ring index of the
descriptor. A descriptor whose read failed stays a job entry and records
DESC_READ with zero fields.

Admission of a command from a ring gives DESC_READ and SQ_HALTED as for a
job, then BAD_DESC for a reserved bit, then the command checks, in which an
opcode above 7 is unknown and gives BAD_CMD. RESET with NEW_AREAS and
MIGRATE also give BAD_CMD for a RING of 1, 2 or above ``ring_slots`` of
the build configuration, and for a ring whose stride (``area_b[31:0]``) is
0 or whose ``area_b[63:32]`` is not 0.

The start adds the checks below to those of the jobs and commands on A/B
contexts.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Start check on the cached fields
     - Entries
     - Result
   * - RING 1, 2 or above ``ring_slots``
     - jobs, MIGRATE, ROLLBACK
     - CTX_INVALID
   * - state not ACTIVE
     - ROLLBACK
     - the code of the state, no update
   * - n not 1 to 8, head count 0, range past the context's head count,
       a head of the range FRESH or with a run below n
     - ROLLBACK
     - FAULT update with fault code ROLLBACK_RANGE
   * - a non-FRESH head of the range with a run above R-1-W
     - jobs
     - write-ahead

RESET writes every ``cur`` and ``run`` as 0 and takes the ring with the
areas when NEW_AREAS is set. The table write of a MIGRATE is formed in
mel_sched_retire from the fields the entry started on: the new areas and
ring, every ``cur`` 0, and a run of min(run, R'-2) for each head that is
not FRESH. The entry keeps its old fields until then, because the copy
engine reads them while it copies.

Write-ahead and rollback
~~~~~~~~~~~~~~~~~~~~~~~~

A job that needs a write-ahead starts with four bits of its entry set as
follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Meaning
   * - ``ahead_todo``
     - the AHEAD update (head mask and tokens) is still to be loaded
   * - ``ahead_open``
     - the update is loaded and its answer has not returned
   * - ``ahead_wait``
     - to mel_sched_pages, holds every spill of the entry. Falls on the
       OKAY answer
   * - ``ahead_fail``
     - the answer was an error

The update arbiter of mel_sched_retire takes an entry with ``ahead_todo``
as it takes one in UPDATE, so the AHEAD leaves while the job's fills are in
flight. Its answer is told from other answers by ``ahead_open``, because an
entry has no other update outstanding before it drains. DRAIN treats an
AHEAD that is unsent or unanswered like an outstanding write, so a job
never commits or records around it. An error answer stops the job like a
failure, its pages abort, and once its writes have drained it records
TABLE_WRITE with no further update, because mel_ctx has already set the
fault bit of the context. A RESET or DELETE clears ``ahead_todo`` of an
AHEAD that has not been loaded. One that has been loaded is waited for,
and the job then records ABORTED.

ROLLBACK takes the path of the other commands. Its start either loads a
ROLLBACK update (head mask, positions and host tag) or a FAULT update with
ROLLBACK_RANGE, and the record follows the answer with TABLE_WRITE when the
write failed. A RESET or DELETE aborts it in ORDER and in UPDATE, up to the
cycle its update is loaded.

The job table asserts that an entry sends at most one AHEAD per allocation
and never for a command, and that a ROLLBACK update names a range that the
fields it carries allow. The bound checks and the proof add that no spill
of an entry leaves while its ``ahead_wait`` is high.

Snapshots
~~~~~~~~~

A page counts its passes against its next snapshot point, which starts at
pass T-W+1. Once the pass of a snapshot point is issued the page takes no
further pass. When that pass has left the array and the normalizer, the
page is spilled with ``snapshot`` set and keeps its head, its state and its
``z``. It returns to its passes after mel_sbuf and mel_norm have both
reported the spill done, which is when the page has been read out, and the
next snapshot point is one pass later. The spill after the last pass has
``snapshot`` clear and frees the page as before. An A/B head and a job of
one token have W = 1 and take no snapshot. Other pages keep the array busy
while a page is read out, and a snapshot never needs a new page, so it
cannot wait on the page pool.

The first spill of a head goes to area ``cur+1``, whose addresses come with
the head task. After each snapshot the page's state and ``z`` spill
addresses move on by one stride, or back by R-1 strides when the area
number wraps from R-1 to 0. The dispatch supplies the stride and the
product of R-1 and the stride. One adder pair serves every page. The spill
registers the page's two addresses, its stride and its product, the pair
sums the lower halves in the next cycle, and the upper halves, registered
again beside the carries, are summed in the cycle after that. The page
cannot spill again before then, and nothing else writes its addresses,
stride or product in those cycles.

While the job-table entry of a page has ``ahead_wait`` high, the page is
kept out of the spill arbiter, for snapshots and for the last spill alike.
Its passes and fills go on, and the pages of other entries spill past it.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Page state
     - Meaning
   * - FREE
     - no head task
   * - LOAD
     - the head task is set up and its fills are outstanding
   * - RUN
     - passes are issued up to the next snapshot point or the last token
   * - FINISH
     - the passes issued are leaving the array and the normalizer
   * - SPILL
     - waiting for the spill port, and for ``ahead_wait`` to fall
   * - SPWAIT
     - spilled, waiting for both spill dones. A snapshot returns to RUN,
       or to ABORT when its job has stopped, and the last spill goes on to
       DRAIN
   * - DRAIN
     - waiting for the page's token reads to finish before it is freed
   * - ABORT
     - the job stopped. The page waits for its fills and passes and is
       freed without a spill

Dispatch addresses
~~~~~~~~~~~~~~~~~~

Every address of a head task is a 64-bit base plus an offset, and no such
sum is formed in one cycle. The lower 32 bits and their carry are registered
two cycles after the pick, and the upper 32 bits take the carry in the next
cycle. The task and its records are offered together from the fourth
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Address
     - Base
     - Offset
   * - q, k, v and output
     - the descriptor address
     - the head offset of the job, which steps by the head stride at
       each head, or for an E4M3 tensor the E4M3 head offset, which steps
       by the E4M3 head stride
   * - row scales of q, k, v and output
     - the scale base of the extension slot
     - twice the gate offset, which is (h - h0) * T * 4 bytes
   * - gating
     - the descriptor address
     - the gate offset for scalar gating, otherwise the head offset
   * - fill state and z
     - the fill area base
     - the fill area step, plus ``mel_head_state_offset`` or
       ``mel_head_z_offset`` of the head
   * - spill state and z
     - the spill area base
     - the spill area step, plus the head offset as for the fill

The job's gate offset steps by 2T bytes at each head whatever the gating,
so the scale offsets need no register of their own, and a scale sum adds
only the carry to the upper half of its base. The task carries the input
token stride for the rows of q, k and v and the descriptor's token stride
for g (``g_token_stride``), and the page keeps the stride of the output.

The fill reads area ``cur`` of the head and the first spill writes area
``cur+1`` modulo R. For a ring both area bases are the ring base, and the
area steps are the area numbers times the stride. For an A/B pair the bases
are the areas that ``cur`` and ``cur+1`` name, and the steps are 0. The
bases and area numbers are registered at the pick, and the steps in the next
cycle by ``mel_area_offset`` of mel_pkg. A ring stride is a multiple of
4 KiB, so a step is a 4-bit area number times bits [31:12] of the stride,
and its lower 12 bits are 0. The four partial products are reduced in
carry-save form and meet in a single 24-bit add. The lower add then takes
three operands and carries up to two into the upper half, which adds the
upper bits of the step as well. The head offsets of
``mel_head_state_offset`` and ``mel_head_z_offset`` in mel_pkg, which the
copy engine uses too, are below 4 MiB. The same cycle registers R-1 times
the stride, which the page uses to wrap its spill addresses (section
Snapshots).

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Registered
   * - 0 (pick)
     - the descriptor, the extension slot (zero without EXT), the head
       index, the head, E4M3 head and gate offsets, the area bases and
       numbers, the ring stride and W, and the other task fields of the
       chosen entry
   * - 1
     - the fill and spill area steps and R-1 strides, and the offset and
       token stride of the inputs and of the output, each the E4M3 one
       when FP8_IN or FP8_OUT of the entry's profile buffer is set
   * - 2
     - the lower halves of the thirteen address sums and their carries,
       the task fields and the ring fields of the page. The job's head,
       E4M3 head and gate offsets step to the next head
   * - 3
     - the upper halves of the thirteen sums
   * - 4
     - the task is offered on ``disp_valid`` with its four record
       addresses

The next pick waits until the task has left, so the dispatch offers at
most one head task every five cycles. The operands stay in their registers
until then, which keeps the task and its records stable while the page
pool holds the ready low.

Migration copy engine
~~~~~~~~~~~~~~~~~~~~~

A MIGRATE takes no page. After its start checks it waits in the copy state
until the copy engine claims it. The engine serves one migration at a time
and streams every non-FRESH head of it, in head order. For each head it
copies k+1 areas, area ``cur-i`` of the old ring to area ``-i`` (modulo R')
of the new one for i from 0 to k = min(run, R'-2), where R' is the area
count of the command. Between two A/B pairs this is the copy from
``area[select[h]]`` to the new area A. The claimed entry stays on the
engine's claim port until it is let go, so the engine reads ``cur`` and
``run`` of each head from the entry's fields as it reaches the head. An
area is 16
bursts of 64 beats of state and one burst of 8 beats of ``z`` at d = 128,
and 4 bursts and one of 4 beats at d = 64, so no burst crosses 4 KiB.

The bursts pass through a copy buffer of two halves of 64 beats, one 128 by
512-bit RAM behind ``mel_ram_1r1w``. A read is issued only into a free half,
and its beats are written at the half and the beat offset that the read
engine returns. When the read completes without error the half is full and
its write request is queued. The drain reads the buffer one beat per cycle
into a two-entry output queue, so one half fills while the other drains
and several heads of one migration are in flight. A half is free again when
its last beat has been taken by the write engine.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Half state
     - Meaning
   * - FREE
     - may take the next read
   * - READ
     - a read into the half is issued and has not completed
   * - FULL
     - the read completed with OKAY and no write is issued yet
   * - WRITE
     - the write request is issued and the half is draining
   * - FAILED
     - the read returned SLVERR or DECERR. The half is never drained

Before the bursts of an area the cursor spends four cycles on its bases: it
registers the source and destination area numbers, then their products with
the old and new strides (``mel_area_offset``, as in the dispatch), then
the lower halves of the base sums with their carries, and then the upper
halves. An area of an A/B pair is its own base with no product. The read address of a burst is the source area plus the
burst's offset, and its write address is the new area plus the same offset. The offset is the
head's state offset plus 4 KiB per burst, or its z offset. The lower 32 bits
of both sums and their carries are registered in the cycle after the burst
cursor moves, and the upper halves take the carries as the read is issued.
A read therefore waits one cycle after each step of the cursor, which costs
time only while both halves are free.

Copy reads and writes carry the job-table entry of the MIGRATE, so the
write engine counts copy writes in the busy flag of that entry and the
error unit records their errors. The engine lets the migration go once
nothing it issued is still in the buffer. The entry then waits like a job
for its writes to be acknowledged. If every copy read and write returned
OKAY it writes the table with the new areas and every select A, otherwise
it completes with the code of the first copy error reported to the error
unit (STATE_READ or STATE_WRITE) and writes nothing. When the migration is
stopped by an error or an abort, the engine issues no new read or write
request, lets the issued reads complete and the issued writes drain, and
leaves full and failed halves undrained.

Read and write arbitration
--------------------------

mel_rd accepts one request per cycle from its five clients and splits each
into bursts. The ready of every client is a register, so no client's
handshake waits on the burst issue. In each cycle the engine picks, in
round-robin order, one client whose request is waiting and whose split and
a request entry will be free in the next cycle, and raises that client's
ready for the next cycle. A waiting client holds its request, so a raised
ready is always taken. A request is accepted at the earliest in the cycle
after its valid rises, and the next request of a client at the earliest in
the cycle after its split issued its last burst, so one client has at most
one request accepted in two cycles. A quiesce or fatal error clears every
ready from the next cycle on. A request taken in the first stopped cycle
waits in its split like one taken before the stop.

One burst is issued per cycle, with token inputs first, then descriptors
and context entries in turn, then state fills, and copy reads last. Fill and
copy bursts share a cap of eight in flight, which keeps a backlog of fills
from delaying token inputs by more than a few bursts.

A copy read that has been passed by seven bursts is due. A due copy is
issued ahead of every other client whenever the cap has room. While the cap
is full, only fills wait with it: token, descriptor and context reads keep
issuing, and the copy count stops at seven. When a fill or copy burst
returns, the due copy takes the freed slot before any fill.

mel_wr takes requests from its six clients in the same way. The ready of
every client is a register. In each cycle the engine picks, in round-robin
order, one client whose request is waiting and whose split will be free in
the next cycle, and raises that client's ready for the next cycle. A split
is free in the next cycle when it is empty and takes no request in this
cycle, or when it issues its last burst in this cycle. A request needs no
other room, because its bursts enter the AW and track queues only as they
are issued. A quiesce or fatal error clears every ready from the next cycle
on, and a request taken in the first stopped cycle is split and issued like
one taken before the stop.

A write request is therefore taken at the earliest in the cycle after its
valid rises, and the next request of the same client at the earliest in the
cycle after its split issued its last burst. Every request reaches AW one
cycle later than it would with a ready formed in the cycle of the request,
and one client has at most one request taken in two cycles, so its split
lies empty for a cycle between two requests. A request of two or more beats
loses no W bandwidth by this, because its beats take at least as long as the
gap. Only one-beat requests sent back to back by one client (records and
table entries) are held to one burst in two cycles, and the other clients
can take the cycles in between.

mel_wr ranks completion records, then table entries, then spills, ``z``
spills and outputs in round-robin order, then copy writes, with the same
turn of one burst in eight for a waiting copy. A burst is issued when the
AW queue has room and the track queue of the ID that the burst takes has
room. Write data is not a condition of issue. A due copy write can
therefore be held only by a full AW queue, which holds every client, or by
a full track queue on the next rotating ID, which table and bulk writes
would take as well. Records take the ID of their ring, so they are issued
past a held copy while its count stays at seven. As soon as both queues
have room the copy is issued ahead of every other client, records included.

W follows AW in order through a queue of four bursts. The copy engine queues
a write only for a full buffer half and starts its drain at once, so the
data of a copy burst never waits for memory. If it were late, bursts
issued after the copy would wait for it on W, and AW issue would stop once
the W queue is full.

Token input fetch
-----------------

``mel_fmap_fetch`` reads the token inputs of every page that holds a task
into the page's raw buffer. A round-robin pick over the pages chooses a gate
beat (scalar gating), a scale beat (E4M3 inputs) or a token group. A page
takes a wanted gate beat first, then its scale beats of q, k and v, and only
then its next token group. A group holds up to half the page's token slots
when the rows are packed and one token otherwise, and it issues one read per
region (q, k, v, and g with vector gating) in turn. Rows are packed when the
token stride equals the row size (2d bytes for BF16, d for E4M3) and, with
vector gating, the g stride equals 2d.

A read address is the region base plus the group's token offset, which is
the issue count times the row size for packed rows and a running sum of the
token stride otherwise. g keeps an offset of its own, because its stride is
the descriptor's while the rows of E4M3 tensors take the extension's. The
addresses run through a pipe two steps ahead of the reads. The first step
selects the region base and its offset, and the second sums the
lower 32 bits of base and offset and registers the carry. The upper half of
the base, the upper offset bits and the carry are added as the read is
loaded. The pipe fills in two cycles before the q read of a group and then
can load one read per cycle, of which the read engine takes one in two
cycles at most (see Read and write arbitration).

E4M3 inputs
-----------

A page of mel_fmap takes FP8_IN of its profile buffer at its task start, and
its q, k and v rows are then d bytes, one beat at d = 64 and two at d = 128.
The raw buffer keeps its slot layout (32 beats per region and page, 16 token
slots at d = 64 and 8 at d = 128), and E4M3 rows fill half of it. A slot is
complete at 3 beats at d = 64 or 6 at d = 128, plus the g row with vector
gating, which stays BF16. mel_fmap is split as below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - mel_fmap_fetch
     - token groups, gate beats and scale beats (section Token input fetch)
   * - mel_fmap_prep
     - the raw buffers, the quadratic table loads, the choice of the next
       token and the step sequencer, which reads a raw beat and a scale
       word per step
   * - mel_fmap_scale
     - the scale store
   * - mel_fmap_map
     - widening into the 16 lanes (``mel_fmap_lane``), each with its row
       scale multiply, feature map and exponential, and the quadratic table
       copies
   * - mel_fmap_v
     - widening and row scaling of v beside the lanes
   * - mel_fmap_stream
     - the operand slots and their stream into the array

Scales are read in aligned beats of 16 words. Beat b of a tensor holds
the words of the tokens t with ``(w + t) / 16 = b``, where w is the word
offset of the head's first scale in its beat. For each of q, k and v a page
has a ring of two scale entries, and mel_fmap_fetch reads beat b once b is
at most the beat of the head's last token and less than two beats ahead of
the oldest token that has not finished its steps. A scale read is one beat
whose destination offset has bit 7 set, the tensor in bits 6 to 5 and the
entry in bit 0. The pick of the read clears the entry's valid bit and the
landing beat sets it. A token is taken for preparation only when its raw
beats have landed and the entries that hold its three scale words are
valid.

The scale store is three RAMs of 16 by 512 bits behind ``mel_ram_1r1w``, one
per tensor, with a word per page and entry. The q and k RAMs serve the lanes
and the v RAM serves the v path. A read gives the beat one cycle after its
address. The word is selected at the RAM output, and the scale reaches the
lane inputs in the same cycle as the row's bytes. An entry is never written
while a token reads it, because its next read is issued only after every
token of its beat has finished its steps.

A lane step takes 16 bytes, a quarter of a raw beat chosen by the low two
bits of the tile. The input register of the lanes widens either format, an
E4M3 byte to its exact FP32 pattern with a subnormal byte normalized.
In front of each lane sits an FP32 multiplier (``mel_fp_mul``) for the row
scale, and a register behind it takes the product for E4M3 q and k and
otherwise the widened value, delayed by the same three stages. The lane
latency is therefore 21 cycles for both formats, and an operand is written
23 cycles after its raw read.

mel_fmap_v widens a v tile per cycle, scales it in 16 multipliers of its own
and selects as the lanes do, and it writes the v slot six cycles after the
raw read. The v steps run beside the first d/16 lane steps of their token.
A token takes d/16 lane steps each for q, k and a vector g (one step for a
scalar g), and the next token starts in the cycle after its last step. The
row scale adds latency and no steps, which keeps E4M3 inputs within the
d = 64 budget of section Budgets. Through the lanes, v would add d/16 steps
per token and fill the 16-cycle pass at d = 64 with no cycle to spare.

Array and wavefront
-------------------

Each cell computes ``kv = k_i * v_j``, ``s' = fma(a_i, s, kv)`` and
``p = q_i * s'``. The state tile is read from mel_sbuf, updated and written
back to the same word, and the read-to-write latency is below 16 cycles. A
new pass of a page must not read a tile before the previous pass of the
same page has written it back. The array raises ``page_hold`` for a page
while that would happen, and the arbiter picks another page. At d = 64 the
hold never binds because a pass is 16 cycles long.

The readout of a column tile is a 16-input balanced tree of FP32 adds per
column. The row-tile partials of a column tile arrive every d/16 cycles, so
one accumulator per column lane suffices with a three-stage adder. Row tile
0 adds -0 to its partial, which returns the partial unchanged, and every
later row tile adds the running sum of the same column tile, held for
d/16 cycles. The choice between -0 and the sum held for d = 64 or for
d = 128 is registered from the tile tag one stage ahead of the sum stage,
in a pair of kept registers per column. Each copy drives only the 32 select
bits of its own column, because one select over all 16 columns would load
512 bits ahead of the compare in the row-tile adders.

E4M3 outputs
------------

mel_norm sends the tiles of a pass whose profile buffer has FP8_OUT to
``mel_norm_fp8`` after the normalizing multiply, in place of the BF16
narrowing. The non-finite flag of the record is taken from the same FP32
tiles for both formats. mel_norm_fp8 buffers the tiles in a 16-entry queue
of 512-bit tiles (two rows at d = 128, four at d = 64), because no element
of a row can be converted before the row's largest magnitude is known.
mel_norm takes a readout tile of an FP8 pass only when a place in that queue
is free, counted from the readout pop.

The row exponent depends only on the largest exponent and on whether the
fraction under it exceeds 0.75, and the maximum is therefore taken over
10-bit keys: a flag for a finite nonzero element, its biased exponent, and a
bit for a fraction above 0.75 (1.f > 1.75). Zeros, infinities and NaNs give
key 0. The maximum of four lanes is registered in the cycle after a tile
enters, and the next cycle takes it across the four groups and into the
running maximum of the row. With the row's last tile the key and the pass
fields (page, job, row and scale addresses, last-token flag and rounding
mode) go into a four-entry row queue. As a row is taken from it, its biased
row exponent is formed from the key: 127 for key 0, otherwise the exponent
plus the fraction bit minus 8, and at least 1.

A sequencer takes one row at a time:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Action
   * - IDLE
     - takes the next row and its row exponent
   * - PRE
     - writes the page's open scale beat when it belongs to another 64-byte
       line than the row's scale word, then merges the word into it
   * - POST
     - writes the open beat when one of the conditions below holds, and
       counts the row's pass out of the page
   * - ROW
     - takes one tile per cycle into the conversion and queues the row's
       write request with the first
   * - DRAIN
     - waits until the conversion is empty, because the row exponent is
       held for the whole row

A row holds the sequencer for d/16 + 7 cycles when no write waits for room,
11 at d = 64 and 15 at d = 128, within the passes of 16 and 64 cycles. The
conversion has three stages: the tile is registered, each element is split
into its flags, exponent and fraction, and the E4M3 exponent field (the
element's exponent less the row exponent plus 7) is formed, with a right
shift of the significand by up to five places for a result below 2^-6.
Rounding follows the third stage as one add of the increment (from the guard
and sticky bits, none toward zero) to the 7-bit magnitude of exponent and
kept bits, so a carry moves into the exponent. No clamp follows, because the
row exponent keeps every result within 448. Three tiles of a beat are held
and the fourth completes it, and a row is one full-strobe write of one beat
at d = 64 or two at d = 128.

Each page has one open scale beat in mel_norm_fp8: the line address, the
job, a 16-bit word mask and the row exponents of the words gathered, from
which the scale words are formed as the beat is written. The open beat is
written when:

* the row's scale word lies in another line (PRE, before the word is
  merged),
* every word of the beat is set,
* the row is the head's last token, or
* no later pass of the page is in flight.

mel_norm_fp8 counts for each page the FP8 passes started and not yet
through POST, and the last condition is a count below 2. A scale write is a
one-beat request at the line address whose strobes enable only the words
gathered, so the words of other heads, pages and jobs in the same line keep
their values, and one line can be written in several beats with every word
written once. mel_wr passes the strobes of a beat on unchanged, and an
assertion checks that an output beat enables whole words. The scale
request and beat enter the output queues of mel_norm ahead of the row's
own request, marked as not ending a pass.

A pass reports done only after its row request and last beat have left the
output queues, and the scale write of its row leaves ahead of them. The
last pass of a head, and of a page whose job stops, therefore reports done
after its scale write has been handed to mel_wr, which counts it against
the job. A scale word held past that point would not delay the job's
drain. The record could then be written before the word, and the page could
take a new head while its open beat still held words of the old one.

FP8 rows queue their write requests only as they are converted, while a
BF16 row queues its request at its first readout pop. A BF16 row therefore
waits until mel_norm_fp8 holds no tile and is idle, because its request
would otherwise pass those of the FP8 rows ahead of it. Both formats
share the four-beat data queue and reserve a place in it for a beat before
taking the tile that completes the beat.

Floating-point add
------------------

``mel_fp_add`` adds two FP32 values with one rounding, to nearest even, in
three stages (``MEL_FP_ADD_LAT``). The readout trees and row-tile sums of
the array, the denominator of mel_norm and the mel_fmap lanes use it.
Subnormal inputs read as zero, and a result below 2^-126 after rounding is
flushed to a zero with the sign of the result. Every NaN result is the
canonical NaN. An exact zero sum is +0 unless both terms are -0.

The operands are ordered by magnitude, and the sum is formed on one of two
paths. The near path takes an effective subtraction whose exponents differ
by 0 or 1. The smaller operand moves by at most one bit there, so the
difference is exact, but it can cancel any number of leading bits. The far
path takes every other sum. Its alignment shift can be long, but its sum
leads at one of the top three bits of the field, so it needs no leading-zero
count. Both paths give the sum in the same 28-bit field (a carry bit, 24
mantissa bits and the guard, round and sticky bits), and they join in the
stage-2 register ahead of one normalizing shift.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - the exponent difference from a 9-bit carry tree
       (``mel_fp_compound_add``), the magnitude compare and the operand
       swap, the choice of path, the far shift count (clamped to 31) with
       its sticky bit, and the zero, infinity and NaN flags
   * - 2
     - on the far path, the alignment shift and a 28-bit carry tree
       (``mel_fp_compound_add``) that adds or subtracts, and on the near
       path, the one-bit alignment and the subtraction, beside the
       leading-zero anticipation and its count
   * - 3
     - the normalizing shift, the one-bit correction of a near count,
       rounding and packing (``mel_fp_pack``)

The exponent difference is ``ea - eb`` from the plus-one sum of ``ea`` and
the complement of ``eb``, and when that is negative, ``eb - ea`` is the
complement of the plain sum. It does not wait for the magnitude compare.
The far alignment shifts the smaller mantissa right by the clamped count
and keeps a guard and a round bit. Stage 1 forms the sticky bit from the
count and the smaller mantissa, as the OR of every bit that the shift moves
below the round bit.

The near path does not wait for its difference to count the leading zeros.
An indicator marks each bit at which the operands differ, unless the next
lower bit holds a 0 in the larger operand and a 1 in the smaller. The
difference leads at the indicator's leading one or one bit lower, so the
count of the indicator is exact or one short. Stage 3
shifts by the count and shifts once more when the top bit is still clear,
taking one more from the exponent. A far count is read from the top three
bits of the sum and is always exact.

Every select that fans out over a word (the far shift count, the near
alignment, the subtract flag, the path and the count) is driven by kept
register copies, each of which selects a group of at most 14 bits.

Fused multiply-add
------------------

``mel_fp_fma`` computes ``a * b + c`` with one rounding, to nearest even, in
five stages (``MEL_FP_FMA_LAT``). The array cells, the mel_fmap lanes and the
mel_norm lanes all use it. The product is kept exact and is never normalized
before the add, and the addend is aligned from the three exponents alone, so
no mantissa compare or operand swap stands in front of the adder.

The add works in a window of 75 bits. The 48-bit product sits at bits 48 to
1 and bit 0 holds a sticky bit. The addend starts at bits 74 to 51, two bits
above the product's top bit, and is shifted right by ``ea + eb - ec - 100``
(biased exponent fields), clamped to the range 0 to 75. An addend whose
shift would be negative stays at the top, because the product is then too
small to do more than round it or break a tie. Bits shifted out below bit 0
are ORed into the sticky bit. The exponent of the window's top bit is the
addend's exponent when the addend stays at the top and ``ea + eb - 100``
otherwise. A zero product is cleared after its sum and takes a shift of 0,
and a zero addend is cleared before the shift.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - six 24 by 4 partial products, the shift count, the exponent of the
       window's top bit, and the zero, infinity and NaN flags
   * - 2
     - the product sum, beside the alignment shift of the addend with its
       sticky bit and its inversion for an effective subtraction
   * - 3
     - a 76-bit Brent-Kung carry tree (``mel_fp_compound_add``) that gives
       the sum and the sum plus one
   * - 4
     - the magnitude of the sum, its leading-zero count and the result
       exponent
   * - 5
     - the normalizing shift, rounding and packing (``mel_fp_pack``)

An effective subtraction adds the inverted addend. The two's complement
result is the sum plus one, and when that is negative its magnitude is the
complement of the plain sum, so no increment follows the add. The result
sign is the product's sign, inverted when the sum is negative. An exact zero
sum is +0 unless both terms are -0.

Each partial product (``mel_fp_slice_product``) multiplies the 24-bit
mantissa of ``a`` by four bits of ``b``. Its four shifted rows are reduced
to two words in two levels of 3:2 compressors and added in a 28-bit
Brent-Kung tree. The product sum (``mel_fp_product_sum``) reduces the six
partial products to two words in three levels of 3:2 compressors and adds
them in a 48-bit Brent-Kung tree. mel_fp_mul uses both modules in the same
way. Every 3:2 compressor is a ``mel_fp_csa`` of the width of its words,
whose sum and carry words carry the ``keep`` attribute, as do the nodes of
the trees, because synthesis built the plain sums as ripple chains of full
adders.

Every select that fans out over a word (the shift count, the subtract flag,
the sign of the sum and the leading-zero count) is driven by register copies
of at most 25 loads each. The copies carry the ``keep`` attribute, because
synthesis would otherwise join equal registers and leave a large unit with
one unbuffered net per select.

Context cache
-------------

mel_ctx keeps the tag, state, pin count and write flag of each of its 64
lines in flops, so a lookup compares every tag in one cycle. A lookup is
taken into a register first and decided in the next cycle, which keeps the
tag compares off the port. Each group of 16 lines compares against its own
copy of the held context, and a hit only selects among pin and wait counts
that were formed ahead of it. The cached fields of a line (501 bits, the
form ``mel_ctx_fields_t`` in which an A/B pair is a ring of two areas) are
held in a 64-word RAM behind ``mel_ram_1r1w``. The RAM is built twice and both
copies are written alike: one copy serves the read port of mel_sched and the
other serves updates. A fill beat writes the line it lands on.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - mel_ctx.sv
     - update and apply stages, table write requests and data, write
       results, update answers and the read port
   * - mel_ctx_lines.sv
     - line state, lookups and their answers, victim choice, fill requests
       and update acceptance
   * - mel_ctx_store.sv
     - the RAM copies and the forwarding of a write to a read of the same
       line in one cycle
   * - mel_ctx_fault.sv
     - the per-context fault bits with a registered read

The read port answers one cycle after its line number. The fields and valid
flag seen in cycle t+1 describe the line named in cycle t as it stands at
the end of that cycle, a write in cycle t included. mel_sched holds the line
number through both cycles.

An update reads the old fields in the cycle it is accepted. The update
stage, in the next cycle, sets the fields that do not depend on the ring
and forms the ring constants of the line from its RING and the update: the
area count R, the areas written W, the caps R-2 and R-1-W, and the step of
the current area, W for a commit and R-n for a rollback of n positions.
Token counts are clipped to 15 there, which changes no result. The apply
stage, a cycle later, changes every head of the mask from these registers
with one add and one compare-and-subtract of five bits, and writes the new
entry into a register of its job together with the entry's table address,
so the issue queue output only selects the address. CTX_BASE is sampled
there, which is safe because it may change only while the engine is idle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Update
     - New entry
   * - COMMIT
     - For each head of the mask, ``cur`` advanced by W modulo R, the run
       of the interface section Ring contexts, FRESH cleared. The host tag
       of the update and the commit count plus one. An A/B pair flips its
       select bits
   * - AHEAD
     - The run of each head of the mask that is not FRESH cut to R-1-W
   * - ROLLBACK
     - ``cur`` and run of each head of the mask moved back by n modulo R,
       and the host tag of the update
   * - FAULT
     - State FAULTED and the fault code of the update
   * - WRITE
     - The fields of the update

The table write request and the fill request leave mel_ctx from registers.
On an OKAY write response the entry is copied into the RAM in the first
cycle that lands no fill beat, and the update is answered then. Until the
copy, the read port takes the entry from the job's register. The answer
must wait for the copy, because a FAULT update that follows an answered
write-ahead reads the old fields from the RAM, and it would put the old
run back into memory. A failed write leaves the RAM as it was and sets the
line's fault bit, which shows the line as FAULTED. The entry keeps its old
fault code, and the record carries TABLE_WRITE.

mel_ctx does not check the rules that the host and the scheduler keep:
``cur`` below R and a run of at most R-2 in every entry written, and a
ROLLBACK only of heads that are not FRESH and whose run is at least n.
Assertions check that an update of an entry that keeps them leaves an
entry that keeps them, and that the current areas and runs shown at the
read port change only between an OKAY table write and its answer.

The fault bit of a context is read when a lookup takes a line for it, one
cycle later through a registered port. The copy in the line then follows
every set and clear of the bit, so no fill reads the 4,096 bits.

Memories
--------

Every array of more than 4,096 bits sits behind one of two wrappers:
``mel_ram_1r1w`` (one read port and one write port) and ``mel_ram_1p`` (one
port for both). Both read synchronously, and read data holds while the read
enable is low. A read and a write of the same address in one cycle leave
the read data undefined, and an assertion flags it. A write of
``mel_ram_1p`` leaves the read data undefined until the next read. ``mel_fifo`` keeps its
entries in ``mel_ram_1r1w`` once they hold more than 4,096 bits. It reads the
next head every cycle and takes an entry pushed into an empty queue around
the RAM, so its ports behave exactly as those of the flop queue.

The default builds hold a plain array in each wrapper. The macro build
(``rtl/mel_asap7.f``, which defines ``MEL_ASAP7_MACROS``) tiles each such array
from the macros of the ASAP7 platform, in width and in depth:
``mel_ram_1r1w`` from the register files (``fakeregfile_*``), and
``mel_ram_1p`` from the single-port RAMs (``fakeram7_*``). The wrapper takes
the macro and tiling of least total macro area. Of the register files only
fakeregfile_32x46 and fakeregfile_64x64 are used, because the pins of
fakeregfile_128x64 cannot be reached by the router without M4 spacing
faults. The register files have a bit mask, so words narrower than half a
macro word are folded, two or more to a macro word, and written under the
mask. The single-port RAMs have no mask and
are never folded. A registered row select picks the read data of a
depth-tiled array. Simulation uses the models in ``dv/models/asap7/``, which
carry the names and pins of the platform macros. They are kept with the
testbench because nothing synthesizes them, so ``rtl/mel_asap7.f`` names product
RTL only, and the simulation lists name the models' own list
(``dv/models/asap7/asap7.f``). Lint and the elaboration check read the macro
build with the models through ``dv/models/asap7/mel_asap7_sim.f``.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 8 20 8 8

   * - Array
     - Unit
     - Words x bits
     - Copies
     - Macro
     - Each
     - Total
   * - Page banks
     - mel_sbuf
     - 64 x 512
     - 128
     - fakeregfile_64x64
     - 8
     - 1,024
   * - Raw token inputs
     - mel_fmap_prep
     - 256 x 512
     - 4
     - fakeregfile_64x64
     - 32
     - 128
   * - Operand slots
     - mel_fmap_stream
     - 128 x 512
     - 4
     - fakeregfile_64x64
     - 16
     - 64
   * - Scale store
     - mel_fmap_scale
     - 16 x 512
     - 3
     - fakeregfile_32x46
     - 12
     - 36
   * - Quadratic table copies
     - mel_fmap_map
     - 512 x 96
     - 16
     - fakeregfile_64x64
     - 16
     - 256
   * - Quadratic tables
     - mel_prof
     - 2,048 x 32, folded to 1,024 x 64
     - 3
     - fakeregfile_64x64
     - 16
     - 48
   * - Readout queue
     - mel_norm
     - 32 x 520
     - 1
     - fakeregfile_32x46
     - 12
     - 12
   * - FP8 row buffer
     - mel_norm_fp8
     - 16 x 512
     - 1
     - fakeregfile_32x46
     - 12
     - 12
   * - Context lines
     - mel_ctx
     - 64 x 501
     - 2
     - fakeregfile_32x46
     - 22
     - 44

The counts are those of the default configuration (eight pages), 1,624
macros in all. Each feature-map lane keeps its own copy of the page tables
because all sixteen lanes look up a segment in the same cycle. A lane reads
its copy one stage before the quadratic step, with the page of the step.
The z store of mel_norm is still flops, because it is cleared a page at a
time, which a RAM cannot do in one cycle.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Figure
   * - Prefill, d = 128
     - 64 cycles per pass, 32,768 per 512-token head. Fill and spill are
       1,032 beats each per head, and the next head's fill overlaps the
       current head's passes
   * - Decode, d = 128
     - 1,048 read and about 1,036 write beats per head against 64 array
       cycles, so both data channels are the limit
   * - d = 64
     - 16 cycles per pass and 256 unpack and map operations, which 16 lanes
       plus the separate v path finish in 12 cycles, for BF16 and E4M3
       inputs alike
   * - Commit
     - a role change within 32 cycles of the old buffer draining
   * - Array latency
     - FP32 multiply 3 stages, add 3, fused multiply-add 5
