Melonite-SSM interface specification
====================================

Melonite-SSM applies the linear-attention recurrence of many independent
heads on one 16-by-16 array of FP32 cells. Each head keeps a d-by-d FP32
state ``S`` and a normalizer vector ``z`` (d = 64 or 128) in device memory.
For every token the engine computes ``S = diag(a) S + phi(k) v^T`` and
``z = a * z + phi(k)`` and reads out ``o = phi(q)^T S``, divided by
``phi(q)^T z + eps`` when normalization is on.

The host places 64-byte job descriptors in submission rings in device
memory. The engine fetches each descriptor, loads the state of every head
of the job into an on-chip page, streams the job's tokens through the
array, writes the new state to the context's other area and then flips the
context's per-head area select. The select changes only after every write of
the job has returned OKAY, so an error, an abort or a reset never exposes a
half-written state. A completion record goes to the completion ring paired
with the submission ring.

A context can instead keep a ring of 3 to 10 state areas. A job then writes
the states after its last tokens to the areas after the current one, and a
ROLLBACK command moves the current area back by up to 8 token positions
without moving data, which serves speculative decoding.

The q, k and v inputs can arrive in FP8 E4M3 with one FP32 scale per row,
and the output can leave in E4M3 with a power-of-two scale per row, so the
engine can sit between FP8 projection GEMMs without a conversion pass. The
state, ``z``, the log-decay g and every operation inside the engine are the
same in every mode.

This document specifies everything that can be seen at the ports, in the
registers and in device memory. The units behind it are described in the
design notes and are not needed to verify the block.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped
     - Tested range
   * - Contexts
     - 4,096
     - 256 to 4,096
   * - Resident state pages
     - 8
     - 4 to 16
   * - Jobs in flight (job-table entries)
     - 16
     - 4 to 32
   * - Submission and completion rings
     - 4 + 4
     - fixed
   * - Profile slots
     - 8, each with 4 buffers
     - fixed
   * - Context cache
     - 64 entries
     - fixed
   * - AXI IDs and outstanding read bursts
     - 16 and 32
     - fixed
   * - Areas of a ring context
     - 3 to 10
     - fixed

The build is selected by the defines ``MEL_NUM_CTX``, ``MEL_NUM_PAGES`` and
``MEL_NUM_JOBS`` of the file lists in ``rtl/``. The CONFIG register reports
the values.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - the only clock, 333 MHz in the reference flow
   * - ``rst_n``
     - in
     - asynchronous active-low reset
   * - ``s_axil_*``
     - sub
     - AXI4-Lite subordinate, 16-bit byte address, 32-bit data, registers
   * - ``m_axi_*``
     - man
     - AXI4 manager, 64-bit address, 512-bit data, 4-bit ID
   * - ``irq[3:0]``
     - out
     - level interrupt of each completion ring

The AXI4-Lite port takes one write and one read at a time. AW and W may
arrive in either order. A write changes only the bytes that WSTRB
enables. Address bits [1:0] are ignored. The ``*prot`` inputs are
ignored. A write to a read-only or unlisted register is ignored and
answered OKAY, and a read of an unlisted address returns 0 with OKAY. The only SLVERR is a CMD_POST
write while the command queue is full.

The AXI4 manager port issues INCR bursts of 1 to 64 beats of 64 bytes
(``AxSIZE`` = 6), every burst 64-byte aligned and never crossing a 4 KiB
boundary. ``AxCACHE`` is 0011 and ``AxPROT`` is 000. Read data and write
responses are always accepted. ``m_axi_rready`` and ``m_axi_bready`` rise
with the ready outputs of the AXI4-Lite port (section Reset) and stay high
until the next reset. The engine never has a read outstanding to an address
that it has a write outstanding to, provided that software keeps the areas
apart as section Overlapping areas requires. Completion records of ring n
are written with AXI ID n, so their responses return in order. Every other
transaction uses IDs 4 to 15, and the host must not assume any order among
them. Write strobes are all ones except for completion records, which
enable exactly the 16 bytes of the record, and for output scale beats,
which enable exactly the scale words written (section Tensors).

Migration copies have the lowest rank on both channels, with a floor. At
most eight state fill and copy read bursts are outstanding at once. A copy
read that has waited while seven read bursts were issued is due. It is the
next read burst issued while fewer than eight fill and copy reads are
outstanding. While eight are outstanding, descriptor, context and
token-input reads can still be issued, and the due copy is the next fill or
copy read burst issued. A copy write that has waited while seven write
bursts were issued is due in the same way, and only completion record
writes can be issued before it.

Reset
-----

``rst_n`` is asynchronous. It is synchronized inside the block by two
flops, so the internal reset ends on the second rising edge of ``clk``
after ``rst_n`` has risen. While the internal reset is asserted every
``ready`` and ``valid`` output of the block is low and no input transfer
is accepted. The ready outputs of the AXI4-Lite port rise after the third
rising edge, so the first transfer is accepted on the fourth rising edge
of ``clk`` after ``rst_n`` rises, and never earlier. The
manager port issues nothing until the host has enabled the engine and a
ring.

Every register returns to its reset value, every ring and command queue is
emptied, the job table, the context cache, the pages and the profile slots
are cleared (every slot becomes never-committed with version 0), and the
watchdog fault is cleared.

The engine must be reset together with the memory behind its AXI manager
port, or after a quiesce: the host sets CTRL.QUIESCE, waits for
STATUS.RD_IDLE and STATUS.WR_IDLE, and only then asserts ``rst_n``. Jobs
in the table do not start new transactions while the quiesce holds, so
STATUS.IDLE is set only when the table has emptied as well. A response that arrives for a
transaction issued before the reset is not expected and must not occur.
After a watchdog fault only the joint reset is safe.

Reset does not change device memory. The context table in memory still
selects, for every head, an area whose every write returned OKAY. To
recover, the host reads each context's table entry and resubmits only the
jobs issued after the entry's last committed host tag, so no token is
applied twice. A ROLLBACK that took effect left its own host tag there.

Registers
---------

Registers are 32 bits wide at 32-bit aligned byte addresses. Access types
are RW (read and write), RO (read only), WO (write only, reads return 0)
and W1C (write 1 to clear). Reserved fields read 0 and ignore writes. A
register whose reset value is not given resets to 0.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D454C31
   * - 0x004
     - CONFIG
     - RO
     - [15:0] contexts, [23:16] pages, [31:24] jobs in flight
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE, descriptor fetch allowed and posted commands taken
       from the queue. [1] QUIESCE, no new fetch, no posted command taken
       and no new AXI transaction, while outstanding ones complete.
       Reset 0
   * - 0x00C
     - STATUS
     - RO
     - [0] IDLE, no job in the table and no AXI transaction outstanding.
       A job leaves the table once its record write has returned.
       [1] FATAL, the response watchdog fired. [2] RD_IDLE, no read
       outstanding. [3] WR_IDLE, no write outstanding
   * - 0x010
     - CTX_BASE_LO
     - RW
     - context table base [31:6], bits [5:0] read 0
   * - 0x014
     - CTX_BASE_HI
     - RW
     - context table base [63:32]
   * - 0x018
     - WATCHDOG
     - RW
     - response watchdog limit in cycles, 0 turns it off. STATUS.FATAL
       is set after WATCHDOG consecutive cycles in which transactions are
       outstanding and no read beat, write beat or write response is
       transferred. Reset 0x00100000
   * - 0x020
     - PERF_CYCLES
     - RO
     - cycles since the last clear, 32 bits, wraps
   * - 0x024
     - PERF_ARRAY_BUSY
     - RO
     - cycles in which a tile entered the array
   * - 0x028
     - PERF_R_BEATS
     - RO
     - read data beats transferred
   * - 0x02C
     - PERF_W_BEATS
     - RO
     - write data beats transferred
   * - 0x030
     - PERF_CTRL
     - WO
     - [0] write 1 to clear the four counters

CTX_BASE may be changed only while STATUS.IDLE is set and no context is
cached, which holds after reset.

PERF_CYCLES and PERF_ARRAY_BUSY count a cycle in that cycle, while
PERF_R_BEATS and PERF_W_BEATS count a beat in the cycle after its transfer.
The window of the beat counters therefore lags the other two by one cycle,
both at a clear and at a read.

Submission rings
~~~~~~~~~~~~~~~~

Ring n (0 to 3) has its registers at 0x100 + 0x20 * n.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - SQ_BASE_LO
     - RW
     - ring base [31:6], bits [5:0] read 0
   * - +0x04
     - SQ_BASE_HI
     - RW
     - ring base [63:32]
   * - +0x08
     - SQ_SIZE
     - RW
     - [3:0] log2 of the entry count, 1 to 12, other values are not
       allowed
   * - +0x0C
     - SQ_TAIL
     - RW
     - [11:0] producer index, the doorbell. Values at or above the ring
       size are not allowed
   * - +0x10
     - SQ_HEAD
     - RW
     - [11:0] index of the next descriptor to fetch. Writable only while
       SQ_CTRL.ENABLE is clear or the ring is halted. Values at or above
       the ring size are not allowed
   * - +0x14
     - SQ_WEIGHT
     - RW
     - [7:0] descriptors per arbitration round, 0 acts as 1. Reset 1
   * - +0x18
     - SQ_CTRL
     - RW
     - [0] ENABLE. [1] RESTART, write 1 to clear HALTED, taken once no
       entry of this ring is in the job table; reads 0
   * - +0x1C
     - SQ_STATUS
     - RO
     - [0] HALTED after a descriptor read error. [15:8] entries of this
       ring in the job table

Completion rings
~~~~~~~~~~~~~~~~

Ring n (0 to 3) has its registers at 0x200 + 0x20 * n. Records are 16
bytes, so a ring of 2^k entries takes 16 * 2^k bytes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - CQ_BASE_LO
     - RW
     - ring base [31:6], bits [5:0] read 0
   * - +0x04
     - CQ_BASE_HI
     - RW
     - ring base [63:32]
   * - +0x08
     - CQ_SIZE
     - RW
     - [3:0] log2 of the entry count, 1 to 12, other values are not
       allowed
   * - +0x0C
     - CQ_TAIL
     - RO
     - [11:0] index after the newest record whose write returned OKAY
   * - +0x10
     - CQ_HEAD
     - RW
     - [11:0] consumer index written by the host. Values at or above the
       ring size are not allowed
   * - +0x14
     - CQ_IRQ_COUNT
     - RW
     - [11:0] interrupt threshold in records, 0 acts as 1
   * - +0x18
     - CQ_IRQ_TIMER
     - RW
     - [23:0] cycles after which a nonempty ring interrupts anyway, 0
       turns the timer off. [31] IRQ_ENABLE
   * - +0x1C
     - CQ_STATUS
     - RW
     - [0] FAULTED after a record write error, W1C, and clearing it
       restarts the ring, whose next record is written at CQ_TAIL, the
       slot of the failed record. [31:16] records dropped while faulted,
       not counting the record whose write failed, cleared with FAULTED

``irq[n]`` is high while IRQ_ENABLE is set, CQ_TAIL differs from CQ_HEAD,
and either ``(CQ_TAIL - CQ_HEAD) mod size`` has reached the threshold or
the timer has expired. The timer counts while the ring is nonempty and
restarts whenever CQ_HEAD is written.

Context commands
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x300
     - CMD_CTX
     - RW
     - [15:0] context
   * - 0x304
     - CMD_AREA_A_LO
     - RW
     - new area A, or ring base, [31:12], bits [11:0] read 0
   * - 0x308
     - CMD_AREA_A_HI
     - RW
     - new area A [63:32]
   * - 0x30C
     - CMD_AREA_B_LO
     - RW
     - new area B, or area stride of a ring, [31:12], bits [11:0] read 0
   * - 0x310
     - CMD_AREA_B_HI
     - RW
     - new area B [63:32], 0 for a ring
   * - 0x314
     - CMD_CONFIG
     - RW
     - [5:0] head count, 1 to 32. [8] DIM128. [9] NEW_AREAS (RESET
       takes the areas above). [15:12] RING, areas of the new ring, 0
       for an A/B pair. [20:16] first head of a ROLLBACK. [27:24]
       positions of a ROLLBACK
   * - 0x318
     - CMD_TAG
     - RW
     - host tag carried into the command's record
   * - 0x31C
     - CMD_POST
     - WO
     - [3:0] opcode (section Context commands). [5:4] completion ring.
       [8] ALL, INVALIDATE of every context. The write queues the command
       assembled from the registers above; it is answered SLVERR and
       dropped when the queue is full
   * - 0x320
     - CMD_STATUS
     - RO
     - [2:0] free entries of the 4-entry command queue

Profiles
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x400
     - PROF_SLOT
     - RW
     - [2:0] slot whose staging buffer the next three registers write
   * - 0x404
     - PROF_PARAM0
     - RW
     - [0] DIM128. [3:2] feature map. [5:4] gating. [6] NORMALIZE. [7]
       ROUND_TZ, round outputs toward zero instead of to nearest even.
       [8] FP8_IN, q, k and v in E4M3. [9] FP8_OUT, o in E4M3
   * - 0x408
     - PROF_EPS
     - RW
     - epsilon, FP32
   * - 0x40C
     - PROF_TABLE_INDEX
     - RW
     - [7:0] word index 0 to 191, incremented by every PROF_TABLE_DATA
       write
   * - 0x410
     - PROF_TABLE_DATA
     - WO
     - quadratic table word ``3 * segment + coefficient``
   * - 0x414
     - PROF_COMMIT
     - WO
     - [2:0] slot to commit
   * - 0x440 + 4 * slot
     - PROF_STATUS
     - RO
     - [15:0] current version, 0 when never committed. [16] PENDING. [23:20]
       superseded commits, saturating at 15. [31:24] reference count of
       the old buffer, saturating at 255

PROF_PARAM0 and PROF_EPS read back the staging buffer of the selected slot.

Descriptors
-----------

Descriptor i of submission ring n is the 64 bytes at SQ_BASE + 64 * i. The
engine fetches descriptors from SQ_HEAD up to SQ_TAIL. All fields are
little-endian.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Byte
     - Bits
     - Field
   * - 0x00
     - [15:0]
     - context
   * - 0x00
     - [18:16]
     - profile slot
   * - 0x00
     - [31:19]
     - reserved, must be 0
   * - 0x04
     - [4:0]
     - first head h0
   * - 0x04
     - [13:8]
     - head count, 1 to 32
   * - 0x04
     - [28:16]
     - token count T, 1 to 4,096
   * - 0x04
     - [7:5], [15:14], [31:29]
     - reserved, must be 0
   * - 0x08
     - [31:0]
     - host tag
   * - 0x0C
     - [3:0]
     - opcode, 0 for a job
   * - 0x0C
     - [4]
     - EXT, the next slot of the ring is the job's extension slot
   * - 0x0C
     - [31:5]
     - reserved, must be 0
   * - 0x10
     - [63:0]
     - q base
   * - 0x18
     - [63:0]
     - k base
   * - 0x20
     - [63:0]
     - v base
   * - 0x28
     - [63:0]
     - log-decay g base
   * - 0x30
     - [63:0]
     - output o base
   * - 0x38
     - [31:0]
     - head stride in bytes
   * - 0x3C
     - [31:0]
     - token stride in bytes

The five bases must be 64-byte aligned and the two strides multiples of 64.
The g base must meet the rule even when the profile has no gating.

A descriptor with a nonzero opcode is a context command. It carries the
fields of the CMD registers, is fetched and credited like a job, and takes
its place in fetch order with the jobs of its ring. Its record goes to the
completion ring paired with its submission ring, and CMD_POST's ring field
has no part in it.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Byte
     - Bits
     - Field
   * - 0x00
     - [15:0]
     - context
   * - 0x04
     - [31:0]
     - the fields of CMD_CONFIG, in its layout
   * - 0x08
     - [31:0]
     - host tag, as CMD_TAG
   * - 0x0C
     - [3:0]
     - opcode, 1 to 7
   * - 0x0C
     - [8]
     - ALL, as in CMD_POST
   * - 0x10
     - [63:0]
     - new area A or ring base, as CMD_AREA_A
   * - 0x18
     - [63:0]
     - new area B or area stride, as CMD_AREA_B
   * - other
     -
     - reserved, must be 0, and so are the reserved fields of CMD_CONFIG
       and bits [11:0] of 0x10 and 0x18

A command descriptor with a reserved bit set completes with BAD_DESC, and
one whose opcode is 8 to 14 with BAD_CMD. Either changes nothing. Bit 4 of
byte 0x0C (EXT) is a reserved bit of a command descriptor. Opcode 15 marks
an extension slot. A slot with opcode 15 that is fetched as a descriptor of
its own completes with BAD_DESC in a command record (kind 1) and changes
nothing.

Extension slot
~~~~~~~~~~~~~~

A job whose profile holds a tensor in E4M3 needs the scale bases and the
strides of its E4M3 tensors, which do not fit in the descriptor. It sets
EXT and places an extension slot in the next slot of the same ring, index
i + 1 modulo the ring size, so the slot after the last one is slot 0. The
two slots are one job. They take one job-table entry and one completion
credit, yield one record with the ring index of the first slot, and
SQ_HEAD moves past both.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Byte
     - Bits
     - Field
   * - 0x00 to 0x0B
     -
     - reserved, must be 0
   * - 0x0C
     - [3:0]
     - opcode, must be 15
   * - 0x0C
     - [31:4]
     - reserved, must be 0
   * - 0x10
     - [63:0]
     - q scale base
   * - 0x18
     - [63:0]
     - k scale base
   * - 0x20
     - [63:0]
     - v scale base
   * - 0x28
     - [63:0]
     - o scale base
   * - 0x30
     - [31:0]
     - E4M3 head stride in bytes
   * - 0x34
     - [31:0]
     - E4M3 token stride in bytes
   * - 0x38
     - [63:0]
     - reserved, must be 0

The four scale bases must be 64-byte aligned and the two strides multiples
of 64. This holds also for the scale base of a tensor that the profile
keeps in BF16, which is otherwise not used.

The host publishes both slots with one SQ_TAIL write, so a ring that
carries pairs has at least 4 slots. The engine fetches the first slot like
any descriptor. When it admits that slot (section Admission and order) and
finds opcode 0 with EXT set, it takes the extension in one of three ways:

#. Slot i + 1 has already been fetched as a descriptor of its own. That
   fetch becomes the extension, its job-table entry and completion credit
   are returned, and it yields no record.
#. SQ_TAIL covers slot i + 1. The engine reads the slot as the extension
   and SQ_HEAD moves past it. This read takes no arbitration turn, no
   completion credit and no job-table entry, and it is issued whatever
   CTRL.ENABLE, SQ_CTRL.ENABLE or the state of the completion ring say.
   Under CTRL.QUIESCE it waits as every new AXI transaction does, so the
   quiesce still reaches RD_IDLE and WR_IDLE, and it is issued once the
   quiesce is cleared. It is not a descriptor fetch and does not move the
   round of section Admission and order.
#. SQ_TAIL does not cover slot i + 1, so the pair was published half. The
   first slot completes alone with BAD_DESC and SQ_HEAD stays past it
   alone. The second slot, once published, is fetched as a descriptor and
   completes with BAD_DESC, as every slot with opcode 15 does.

A job descriptor with EXT takes its extension whatever its other fields
hold, so SQ_HEAD stays in step with the host's pairs, and the checks of
section Validation then apply to both slots. A ring of 2 slots holds at
most one published slot, so every pair on it completes with BAD_DESC.

When the read of the extension fails, in either of the first two ways, the
pair completes with one DESC_READ record that carries the ring index of
the first slot and zeros in the fields of a failed descriptor read, and
the ring halts as for any failed descriptor read (section Errors), with
SQ_HEAD past both slots. When the read of the first slot fails, the engine
cannot see EXT. That slot gives its own DESC_READ record and halts the
ring, and the extension slot, if it was already fetched, completes with
SQ_HALTED. If it was not, a host that restarts the ring without moving
SQ_HEAD gets one BAD_DESC record for it, and its bytes are never run as a
command.

A pair whose first slot completes with SQ_HALTED does not take its
extension, which completes with SQ_HALTED in a command record when it was
fetched and otherwise stays at SQ_HEAD.

Tensors
-------

Element i of head h and token t of q, k, v and o is the BF16 value at
``base + (h - h0) * head_stride + t * token_stride + 2 * i``, for i below
the head dimension d. In vector gating g has the same layout. In scalar
gating g holds one BF16 value per head and token, packed at
``g_base + ((h - h0) * T + t) * 2``. The engine reads q, k, v and g and
writes o, a whole number of 64-byte beats per token row (2d bytes). The
host should keep the output rows of different heads and tokens apart
because the order of overlapping writes is not defined.

With FP8_IN set in the profile, q, k and v are E4M3 tensors, and with
FP8_OUT, o is. Element i of head h and token t of an E4M3 tensor is the
byte at ``base + (h - h0) * e4m3_head_stride + t * e4m3_token_stride + i``,
with the two strides of the extension slot, so a row of d bytes is one
beat at d = 64 and two at d = 128. g and every tensor that the profile
keeps in BF16 use the strides of the descriptor. A host that packs an
E4M3 tensor and a BF16 tensor densely as ``[T][H][d]`` therefore gives
each its own pair of strides.

Every row of an E4M3 tensor has a scale, the FP32 word at
``scale_base + ((h - h0) * T + t) * 4`` of that tensor, which is the layout
of scalar g. A scale per token over all heads is the case where the host
writes the same value for every head. The engine reads scales in whole
64-byte beats and may read bytes of a beat that lie outside the job's
scale words. It writes every output scale word of a job once, in beats
whose strobes enable exactly the words of the rows written, so words of
other heads or jobs in the same beat keep their values.

Completion records
------------------

Record i of completion ring n is the 16 bytes at CQ_BASE + 16 * i.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Byte
     - Bits
     - Field
   * - 0x00
     - [31:0]
     - host tag of the job, or CMD_TAG of a command
   * - 0x04
     - [7:0]
     - completion code (table in section Errors), 0 for success
   * - 0x04
     - [8]
     - NONFINITE, an output element was an infinity or a NaN
   * - 0x04
     - [9]
     - phase, 1 on the first pass through the ring and inverted on every
       wrap
   * - 0x04
     - [11:10]
     - submission ring of the descriptor (0 for a posted command)
   * - 0x04
     - [13:12]
     - kind: 0 job, 1 command, 2 fence (INVALIDATE)
   * - 0x04
     - [27:16]
     - ring index of the descriptor (0 for a posted command)
   * - 0x08
     - [15:0]
     - context, as given by the descriptor or command
   * - 0x08
     - [18:16]
     - profile slot
   * - 0x08
     - [23:19]
     - first head h0
   * - 0x08
     - [29:24]
     - head count
   * - 0x0C
     - [15:0]
     - profile version the job ran with, 0 when none was taken
   * - 0x0C
     - [28:16]
     - token count
   * - other
     -
     - reserved, written 0

A descriptor whose read failed has no fields, so its record carries the
code, phase, ring and ring index and zeros elsewhere. A job that fails an
admission check has version 0 in its record, and one that fails a start
check has the version it took. A descriptor that completes with SQ_HALTED
has version 0. A command's record carries its host tag, the context, the
code, the phase and the kind, and a command from a submission
ring also its ring and ring index, with zeros elsewhere. Every fetched
descriptor and every queued command yields exactly one record, except
while the target completion ring is faulted (section Errors). Records are
placed in the order the jobs retire, the ring index is assigned when the
record is written, and CQ_TAIL moves over a record only after its write has
returned OKAY and every earlier record of the ring has. A record at or
after CQ_TAIL is therefore never read by a host that follows CQ_TAIL. The
engine writes a record only into a slot that the host has released, so a
ring of 2^k entries holds at most 2^k - 1 unread records. A descriptor or
command is fetched only when its completion ring has a free slot that no
earlier fetch has claimed, so a full ring stalls only its own submission
ring.

Context table and state areas
-----------------------------

Context c has a 64-byte entry at CTX_BASE + 64 * c.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Byte
     - Bits
     - Field
   * - 0x00
     - [63:0]
     - area A base, or ring base (area 0 of the ring), 4 KiB aligned
   * - 0x08
     - [63:0]
     - area B base, 4 KiB aligned. In a ring, [31:0] the area stride, a
       nonzero multiple of 4 KiB, and [63:32] 0
   * - 0x10
     - [31:0]
     - select, bit h set when head h's current state is in area B. In a
       ring, the current areas of heads 0 to 7, 4 bits each, head h at
       [4h+3:4h]
   * - 0x14
     - [31:0]
     - FRESH, bit h set when no area holds a state for head h yet
   * - 0x18
     - [1:0]
     - state: 0 INVALID, 1 ACTIVE, 2 SUSPENDED, 3 FAULTED
   * - 0x18
     - [13:8]
     - head count, 1 to 32
   * - 0x18
     - [16]
     - DIM128, head dimension 128 when set, 64 when clear
   * - 0x18
     - [23:20]
     - RING, number of areas R of a ring, 3 to 10, or 0 for an A/B pair
   * - 0x18
     - [31:24]
     - code of the last fault
   * - 0x1C
     - [31:0]
     - host tag of the last committed job
   * - 0x20
     - [31:0]
     - commit count
   * - 0x24
     - [95:0]
     - in a ring, the current areas of heads 8 to 31, 4 bits each, head h
       at [4(h-8)+3:4(h-8)]
   * - 0x30
     - [127:0]
     - in a ring, the run of each head, 4 bits each, head h at [4h+3:4h]
   * - other
     -
     - reserved; the engine writes 0, and every field of a ring is 0 in
       an A/B entry

An area holds the state of head h at ``area + 65536 * h`` and its
normalizer block at ``area + 32 * 65536 + 512 * h``. The state is row-major
FP32, row i being key dimension i, so element (i, j) is at
``4 * (d * i + j)``. For d = 64 only the first 16 KiB of the head's 64 KiB
are used. ``z`` fills the first 4d bytes of the normalizer block, and the
engine neither reads nor writes the rest of the block. A FRESH head starts
from a zero state and a zero ``z``. Every area of a ring has this layout.

A job reads head h from ``area[select[h]]`` and writes it to
``area[!select[h]]``. When every write of the job has returned OKAY the
engine writes the whole table entry with the job's heads' select bits
inverted, their FRESH bits cleared, the job's host tag and the commit count
plus one. The cached copy of the entry takes the new value only when that
write returns OKAY. The engine writes the table entry whenever it changes
the entry (commit, fault, command), always as a whole 64-byte write, and
never reads an entry while a write to it is outstanding.

The table in memory and the cached entry therefore name, for every head,
only areas whose every write returned OKAY and that no later write,
finished or in flight, has touched. For a ring this holds for the current
area and every area of the head's run.

Ring contexts
~~~~~~~~~~~~~

A ring of R areas (RING = R, 3 to 10) places area s at ring base + s *
stride. Each head has a current area ``cur`` and a run ``run`` of at most
R-2. Areas ``cur-1`` to ``cur-run`` (modulo R) hold the head's states one to
``run`` token positions before the current one, so a ROLLBACK can return to
any of them. An A/B pair behaves as a ring of two areas, area A being area
0, whose ``cur`` is the select bit and whose run is always 0. Rings are set
up by RESET and MIGRATE with NEW_AREAS (section Context commands).

A job of T tokens reads head h from area ``cur`` and writes W = min(T, R-1)
areas, ``cur+1`` to ``cur+W`` (modulo R). Area ``cur+i`` receives the state
after token T-W+i, and area ``cur+W`` the state after the job, so the states
after each of the job's last W tokens are kept. Each area written receives
the head's whole state and ``z``. The order of these writes, and their order
with the job's other writes, is free.

When every write of the job has returned OKAY the engine writes the entry
with, for each head of the job, ``cur`` advanced by W, FRESH cleared, and
``run`` set as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Head before the job
     - New run
   * - FRESH
     - min(T-1, R-2)
   * - not FRESH, T <= R-2
     - min(run + T, R-2)
   * - not FRESH, T > R-2
     - R-2

The entry also takes the job's host tag and the commit count plus one, as
for an A/B pair.

A job overwrites areas of a run when a head of its range is not FRESH and
has ``run`` above R-1-W. Before such a job writes any state, the engine
writes the entry with ``run`` set to R-1-W for those heads and nothing else
changed (the write-ahead), and it issues no state or ``z`` write of the job
until that write has returned OKAY. The write-ahead is issued when the job
starts, so its round trip overlaps the state reads. When it fails the job
writes no state, completes with TABLE_WRITE and the context becomes
FAULTED. A job that fails or is aborted after a write-ahead keeps the
shortened run, in the cached entry and in memory. A write-ahead is not a
commit: a RESET or DELETE aborts a job whose write-ahead is outstanding,
and the job completes with ABORTED once the response has returned.

The host must keep ``cur`` below R and ``run`` at most R-2 in any entry it
writes, and the spans of a ring's areas apart (section Overlapping areas).
A job, a MIGRATE or a ROLLBACK of a context whose entry has RING 1, 2 or
above 10 completes with CTX_INVALID and changes nothing. RESET with
NEW_AREAS and DELETE rewrite such an entry as usual.

Overlapping areas
~~~~~~~~~~~~~~~~~

The span of an area is the part that the context's heads use: for every
head h below the head count, the 4d^2 bytes of state at
``area + 65536 * h`` and the 4d bytes of ``z`` at
``area + 32 * 65536 + 512 * h``. Software must keep the spans of a
context's A and B areas apart, and the spans of the areas of a ring, so the
stride is at least 2 MiB plus 512 bytes for each head. It must also keep
the spans of a MIGRATE's new areas apart from the areas that the MIGRATE
copies from, which are ``area[select[h]]`` of every non-FRESH head, and
for a ring the current area and the areas of its run. No completion code
reports an overlap.

When software overlaps them anyway, the engine still reads and writes only
where the rules above say. A job reads head h from ``area[select[h]]`` and
writes it to ``area[!select[h]]``, and a MIGRATE reads from
``area[select[h]]`` and writes to the new area A. The order between the
reads and the writes of one job or MIGRATE is free, so a byte that it both
reads and writes may be read with its old or its new value, and a read and
a write of that byte may be outstanding at once. Whatever the engine
computes or copies from such a byte is undefined, and a byte written twice
holds one of the values written, so the outputs and the NONFINITE flag of
such a job are undefined too. Each element of ``S`` and ``z`` that a job
writes is computed from the same element of the head's source area alone,
so it is defined unless the job both reads and writes that element or the
element already holds an undefined value. A later job that reads an
undefined element computes from whatever value it holds, so its results
that depend on it, its outputs and NONFINITE flag among them, are undefined
as well. Whether a job reads every line of its source area is not
specified. The completion code, the selects and the rest
of the table entry do not depend on the data, so they are as they would be
for separate areas. The engine neither hangs nor breaks the AXI rules of
section Ports, and other contexts are unaffected.

Profiles
--------

A profile holds the head dimension, the feature map, the gating mode, the
normalizer setting with its epsilon, the output rounding, the E4M3
settings of the inputs and the output and, for the quadratic map, a table of 64 segments of three FP32 coefficients. Each of
the 8 slots has four buffers. The host writes the slot's staging buffer
through PROF_PARAM0, PROF_EPS and the table registers, then writes the slot
number to PROF_COMMIT.

A commit makes the staging buffer the slot's pending buffer. The pending
buffer becomes current, with the version incremented, once no admitted job
holds the slot's old buffer, the one that the slot's last switch replaced.
Jobs on the current buffer do not hold a commit. The switch happens within
32 cycles of the OKAY response to the record write of the last job that
held the old buffer. The first commit of a slot
becomes current at once. Jobs admitted after that take the new current
buffer, and jobs already admitted keep the buffer they took until their
record is written, so a job runs on exactly one version, which its record
reports. A commit posted while another one of the same slot is pending
supersedes it: the superseded version never becomes current and is never
seen by a job, and the slot's superseded count increments. A commit is
never refused. Commits to different slots never wait for each other.
After a commit the slot's staging buffer holds stale contents, so the host
writes every field, and the table for the quadratic map, before each
commit. A job that names a slot that was never committed completes with
BAD_PROFILE.

Jobs
----

Admission and order
~~~~~~~~~~~~~~~~~~~

The engine fetches a descriptor only when a job-table entry and a slot of
the paired completion ring are free. Submission rings share the fetch path
by weighted round-robin. A ring is eligible when it is enabled and not
halted, holds a descriptor between SQ_HEAD and SQ_TAIL, and its completion
ring has a free slot and no fault. A round gives each ring SQ_WEIGHT
fetches (0 acts as 1). The ring served last keeps the turn while it is
eligible and has fetches left in the round, and the turn then passes to
the next eligible ring with fetches left, in ring order after it. A round
ends when no eligible ring has fetches left. The next round starts at the
ring after the one served last and takes the weights as they are at that
moment, so a weight written during a round takes effect in the next. A
ring that is not eligible keeps the rest of its fetches until the round
ends, and only then can it get fewer than its weight. After reset the
first round starts at ring 0, as if ring 3 had been served last. Only a
descriptor fetch moves the round. While no ring is eligible (every ring
empty or disabled, CTRL.ENABLE clear or CTRL.QUIESCE set) the fetches left
and the ring served last are kept, and the next fetch continues the same
round. While no job-table entry is free, one claimed descriptor waits for
an entry and nothing else is fetched, so a full job table holds the round
where it is and passes no turn to another ring. The command queue competes
with the rings and goes first when it is not empty.

Descriptor reads are issued on the AXI port in fetch order.
Entries are admitted in fetch order. Nothing of an entry is validated or
acted on until the descriptors of every older entry have arrived or failed.
Jobs and commands of one context therefore take effect in fetch order,
which is ring order for jobs on one ring. The order between rings is the
arbitration order, so a host that needs an order between two jobs of one
context places them on the same ring. Jobs of different contexts run in
parallel, and their records may be written in any order.

A job starts when every older job or command of its context has completed.
It then reads the context's fields, so every command before it is seen.
The heads of one job run in parallel, and no two jobs of one context ever
hold state at once.

Validation
~~~~~~~~~~

A job completes without touching device memory, and without changing the
context, when a check fails. The first check that fails gives the code.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Check, at admission
     - Code
     - Note
   * - the extension slot of a pair was not published (section Extension
       slot)
     - BAD_DESC (0x01)
     - the first slot completes alone
   * - a reserved descriptor field is not 0, in either slot of a pair, or
       the extension slot's opcode is not 15, or a slot with opcode 15 was
       fetched as a descriptor
     - BAD_DESC (0x01)
     -
   * - context not below the number of contexts
     - BAD_CTX (0x02)
     -
   * - head count 0, or h0 + head count above 32
     - BAD_HEADS (0x03)
     -
   * - token count 0 or above 4,096
     - BAD_TOKENS (0x04)
     -
   * - a base not 64-byte aligned, or a stride not a multiple of 64
     - BAD_ALIGN (0x05)
     - includes the scale bases and strides of an extension slot
   * - profile slot never committed
     - BAD_PROFILE (0x06)
     -
   * - EXT set while the profile buffer that the job takes has neither
       FP8_IN nor FP8_OUT, or EXT clear while it has either
     - BAD_DESC (0x01)
     - the check uses the buffer current at admission; the record has
       version 0
   * - **at start**, context state INVALID, or RING 1, 2 or above 10 in
       its entry
     - CTX_INVALID (0x08)
     -
   * - context SUSPENDED
     - CTX_SUSPENDED (0x09)
     -
   * - context FAULTED
     - CTX_FAULTED (0x0A)
     -
   * - h0 + head count above the context's head count
     - HEAD_RANGE (0x0B)
     -
   * - profile dimension differs from the context's
     - DIM_MISMATCH (0x0C)
     -

Context commands
~~~~~~~~~~~~~~~~

A command is written through the CMD registers and posted, or placed in a
submission ring as a command descriptor (section Descriptors). Either way
it takes a job-table entry in fetch order like a job, so it orders with the
jobs of its context. Posted commands wait in the command queue, which is
first in, first out. Every command yields one record of kind 1 (kind 2 for
INVALIDATE), in the ring named by CMD_POST or in the ring paired with its
submission ring. No command waits for a context to be unpinned.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Opcode
     - Effect
   * - 1 RESET
     - Aborts the older unfinished jobs of the context, then writes a fresh
       entry: state ACTIVE, head count and DIM128 from CMD_CONFIG, both
       areas (or the ring base, stride and RING) from the command when
       NEW_AREAS is set (else unchanged), every select A (every ``cur``
       and ``run`` 0), every FRESH bit set, commit count 0, host tag
       CMD_TAG
   * - 2 DELETE
     - Aborts the older unfinished jobs of the context, then writes state
       INVALID and changes nothing else
   * - 3 SUSPEND
     - Waits for the older jobs, then writes state SUSPENDED and changes
       nothing else. Later jobs complete with CTX_SUSPENDED
   * - 4 RESUME
     - Writes state ACTIVE when the state is SUSPENDED or FAULTED, and
       changes nothing else
   * - 5 MIGRATE
     - Waits for the older jobs, copies every non-FRESH head from
       ``area[select[h]]`` to the same offsets of the new area A through
       the copy buffer, and once every copy read and write has returned
       OKAY writes the entry with the new areas A and B and every select
       A. A migration takes no page. Rings are moved as described below
   * - 6 INVALIDATE
     - Waits for the older entries of the context and for any outstanding
       write of its entry, then reads the entry again from memory. With
       ALL, waits for every older entry and rereads every cached entry.
       Completes with a fence record once the reads are done
   * - 7 ROLLBACK
     - Waits for the older jobs, then moves ``cur`` of the heads from the
       first head (CMD_CONFIG[20:16]) for the head count back by n
       positions (CMD_CONFIG[27:24]), as described below. It reads,
       writes and copies no state

RESET with NEW_AREAS and MIGRATE take RING from CMD_CONFIG. With RING 0 the
context gets the areas A and B of the command. With RING 3 to 10 it gets a
ring of that many areas at the base in CMD_AREA_A and the stride in
CMD_AREA_B. A RING of 1, 2 or above 10, or a ring whose stride is 0 or
whose CMD_AREA_B_HI is not 0, makes the command complete with BAD_CMD.

MIGRATE of a context to a ring of R' areas (an A/B pair counting as R' = 2)
keeps, for each non-FRESH head, the current state and k = min(run, R'-2)
positions of its run. It copies area ``cur-i`` of the old ring to area
``-i`` (modulo R') of the new one, for i from 0 to k, and then writes the
entry with ``cur`` 0 and ``run`` k. FRESH heads get ``cur`` 0 and ``run``
0 and are not copied. Between two A/B pairs this is the copy into the new
area A described above. The order of the copies is free, and a copy error
leaves the context on its old areas, unchanged.

ROLLBACK of n positions, on an ACTIVE context whose fault bit is clear,
checks that n is 1 to 8, that the head count is at least 1, that the
first head plus the head count is at most the context's head count, and
that every head of the range is not FRESH and has ``run`` of at least n.
When all hold it writes the entry with ``cur`` - n and ``run`` - n (modulo
R) for every head of the range, its host tag, and nothing else changed.
When one fails it writes the entry with state FAULTED and fault code
ROLLBACK_RANGE and every area unchanged, and completes with
ROLLBACK_RANGE, so the jobs queued behind it complete with CTX_FAULTED
instead of running on a state that was not rolled back. If that entry
write fails, the ROLLBACK completes with TABLE_WRITE instead, as every
command whose entry write fails does. An A/B context has no run, so every
ROLLBACK of it is refused in this way. On a context that
is not ACTIVE, or whose fault bit is set, ROLLBACK completes with the code
of that state and writes nothing.

A command is checked for BAD_DESC (a descriptor from a ring), BAD_CMD and
BAD_CTX, in that order, at admission, before the state codes at its start.
A command on a context at or beyond the context count completes with
BAD_CTX. A command on a context whose state does not allow it completes
with the code of that state (CTX_INVALID, CTX_SUSPENDED or CTX_FAULTED) and
changes nothing: SUSPEND needs ACTIVE, RESUME needs SUSPENDED or FAULTED
(RESUME of an ACTIVE context gives CTX_INVALID), MIGRATE needs any state
but INVALID. DELETE of an INVALID context succeeds. RESET clears the fault
code. MIGRATE copies 4d^2 bytes of state and 4d bytes of ``z`` for every
area it keeps and keeps the FRESH bits, the host tag, the commit count,
the state and the fault code. A context whose every head is FRESH has its
entry written at once.
INVALIDATE always completes with code 0, whatever the entry read from
memory holds. RESUME keeps the fault code of the cached entry, which after a
failed table write is the code from before that write (section Errors), and
only RESET clears it. An aborted job that
has not started completes at once with ABORTED. One that has started stops
issuing passes, discards its pages without writing them back, waits for all
its outstanding reads and writes, and completes with ABORTED, so the
context keeps the selects it had. A started job that had already met an
error when it was aborted completes with ABORTED or with the code of an
error it met, and writes no FAULTED entry. The host may change a table
entry in memory only for a context that is suspended, deleted or not cached, and
then issues INVALIDATE.

RESET and DELETE abort an older ROLLBACK that has not issued its entry
write as they abort a job, and it completes with ABORTED and writes
nothing. RESET and DELETE abort an older MIGRATE of their context as they
abort a job, up to the issue of its table write, which is the commit point of the
migration. An aborted migration stops issuing copies, waits for the reads
and writes it has issued, writes nothing to the table and completes with
ABORTED before the RESET or DELETE runs. Once its table write has been
issued, a migration is no longer aborted and completes with the outcome of
that write (OK, or TABLE_WRITE with the context FAULTED) before the RESET
or DELETE reads the entry.

Errors
------

Completion codes:

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Code
     - Name
     - Meaning
   * - 0x00
     - OK
     - success
   * - 0x01 to 0x06
     - BAD_DESC to BAD_PROFILE
     - admission checks (section Validation)
   * - 0x07
     - BAD_CMD
     - unknown command opcode, a RESET head count of 0 or above 32, or a
       RING or stride that is not allowed
   * - 0x08 to 0x0C
     - CTX_INVALID to DIM_MISMATCH
     - start checks (section Validation)
   * - 0x0D
     - ROLLBACK_RANGE
     - a ROLLBACK refused, and its context FAULTED (section Context
       commands)
   * - 0x10 to 0x16
     - DESC_READ to TABLE_WRITE
     - AXI errors, below
   * - 0x18
     - ABORTED
     - aborted by RESET or DELETE
   * - 0x19
     - SQ_HALTED
     - not run because its submission ring halted

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Case
     - Code
     - Outcome
   * - descriptor read returned SLVERR or DECERR
     - DESC_READ (0x10)
     - record with the ring and ring index; the submission ring halts, and
       younger descriptors of that ring already fetched complete with
       SQ_HALTED (0x19) without running, until SQ_CTRL.RESTART. Each
       fetched slot of a pair gets its own record (section Extension slot)
   * - context table read returned an error
     - CTX_READ (0x11)
     - every admitted job of the context completes with this code, the
       cached entry is dropped and nothing is written to the table. The
       context then counts as FAULTED, so later jobs complete with
       CTX_FAULTED until RESUME or RESET
   * - state or normalizer read error
     - STATE_READ (0x12)
     - job fails, no select changes, context FAULTED
   * - copy read error of a MIGRATE
     - STATE_READ (0x12)
     - nothing is written to the table, and the context keeps its areas,
       selects, state and fault code without being FAULTED
   * - token input or row scale read error
     - INPUT_READ (0x13)
     - job fails, no select changes, context FAULTED
   * - state or normalizer write error
     - STATE_WRITE (0x14)
     - job fails, no select changes, context FAULTED
   * - copy write error of a MIGRATE
     - STATE_WRITE (0x14)
     - as for a copy read error
   * - output row or output scale write error
     - OUTPUT_WRITE (0x15)
     - job fails, no select changes, context FAULTED
   * - table entry write error
     - TABLE_WRITE (0x16)
     - the job or command fails, the cached entry is unchanged and the
       context counts as FAULTED, whatever the entry in memory holds
   * - record write error
     - none
     - the completion ring is FAULTED and its submission ring stops
       fetching; jobs holding slots in it still complete and release their
       resources, and their records are dropped and counted, until the
       host clears FAULTED
   * - WATCHDOG consecutive cycles with transactions outstanding and no
       read beat, write beat or write response transferred
     - none
     - STATUS.FATAL, every ``irq`` line rises, no new transaction is issued
       and no select changes; a joint reset is required
   * - an output element is infinite or NaN
     - none
     - NONFINITE set in the record, the job succeeds

The engine keeps one fault bit per context. It is set when a context
table read fails, when a job fails, when a ROLLBACK is refused, and when a
table entry write fails (a
failed copy of a MIGRATE leaves it as it was, because the old areas still
hold the state), and
it is cleared when the table write of a RESET, DELETE or RESUME returns
OKAY. While it is set the context counts as FAULTED even if its entry in
memory, read again after an eviction or an INVALIDATE, says otherwise, so
a failed job is never skipped silently. An engine reset clears every fault
bit, and the state of each context is then the one its entry in memory
holds.

A table entry write that returns an error changes nothing in the cached
entry. Its areas, selects, FRESH bits, state, fault code, host tag and
commit count stay as they were before the write, and only the fault bit is
set. The next whole-entry write of the context (a RESUME, for example)
writes the cached entry with that write's own change, so the fault code in
memory is still the code the entry had before the failed write. While the
fault bit is set the cached entry is written with state FAULTED, so a
MIGRATE of such a context writes FAULTED with the old fault code even when
the failed write was the first to fault it, and the entry in memory then
agrees with the fault bit after an engine reset. TABLE_WRITE
appears only in the record of the job or command whose write failed.

A table entry write that returns an error may still have reached memory,
and a later refill of the line (after an eviction or an INVALIDATE) then
reads it. A job or command with TABLE_WRITE may therefore have taken
effect. The host learns which from the host tag of the entry in memory,
read after the RESUME or RESET that clears the fault has completed OK, as
after an engine reset, and resubmits only what that tag does not cover.
After a MIGRATE with TABLE_WRITE the entry may name either the old or the
new areas until then, so the host keeps both.

Other contexts keep running through every case but the watchdog fault. A
failed job writes its context's table entry with state FAULTED and the
code, and leaves the selects unchanged. Its output tensor, the areas it
wrote and its NONFINITE flag are undefined. When a job or a MIGRATE meets
several errors, its record carries the code of one of them, and which one
is free. A read or write error counts for a job only when it hits bytes
that the job uses: 4d^2 bytes of state and 4d bytes of ``z`` per head, 2d bytes per BF16
token row, d bytes per E4M3 row, the beat that holds a scalar g and the
beat that holds a row scale. No g is read when gating is none, and
the areas of a FRESH head are never read. FAULTED clears with RESUME or RESET. A job completes only after every
read and write it issued has returned, so no late write of a failed job can
land in an area that a later job uses.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Jobs of one context on one ring
     - run and complete in ring order, except that a job that fails an
       admission check (codes 0x01 to 0x06) or is aborted before it starts
       completes at once and may complete ahead of older jobs
   * - Jobs of one context on different rings
     - run in fetch order, which the host does not control
   * - Jobs of different contexts
     - free order; records in completion order
   * - A command and the jobs of its context
     - in fetch order; RESET and DELETE abort the older unfinished jobs
   * - Two commits to one slot while the old buffer is held
     - the later supersedes the earlier
   * - A commit and a job admitted in the same cycle
     - the job takes the buffer that was current before the commit
   * - Staging writes while a commit is pending
     - go to the new staging buffer; the pending one is unchanged
   * - A doorbell written twice
     - the last value counts
   * - CMD_POST with a full queue
     - SLVERR, the command is dropped
   * - A posted command and a command or job of its context in a
       submission ring
     - in fetch order, which the host controls only by posting after the
       records of the context's earlier entries have arrived
   * - A ROLLBACK behind a job of its context
     - waits for the job's record; after a failed job the context is
       FAULTED and the ROLLBACK completes with CTX_FAULTED and writes
       nothing
   * - A ROLLBACK and an INVALIDATE or MIGRATE of its context
     - in fetch order; a ROLLBACK after a MIGRATE acts on the run that
       the MIGRATE kept, and a MIGRATE after a ROLLBACK copies the state
       the ROLLBACK selected
   * - A RESET or DELETE behind a ROLLBACK
     - aborts it unless its entry write has been issued
   * - Output rows of different heads or jobs at one address
     - free order
   * - Output scale words of two heads or two jobs in one 64-byte beat
     - written as separate writes whose strobes do not overlap, in free
       order, so every word ends with its own value
   * - The first slot of a pair and the SQ_TAIL write that publishes its
       extension
     - the pair runs when the write has taken effect by the time the
       engine admits the first slot, and otherwise both slots complete
       with BAD_DESC; the host publishes both slots with one write
   * - A pair whose extension slot is slot 0 after the wrap
     - one job, as any pair
   * - A quiesce between the two slots of a pair
     - the extension read waits with every other transaction, the quiesce
       reaches RD_IDLE and WR_IDLE, and the pair runs once the quiesce is
       cleared
   * - CTRL.ENABLE or SQ_CTRL.ENABLE cleared between the two slots of a
       pair
     - the extension is still read, and the pair runs and completes
   * - A ring whose next slot is the extension of a first slot that the
       engine has admitted
     - the ring is not eligible for the round until the extension is
       read; before the admission the slot may be fetched as a descriptor,
       and it is then taken over
   * - An SQ_HEAD write while the first slot of a pair is in the job
       table
     - not allowed, because the extension read may move SQ_HEAD after the
       write; the host writes SQ_HEAD only while SQ_STATUS shows no entry
       of the ring
   * - A profile commit that changes FP8_IN or FP8_OUT while jobs hold
       the old buffer
     - those jobs run with the old setting and report the old version; a
       job admitted after the commit is checked against the new setting
   * - Areas shared by two contexts
     - not allowed; the result is undefined
   * - Overlapping A and B areas of a context, or a MIGRATE's new area A
       over the areas it copies from
     - not allowed; what is read and written is given in section
       Overlapping areas
   * - Host write of a table entry while the context is cached
     - not allowed; use SUSPEND, write, INVALIDATE
   * - Interrupt and CQ_HEAD write in the same cycle
     - the level follows the new head from the next cycle

Arithmetic
==========

Every result of the engine is defined bit for bit by this section, and the
reference model follows the same steps. Values are IEEE 754 binary32 (FP32)
or bfloat16 (BF16) bit patterns.

FP32 operations
---------------

The engine has three FP32 operations: multiply ``mul(a, b)``, add
``add(a, b)`` and fused multiply-add ``fma(a, b, c)``, which computes
``a * b + c`` with a single rounding. All three follow IEEE 754 round to
nearest, ties to even, with these exceptions:

* A subnormal input is read as a zero of the same sign.
* The exact result is rounded to 24 significant bits with an unbounded
  exponent range. A rounded magnitude of at least 2^128 gives an infinity
  of the result's sign. A rounded magnitude below 2^-126 gives a zero with
  the sign of the exact result, so no subnormal is ever produced.
* Every NaN result is the canonical NaN ``0x7FC00000``. A NaN input gives
  the canonical NaN, and so does an invalid operation (``0 * inf``, or the
  sum of infinities of opposite sign, including the final addition of
  ``fma``).

Exact zeros keep the IEEE 754 signs: ``add(x, -x)`` is +0, ``add(-0, -0)``
is -0, the sign of a zero product is the exclusive or of the operand signs,
and ``fma`` adds its exact product to ``c`` under the same rule. Note that
``add(x, -0)`` returns ``x`` for every ``x`` that is not a NaN. The
intermediate product of ``fma`` is exact and is never flushed.

BF16 conversion
---------------

A BF16 input ``h`` is widened to the FP32 pattern ``h << 16``. A subnormal
BF16 value therefore becomes a subnormal FP32 pattern, which every FP32
operation then reads as zero. A NaN input becomes the canonical NaN.

An FP32 output is narrowed to BF16 under the profile's rounding mode:

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Result
   * - 0
     - Round to nearest, ties to even
     - the upper 16 bits after adding ``0x7FFF + bit 16`` to the pattern;
       a carry into the exponent is kept, so the largest finite values
       round to infinity
   * - 1
     - Round toward zero
     - the upper 16 bits

A NaN always gives ``0x7FC0``. Infinities and zeros keep their sign.

E4M3 conversion
---------------

E4M3 is the OCP 8-bit format E4M3FN: a sign bit, four exponent bits with
bias 7 and three fraction bits. Exponent field 0 holds the subnormals,
multiples of 2^-9 below 2^-6. The largest finite magnitude is 448
(``0x7E``), there are no infinities, and the two patterns with every
exponent and fraction bit set (``0x7F`` and ``0xFF``) are NaN.

An E4M3 input element ``b`` of a row whose scale is ``c`` becomes
``x = mul(widen8(b), c)``. ``widen8`` gives the FP32 pattern of the exact
value of ``b``, which is always a normal FP32 value or a zero of the same
sign, and the canonical NaN for a NaN pattern. The FP32 rules then apply
as everywhere, so a zero or subnormal scale gives zeros, a NaN scale gives
NaNs and an infinite scale gives infinities, or NaN for a zero element. For
q and k the feature map takes ``x`` as it takes a widened BF16 value, and v
is ``x``.

With FP8_OUT the output row ``o_0 .. o_(d-1)`` of section Output is
converted as a whole:

#. ``m`` is the largest magnitude among the finite ``o_j``, and 0 when no
   ``o_j`` is finite and nonzero.
#. The row exponent ``s`` is the smallest integer for which
   ``m * 2^-s <= 448``, clamped to -126..127, and 0 when ``m`` is 0. With
   ``m = 1.f * 2^e`` this is ``e - 8`` when ``1.f <= 1.75`` and ``e - 7``
   otherwise.
#. Every finite ``o_j`` gives ``o_j * 2^-s``, which is exact, rounded to
   E4M3 in the profile's rounding mode, to nearest with ties to even or
   toward zero. Below 2^-6 the result is a subnormal, a magnitude that
   rounds below 2^-9 gives a zero with the sign of ``o_j``, and zeros keep
   their sign. No finite result exceeds 448.
#. A NaN ``o_j`` gives ``0x7F`` and an infinite one ``0x7F`` with its sign
   (``0xFF`` for -inf), and the record's NONFINITE flag is set as in BF16
   mode.
#. The scale word of the row is the FP32 value ``2^s``, the pattern
   ``(s + 127) << 23``.

The host reads element j of the row as the E4M3 value times the scale.

Feature maps
------------

The feature map ``phi`` is applied to each element of q and k after
widening. v is never mapped.

.. list-table::
   :header-rows: 1

   * - Code
     - Map
     - Definition
   * - 0
     - identity
     - ``x``
   * - 1
     - ReLU
     - ``x`` if ``x > 0``, otherwise +0 (a NaN gives the canonical NaN)
   * - 2
     - ELU+1
     - ``add(x, 1.0)`` if ``x > 0``, otherwise ``exp(x)``
   * - 3
     - quadratic
     - ``fma(fma(c2, t, c1), t, c0)`` over 64 segments

The comparison ``x > 0`` is taken on the value of the pattern, so a
positive subnormal passes ReLU unchanged and is read as zero later.

For the quadratic map the segment is ``s = floor(4x + 32)`` taken on the
exact value of the pattern ``x`` (so a negative subnormal falls in segment
31) and clamped to 0..63, so the segments are 0.25 wide and cover -8 to 8.
Then ``t = add(x, 8 - s/4)``, where the constant ``8 - s/4`` is exact and is
+0 for segment 32, and ``c0``, ``c1``,
``c2`` are the FP32 coefficients at words ``3s``, ``3s + 1`` and ``3s + 2``
of the profile's table. A NaN input gives the canonical NaN; infinities
take the end segments and follow the FP32 rules.

Exponential
-----------

The decay ``a = exp(g)`` and the negative half of ELU+1 use one function
``exp(x)`` on an FP32 input, computed as ``2^y`` with ``y = mul(x, L)`` and
``L = 0x3FB8AA3B`` (log2 e):

#. A NaN ``y`` gives the canonical NaN. ``y >= 128`` gives +inf.
   ``y < -150`` gives +0.
#. ``n`` is ``y`` rounded to the nearest integer, halves away from zero,
   and ``f = y - n``, which is exact and lies in [-0.5, 0.5].
#. ``i`` is ``64 f`` rounded to the nearest integer, halves away from zero,
   in -32..32, and ``t = f - i/64``, which is exact and lies in
   [-1/128, 1/128].
#. ``p = fma(fma(E2[i], t, E1[i]), t, E0[i])``.
#. The result is ``p * 2^n``, formed by adding ``n`` to the exponent of
   ``p``. A biased exponent of 0 or less gives +0, and one of 255 or more
   gives +inf.

The table has 65 rows, ``i`` from -32 to 32, each the FP32 value nearest to
(ties to even) ``E0[i] = 2^(i/64)``, ``E1[i] = ln 2 * 2^(i/64)`` and
``E2[i] = (ln 2)^2 / 2 * 2^(i/64)``, computed in binary64 and rounded once.
``E0[0]`` is exactly 1.0, so ``exp(0)`` and ``exp(-0)`` are exactly 1.0, and
``exp(-inf)`` is exactly +0.

Decay
-----

The profile's gating mode gives the decay vector ``a`` of a token:

.. list-table::
   :header-rows: 1

   * - Code
     - Gating
     - Decay
   * - 0
     - none
     - ``a_i = 1.0`` (g is not read)
   * - 1
     - scalar
     - ``a_i = exp(widen(g))`` for every i, one g per head and token
   * - 2
     - vector
     - ``a_i = exp(widen(g_i))``, one g per key dimension

State update and readout
------------------------

A pass applies one token to one head. For every state element ``(i, j)``,
with ``i`` the key dimension (row) and ``j`` the value dimension (column):

.. code-block:: text

   kv_ij = mul(k_i, v_j)
   s_ij  = fma(a_i, s_ij, kv_ij)
   p_ij  = mul(q_i, s_ij)

where ``k`` and ``q`` are already mapped and ``s_ij`` on the right is the
state before the token. The state is held as tiles of 16 by 16 elements.
Tile ``(r, c)`` holds rows ``16r`` to ``16r + 15`` and columns ``16c`` to
``16c + 15``, and a pass visits the ``C = d/16`` row tiles in increasing
order, each with its ``C`` column tiles in increasing order.

The readout partial of column ``j`` in row tile ``r`` is a balanced tree
over the 16 rows of the tile, with ``x_m = p_(16r+m),j``:

.. code-block:: text

   level 1: y_m = add(x_2m, x_2m+1)       m = 0..7
   level 2: y_m = add(y_2m, y_2m+1)       m = 0..3
   level 3: y_m = add(y_2m, y_2m+1)       m = 0..1
   level 4: P_r,j = add(y_0, y_1)

The row-tile partials are then summed in row-tile order:
``R_j = P_0,j``, then ``R_j = add(R_j, P_r,j)`` for ``r = 1 .. C-1``.

Normalizer
----------

The normalizer is updated on every token, whatever the normalizer setting:
``z_i = fma(a_i, z_i, k_i)``. The denominator is formed from the updated
``z`` in the same shape as a readout column: ``u_i = mul(q_i, z_i)``, a
balanced tree over each group of 16 (``U_r`` for rows ``16r`` to
``16r + 15``), the group sums added in order (``D = U_0``, then
``D = add(D, U_r)``), and finally ``D = add(D, eps)`` with the profile's
epsilon.

A denominator below epsilon is replaced by epsilon: when ``D`` is not a NaN
and ``D < eps``, ``D = eps``. The comparison is on the values of the
patterns, with -0 equal to +0. This covers negative and zero sums, which can
occur with the identity map. A NaN ``D`` stays NaN.

Reciprocal
----------

The reciprocal ``r = 1/D`` starts from a table seed and takes two Newton
steps:

#. A NaN gives the canonical NaN, a zero or subnormal gives an infinity of
   its sign and
   an infinity gives a zero of its sign, and steps 2 to 4 are skipped.
#. With ``D = (-1)^s * 2^(e - 127) * 1.m``, the seed is
   ``y = (-1)^s * 2^(126 - e) * 1.T[m >> 16]``, whose biased exponent is
   ``253 - e``. ``T`` has 128
   rows, and row ``k`` holds the 23-bit fraction of the FP32 value nearest
   to ``2 / (1 + (k + 0.5)/128)``, which lies in [1, 2). A seed exponent
   ``253 - e`` of 0 or less gives a seed of zero with sign ``s``.
#. ``h = fma(-D, y, 1.0)`` and ``y = fma(y, h, y)``.
#. Step 3 again, and ``r = y``.

Output
------

With normalization on, ``o_j = mul(R_j, r)``, otherwise ``o_j = R_j``. The
output element is ``o_j`` narrowed to BF16 in the profile's rounding mode,
or, with FP8_OUT, the E4M3 element of section E4M3 conversion.
A completion record's non-finite flag is set when any output element of
the job, before narrowing, is an infinity or a NaN.
