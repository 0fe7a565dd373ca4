Sarria-NPU interface specification
==================================

Sarria-NPU is seen by the host through an APB4 register block and by memory
through one AXI4 master. The host builds a ring of job descriptors in memory,
points the engine at it and writes the ring tail. The engine fetches each
descriptor, runs the job, writes its results and a status block, and advances
the ring head. Everything here is what a testbench or driver can observe at
the ports. Arithmetic follows the INT-C16 integer contract v1.1, section
"Representation and exact arithmetic", at every shape inside the limits below.

Ports
-----

All ports are synchronous to ``clk``. There is one clock domain and one reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Engine, APB and AXI clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, must be all ones (a write with a strobe clear is ignored with
       PSLVERR, at every address)
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - Low during reset, otherwise every access completes in its first access cycle
   * - ``pslverr``
     - out
     - 1
     - See the register map
   * - ``m_axi_ar*``
     - out/in
     - see below
     - Read address channel: ``arid`` (4, always 0), ``araddr`` (32), ``arlen`` (8),
       ``arsize`` (3, always 4), ``arburst`` (2, always INCR), ``arcache`` (4, 0011),
       ``arprot`` (3, 000), ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     - see below
     - Read data channel: ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast``,
       ``rvalid``, ``rready``
   * - ``m_axi_aw*``
     - out/in
     - see below
     - Write address channel, same fields as AR (``awid`` always 0)
   * - ``m_axi_w*``
     - out/in
     - see below
     - Write data channel: ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - see below
     - Write response channel: ``bid`` (4), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``irq``
     - out
     - 1
     - Level interrupt, high in every cycle in which ``IRQ_STATUS & IRQ_ENABLE``
       is not zero

AXI4 behaviour
~~~~~~~~~~~~~~

Every burst is INCR with full 16-byte beats, at most 16 beats long, and never
crosses a 4 KiB boundary. Read and write addresses are 16-byte aligned. One
read ID and one write ID are used, so read data returns in request order. At
most 16 read bursts are outstanding. The first W beat of a burst comes in a
cycle after its AW handshake. All strobes are set except on token writes,
which set only the two bytes of each token. ``rid`` and ``bid`` are not checked.
A response of SLVERR or DECERR on any beat or write response is a fault
(see Faults below).

During reset ``arvalid``, ``awvalid``, ``wvalid``, ``rready`` and ``bready`` are
low. The memory subsystem must be reset together with the engine, because the
engine does not wait for responses to bursts issued before a reset.

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses, and bits that no
field below names read zero. Reads of unmapped addresses return zero with
PSLVERR. Writes with all strobes set to read-only registers and to
unmapped addresses are ignored without error. A completion with code OK whose
status write failed sets both ``DONE`` and ``ERROR``.

The engine serves two rings. Ring 0 uses the registers of release 1.0 at
0x008 to 0x01C. Ring 1 has the same registers 0x80 higher, at 0x088 to 0x09C,
with the same fields, access rules and reset values. Each rule of this
specification that names ``ENABLE``, ``ABORT``, ``BUSY``, ``PENDING`` or a
``RING_`` register applies to each ring with its own registers, and
``IRQ_STATUS`` and the error log carry a bit for each ring. How the two rings
share the engine is given in Two sessions.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534E5055
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010002
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Ring 0. bit 0 ``ENABLE``; bit 1 ``ABORT`` (write 1, reads 0); bit 2
       ``CNT_CLEAR`` (write 1, reads 0); bit 3 ``LAYER_SWITCH``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - Ring 0. bit 0 ``BUSY`` (a slot has been taken and the head has not yet
       advanced past it); bit 1 ``PENDING`` (head differs from tail)
   * - 0x010
     - ``RING_BASE``
     - RW
     - 0
     - bits 31:6 ring base address, bits 5:0 read as zero
   * - 0x014
     - ``RING_SIZE``
     - RW
     - 0
     - bits 15:0 number of 64-byte slots
   * - 0x018
     - ``RING_TAIL``
     - RW
     - 0
     - bits 15:0 doorbell, the slot after the last one posted
   * - 0x01C
     - ``RING_HEAD``
     - RO
     - 0
     - bits 15:0 the next slot the engine will take
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``DONE`` (a job of ring 0 ended with code OK); bit 1 ``ERROR`` (a
       job of ring 0 ended with any other code, or a ring 0 access failed);
       bits 2 ``DONE1`` and 3 ``ERROR1``, the same for ring 1
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 3:0 enable the matching ``IRQ_STATUS`` bits onto ``irq``
   * - 0x028
     - ``ERR_CODE``
     - RO, bit 31 W1C
     - 0
     - bits 7:0 completion code of the first error; bit 8 ``RING_ERR`` (the
       descriptor fetch or status write failed); bit 9 ``RING`` (the ring of
       the first error); bit 31 ``VALID``. Writing 1 to
       bit 31 clears the whole log (``ERR_CODE``, ``ERR_DETAIL`` and ``ERR_SLOT``
       read zero) so the next error is recorded
   * - 0x02C
     - ``ERR_DETAIL``
     - RO
     - 0
     - Detail word of the first error (see Completion codes). After a failed
       status write it is the ``DETAIL`` the block would have carried
   * - 0x030
     - ``ERR_SLOT``
     - RO
     - 0
     - bits 15:0 slot of the first error in its ring
   * - 0x040, 0x044
     - ``CNT_CYCLES``
     - RO
     - 0
     - Cycles in which ``STATUS.BUSY`` or ``STATUS1.BUSY`` is 1, low and high
       words of a 48-bit count
   * - 0x048, 0x04C
     - ``CNT_BITLINEAR``
     - RO
     - 0
     - Cycles with at least one matmul open in the ternary array
   * - 0x050, 0x054
     - ``CNT_BUSY``
     - RO
     - 0
     - Cycles in which the array multiplies a loaded tile by a valid row slice
   * - 0x058, 0x05C
     - ``CNT_RD_BYTES``
     - RO
     - 0
     - Bytes of read data accepted (16 per beat)
   * - 0x060, 0x064
     - ``CNT_WR_BYTES``
     - RO
     - 0
     - Bytes of write data issued (16 per beat)
   * - 0x088
     - ``CTRL1``
     - RW
     - 0
     - Ring 1. bit 0 ``ENABLE``; bit 1 ``ABORT`` (write 1, reads 0); bit 3
       ``LAYER_SWITCH``. Bit 2 is ignored and reads 0
   * - 0x08C
     - ``STATUS1``
     - RO
     - 0
     - Ring 1. bit 0 ``BUSY``; bit 1 ``PENDING``
   * - 0x090
     - ``RING1_BASE``
     - RW
     - 0
     - Ring 1 base, bits 31:6, bits 5:0 read as zero
   * - 0x094
     - ``RING1_SIZE``
     - RW
     - 0
     - bits 15:0 number of 64-byte slots of ring 1
   * - 0x098
     - ``RING1_TAIL``
     - RW
     - 0
     - bits 15:0 doorbell of ring 1
   * - 0x09C
     - ``RING1_HEAD``
     - RO
     - 0
     - bits 15:0 the next slot of ring 1 the engine will take

Register access rules
~~~~~~~~~~~~~~~~~~~~~

- ``RING_BASE`` and ``RING_SIZE`` can be written only while ``ENABLE`` is 0 and
  ``BUSY`` is 0. A write at any other time is ignored and returns PSLVERR. A
  write that is accepted also sets ``RING_HEAD`` and ``RING_TAIL`` to zero.
- A ``RING_TAIL`` write whose bits 15:0 are not below ``RING_SIZE`` is ignored
  and returns PSLVERR. Bits 31:16 of the written value are ignored. The doorbell can be written at any time, including while a
  job runs. The engine compares head and tail again after every job.
- The engine takes slot ``RING_HEAD`` when ``ENABLE`` is 1, ``BUSY`` is 0 and
  ``RING_HEAD`` differs from ``RING_TAIL``. It checks in every cycle with
  ``BUSY`` at 0 except the first one after a job, on the register values of
  that cycle, and ``BUSY`` reads 1 from the next cycle. After a job it sets
  ``RING_HEAD`` to ``(RING_HEAD + 1) mod RING_SIZE``.
- Clearing ``ENABLE`` while a job runs lets that job finish. No further
  descriptor is fetched until ``ENABLE`` is set again.
- ``ABORT`` while a job runs ends it with code ABORTED and clears ``ENABLE``.
  ``ABORT`` while idle only clears ``ENABLE``. The cycle in which a slot is
  taken and the cycles after a job's status write count as given in Where
  requests meet. When the ``ABORT`` write has its access cycle in cycle t,
  ``BUSY`` reads 0 from cycle t + 2,000 at the latest, with the status block
  written and the completion taken as below. This bound holds for a memory
  that returns the first beat of each read burst and each write response
  within 150 cycles of the request, sends the other beats of a burst back to
  back and holds neither ``awready`` nor ``wready`` low.

Completion
~~~~~~~~~~

A job's completion takes effect at the end of its last ``BUSY`` cycle. In the
next cycle ``BUSY`` reads 0, ``RING_HEAD`` has advanced, the job's
``IRQ_STATUS`` bits are set and, if the log was empty, ``ERR_CODE``,
``ERR_DETAIL`` and ``ERR_SLOT`` hold the job's error. All of them change on
the same clock edge. ``irq`` is decoded from ``IRQ_STATUS`` and
``IRQ_ENABLE`` without a register, so it rises in that same cycle when the
bit is enabled, and a write to either register in access cycle t changes
``irq`` from cycle t + 1.

A write-1-to-clear of ``IRQ_STATUS`` or a clear of the error log whose access
cycle is the job's last ``BUSY`` cycle, the cycle before ``irq`` rises, leaves
the new bit set and the new error in the log. The same write one cycle later
clears them.

Counters
~~~~~~~~

Each counter is 48 bits wide and wraps to zero after 2^48 - 1. The low word
holds bits 31:0, the high word holds bits 47:32 in its bits 15:0, and bits
31:16 of the high word read zero. The counters run from reset or
``CNT_CLEAR`` and are meant to be read while the engine is idle, because a
read of the low word does not freeze the high word. ``CNT_CYCLES``,
``CNT_BITLINEAR`` and ``CNT_BUSY`` add the events of a cycle at the end of that
cycle, and the byte counters add an R or W beat at the end of the cycle after
its handshake. A ``CNT_CLEAR`` write zeroes every counter at the end of its
access cycle, and whatever a counter would have added at that edge is lost.
Note that the same write sets ``ENABLE`` from bit 0, so a host that clears
the counters while the ring runs must write bit 0 as 1.

``CNT_CYCLES`` counts the cycles in which a read of ``STATUS`` or
``STATUS1`` would return ``BUSY`` at 1, a cycle in which both would count
once. The other counters count engine events, whichever session causes them.
While ring 1 stays idle every counter therefore keeps its 1.0 meaning. Of the
cycle figures below, ``BUSY`` from t + 2, the last ``BUSY`` cycle and the two
idle cycles between jobs hold for each ring at any time, and the descriptor
read in cycle t + 5 holds for ring 0 while ring 1 is idle. When ``ENABLE`` is
1 and ``BUSY`` is 0, a doorbell written in
access cycle t gives ``BUSY`` from cycle t + 2, and the descriptor read raises
``arvalid`` in cycle t + 5. The last ``BUSY`` cycle is the second after the
handshake of the status write response when that response is OKAY, and the
fourth when it is SLVERR or DECERR. For example, a job started by a doorbell
in cycle 25 whose status write gets OKAY in cycle 111,544 adds 111,520. Two
jobs in a row leave two cycles with ``BUSY`` at 0 between them.

``CNT_BUSY`` does not depend on memory timing. The array holds one weight tile
of 64 output rows by 32 inputs at a time. Each matrix is cut into panels of 64
output rows, the last one clipped to the rows that exist, except that gate and
up share each panel with 32 rows of each. Every window row that an invocation
runs meets every tile of every layer once, and each meeting counts one cycle. One row through one layer therefore counts

``4 ceil(D/64) H + ceil(F/32) H + ceil(D/64) ceil(F/32)``

cycles, for Q, K, V and O, then gate and up, then down. An invocation runs
every row of its window, scoring rows whose logits an earlier window wrote
included. With ``KV_EN`` set, a generation step with ``k > 0`` and ``n <= C``
runs its last row alone. A job that ends with OK adds the count of every row
of every invocation, a job that ends with BAD_DESCRIPTOR adds zero, and a job
that ends with another code adds at most the count of the invocations it
started. At the reference shape (L = 5, H = 4, F = 336) one row through one
layer counts 32 + 44 + 22 = 98 cycles, so a scoring job with one window of 19
rows adds 9,310. In a batched job every row of both sequences' invocations
counts, so a step in which both sequences decode adds twice the count of one
row.

``CNT_BITLINEAR`` counts the cycles in which at least one matmul is open in
the array. A matmul is one matrix, or the gate and up pair, applied to a
block of window rows, with blocks that the microarchitecture chooses. It opens
in the cycle after the array takes it and stays open through the cycle in
which its last output beat leaves the array for the epilogue. It therefore
includes any wait for the first weight tile, but not the epilogue stages after
the array. The array takes the next matmul while the previous one drains, and
a cycle in which both are open counts once. These cycles cannot be seen at
the ports. Every cycle that ``CNT_BUSY`` counts is also counted by
``CNT_BITLINEAR``, and every cycle that ``CNT_BITLINEAR`` counts is also
counted by ``CNT_CYCLES``.

Job ring
--------

The ring is ``RING_SIZE`` slots of 64 bytes at ``RING_BASE``. Slot ``i`` is at
``RING_BASE + 64 i``. The host fills slots, then writes ``RING_TAIL``. Bytes
0 to 47 of a slot are the descriptor and are only read by the engine. Bytes 48
to 63 are the status block, written by the engine when the job ends.

Descriptor
~~~~~~~~~~

All fields are little endian.

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``MODE``
     - 0 greedy generation, 1 sampled generation, 2 scoring, 3 batched
       greedy generation, 4 batched sampled generation
   * - 0
     - 8
     - ``KV_EN``
     - Use the K/V cache for cached decode. Ignored in scoring
   * - 4
     - 7:0
     - ``L``
     - Layers
   * - 4
     - 15:8
     - ``H``
     - Heads, D = 32 H
   * - 4
     - 31:16
     - ``F``
     - FFN width
   * - 8
     - 15:0
     - ``V``
     - Vocabulary size
   * - 8
     - 31:16
     - ``C``
     - Context in tokens
   * - 12
     - 15:0
     - ``P_ROPE``
     - Rows of the cos and sin tables
   * - 16
     - 15:0
     - ``P``
     - Prompt length (generation) or sequence length (scoring)
   * - 16
     - 31:16
     - ``N``
     - Tokens to generate (generation only)
   * - 20
     - 31:0
     - ``IMAGE``
     - Model image address
   * - 24
     - 31:0
     - ``TOKENS``
     - Token sequence address
   * - 28
     - 31:0
     - ``LOGITS``
     - Logits address
   * - 32
     - 31:0
     - ``KV``
     - K/V cache address
   * - 36
     - 31:0
     - ``RAND``
     - Random word address (sampled generation)
   * - 40
     - 31:4
     - ``SAVE``
     - Save area address, bits 3:0 ignored. Read only for a job taken while
       its ring's ``LAYER_SWITCH`` is 1 (see Two sessions)
   * - 44
     - 31:0
     - ``SEQ1``
     - Address of the sequence block of a batched job (modes 3 and 4).
       Ignored in modes 0 to 2

Unused bits of every field are ignored. In a batched job the descriptor's
``P``, ``N``, ``TOKENS``, ``LOGITS``, ``KV`` and ``RAND`` belong to sequence
0, and the sequence block gives the same fields for sequence 1.

Sequence block
~~~~~~~~~~~~~~

A batched job carries two sequences of one model and one shape. Sequence 1 is
described by a 32-byte block at ``SEQ1``, little endian like the descriptor.

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - ``P``
     - Prompt length of sequence 1
   * - 0
     - 31:16
     - ``N``
     - Tokens to generate for sequence 1
   * - 4
     - 31:0
     - ``TOKENS``
     - Token sequence address of sequence 1
   * - 8
     - 31:0
     - ``LOGITS``
     - Logits address of sequence 1
   * - 12
     - 31:0
     - ``KV``
     - K/V cache address of sequence 1
   * - 16
     - 31:0
     - ``RAND``
     - Random word address of sequence 1 (batched sampled generation)
   * - 20
     -
     - reserved
     - Ignored

The engine reads the block as part of the fetch, in one read of two beats
(two reads of one beat when the block crosses a 4 KiB boundary) right after
the descriptor read, when ``MODE`` is 3 or 4 and ``SEQ1`` is
16-byte aligned. It is read once per job, so later changes to it have no
effect on the job. No other mode reads byte 44 or the block.

Descriptor checks
~~~~~~~~~~~~~~~~~

A descriptor that breaks any rule below ends with BAD_DESCRIPTOR and a detail
of zero. No other AXI traffic than the descriptor read and the status write
takes place for it.

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - ``MODE``
     - 0 to 4
   * - ``L``
     - 1 to 12
   * - ``H``
     - 1 to 16, and not above the build's head capacity
   * - ``F``
     - 16 to 1376, a multiple of 16, not above the build's FFN capacity
   * - ``V``
     - 64 to 8192, a multiple of 4
   * - ``C``
     - 2 to 256, even, not above the build's context capacity. In modes 3
       and 4 also not above half of that capacity
   * - ``P_ROPE``
     - C to 256, not above the build's table capacity
   * - ``P``, ``N``
     - Generation: P at least 1, N at least 1, P + N at most 65535.
       Scoring: P from 2 to 65535, N ignored. In modes 3 and 4 the same
       generation rule holds for the ``P`` and ``N`` of the sequence block
   * - addresses
     - ``IMAGE``, ``TOKENS``, ``LOGITS``, ``KV`` and ``RAND`` 16-byte aligned.
       In modes 3 and 4 also ``SEQ1`` and the block's ``TOKENS``, ``LOGITS``,
       ``KV`` and ``RAND``

The build capacities are parameters of ``sn_top``: 256, 16, 1376 and 256 in the
full build, and 32, 4, 336 and 32 in the cut build used for layout. A batched
job therefore takes C up to 128 in the full build and up to 16 in the cut
build.

A batched job whose ``SEQ1`` is not 16-byte aligned ends with BAD_DESCRIPTOR
without a read of the block. Otherwise the block is read before the checks
are decided, so a batched job that fails a check has two reads, the
descriptor and the block, before its status write.

Status block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Field
     - Meaning
   * - 48
     - ``CODE``
     - Completion code in bits 7:0. In a batched job, the source of the
       fault in bits 9:8 (see Faults of a batched job). Other bits zero
   * - 52
     - ``GENERATED``
     - Tokens written to the sequence (generation), zero for scoring. In a
       batched job sequence 0's count in bits 15:0 and sequence 1's in bits
       31:16
   * - 56
     - ``SCORED``
     - Logit rows written (scoring), zero for generation
   * - 60
     - ``DETAIL``
     - See Completion codes

The status block is written as one 16-byte beat, after every data write of the
job has received its write response. A host that reads a nonzero ``CODE`` also
reads every logit and token of the job.

Completion codes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - ``DETAIL``
   * - 1
     - OK
     - Normal end
     - 0
   * - 2
     - BAD_DESCRIPTOR
     - A descriptor check failed
     - 0
   * - 3
     - BAD_TOKEN
     - A token read from the sequence is not below V
     - Lowest index in the sequence among such tokens read
   * - 4
     - BAD_TRIT
     - A fetched weight byte holds code 3
     - Layer in bits 27:24, matrix in 18:16 (q 0, k 1, v 2, o 3, gate 4, up 5,
       down 6), output row in 15:0
   * - 5
     - AXI_SLVERR
     - SLVERR on a read beat or write response
     - Byte address of the burst
   * - 6
     - AXI_DECERR
     - DECERR on a read beat or write response
     - Byte address of the burst
   * - 7
     - ABORTED
     - ``ABORT`` was written
     - 0

On every code but OK, ``IRQ_STATUS.ERROR`` is set and the error log records the
code if it is empty. Tokens and logits written before the fault stay in memory.

``GENERATED`` and ``SCORED`` follow the write responses. ``GENERATED`` is the
number of the job's tokens, counted from the first, whose write received an
OKAY response. ``SCORED`` is the number of logit rows, counted from the first,
all of whose write bursts received OKAY responses. A token or row after the
first one that failed or was never issued is not counted, even if a later write
succeeded, so every token and row that the status block counts is in memory.
For example, a scoring job whose third row gets SLVERR on one of its bursts
reports ``SCORED`` = 2, whether or not the fourth row was written.

Ring access errors
~~~~~~~~~~~~~~~~~~

When the descriptor read itself, or the read of a batched job's sequence
block, returns SLVERR or DECERR on any of its beats, the engine drops the rest
of the read and writes a status block with the matching code and the slot
address as detail. It records the code with
``RING_ERR`` set in the error log (if the log is empty), raises
``IRQ_STATUS.ERROR``, advances the head and goes on with the next slot. When
the status write returns an error, the code the block would have carried is
recorded in ``ERR_CODE`` with ``RING_ERR`` set (if the log is empty),
``IRQ_STATUS.ERROR`` is raised and the head advances as usual. The ring never
halts on its own, so a host sleeping on ``irq`` always wakes, and a
job is never run twice.

Model image
-----------

The model image is the blob layout of the INT-C16 integer contract v1.1
(section "Artifact and block layout") generalized to the descriptor's shape.
Sections follow each other without padding, in this order. All offsets are in
bytes from ``IMAGE``. D = 32 H.

.. list-table::
   :header-rows: 1

   * - Section
     - Offset
     - Size in bytes
     - Content
   * - magic
     - 0
     - 8
     - Not read by the engine
   * - trits
     - ``O_T = 8``
     - L (4 D² + 3 D F) / 4
     - Ternary codes, four per byte, lowest bit pair first: 0 is 0, 1 is +1,
       2 is -1, 3 is invalid
   * - alpha
     - ``O_A = O_T + L (4 D² + 3 D F) / 4``
     - 28 L
     - ``alpha[L][7]``, uint32 holding unsigned Q18 in bits 17:0
   * - embedding
     - ``O_E = O_A + 28 L``
     - V D
     - ``E8[V][D]``, int8 in [-127, 127]
   * - embedding scale
     - ``O_G = O_E + V D``
     - 4 V
     - ``g[V]``, uint32 holding unsigned Q24 in bits 17:0
   * - norm weights
     - ``O_N = O_G + 4 V``
     - 2 D (2 L + 1)
     - ``norm[2L+1][D]``, int16 Q14
   * - cos
     - ``O_C = O_N + 2 D (2 L + 1)``
     - 64 P_ROPE
     - ``cos[P_ROPE][16]``, int32 holding signed Q15 in bits 16:0
   * - sin
     - ``O_S = O_C + 64 P_ROPE``
     - 64 P_ROPE
     - ``sin[P_ROPE][16]``, same representation
   * - EXP
     - ``O_X = O_S + 64 P_ROPE``
     - 4100
     - ``EXP[1025]``, uint32 holding unsigned 17-bit values, at most 65,536,
       and ``EXP[0]`` at least 1
   * - SIGMOID
     - ``O_Y = O_X + 4100``
     - 4100
     - ``SIGMOID[1025]``, same representation, at most 65,536

Other values give unspecified results.

Within each layer the matrices follow in the order q, k, v, o, gate, up, down.
Each matrix is stored ``[out][in]`` row major, with shapes D x D for q, k, v
and o, F x D for gate and up, and D x F for down. The trit offsets inside a
layer are 0, D², 2 D², 3 D², 4 D², 4 D² + F D and 4 D² + 2 F D, and each layer
holds 4 D² + 3 D F trits. Layer ``l`` uses ``alpha[l][m]`` for matrix ``m``,
``norm[2l]`` before attention and ``norm[2l+1]`` before the FFN. The final norm
is ``norm[2L]``. Every section starts on a 4-byte boundary, and the reference
shape gives exactly the contract's 283,804-byte layout. Bits of a container
above the field width are ignored. The engine reads only the trits of rows that
exist, so the image may end at the last byte of SIGMOID even at the edge of
mapped memory.

Tables that the contract defines offline are supplied by the image. The test
images of this project build EXP and SIGMOID from the contract's definitions,
and cos and sin from ``RNE(32768 cos(p θ_i))`` and ``RNE(32768 sin(p θ_i))``
with ``θ_i = 10000^(-i/16)``, each evaluated to 40 significant digits. The
engine does not depend on these choices.

Token, logit and random word formats
------------------------------------

.. list-table::
   :header-rows: 1

   * - Buffer
     - Format
     - Layout
   * - ``TOKENS``
     - uint16 token IDs
     - Token ``i`` at ``TOKENS + 2 i``. Generation reads the last min(P, C)
       prompt tokens and writes generated token ``k`` at index ``P + k``.
       Scoring reads the input tokens of each window as it runs it, so token
       P-1, which is only a target, is never read
   * - ``LOGITS``
     - int32 signed Q12
     - One row of V logits per entry. Generation step ``k`` writes the last row
       of its window at ``LOGITS + 4 k V``. Scoring writes the row that predicts
       token ``t`` (t from 1 to P-1) at ``LOGITS + 4 (t - 1) V``
   * - ``RAND``
     - uint32
     - Random word for sampled step ``k`` at ``RAND + 4 k``
   * - ``KV``
     - records
     - Layer ``l``, window position ``p`` at ``KV + (l C + p) S`` with
       ``S = 2 D + 8 H`` rounded up to a multiple of 16. A record holds the K
       codes (D bytes), the V codes (D bytes), the K maxima and the V maxima
       (H uint32 each), in that order

In a batched job each sequence uses its own ``TOKENS``, ``LOGITS``, ``KV``
and ``RAND`` with these layouts, and its own ``P`` and step count.

Only the token writes use partial strobes. A token at an odd index shares its
4-byte word with the token before it, and that neighbour is never written.

Jobs
----

Greedy generation
~~~~~~~~~~~~~~~~~

Step ``k`` (from 0) of a generation job has ``n = P + k`` tokens in the
sequence and runs one invocation on the window of the last ``T = min(n, C)``
tokens, at local positions 0 to T-1. It writes the logits of row T-1, chooses
the token with the largest logit (the lowest ID among equal logits), writes
that token at index ``n`` and appends it to the window. The job ends after N
tokens or after writing EOS (token 2), whichever comes first. ``GENERATED`` is
the number of tokens written.

Sampled generation
~~~~~~~~~~~~~~~~~~

Sampled generation follows the contract's section "Selection": top 40 by logit
descending and ID ascending, weights from ``delta = R(5 (max - logit), 4)`` and
``j = R(delta, 64)``, EXP[j] or zero past 1024, and the first sorted token
whose running weight sum is strictly greater than ``floor(u total / 2^32)``,
with ``u`` the random word of the step.

Scoring
~~~~~~~

Scoring follows the contract's window rule. With ``end = 0`` and ``N = P - 1``,
each window is ``new_end = min(N, end + (C if end = 0 else C/2))``,
``start = max(0, new_end - C)``, input tokens ``start`` to ``new_end - 1``, and
the rows from ``end - start`` to the last are written. ``SCORED`` counts the
rows written, as the status block section defines.

Batched generation
~~~~~~~~~~~~~~~~~~

Modes 3 and 4 run two sequences, 0 and 1, of one model and one shape as one
job, greedy (3) or sampled (4). They share the weight and embedding stream, so
a step of two sequences costs little more than a step of one. Each sequence
gets exactly the logits and tokens it would get in a job of mode 0 or 1 with
its own ``P``, ``N``, buffers and the descriptor's shape and ``KV_EN``. Its
step ``k`` has ``n = P + k`` tokens, runs its window of the last
``T = min(n, C)`` tokens (or, with ``KV_EN``, a cached decode of its last row
when ``k > 0`` and ``n <= C``), writes its logits row at ``LOGITS + 4 k V``
and its token at index ``n``, and in mode 4 uses its own random word at
``RAND + 4 k``.

The steps of the two sequences run in lockstep. Step ``k`` of each live
sequence runs together with step ``k`` of the other, so one sequence can
decode from its cache while the other prefills a slid window. A sequence that
writes EOS or its ``N``-th token stops, and the other goes on alone. The job
ends when both have stopped, with one status block whose ``GENERATED`` holds
both counts. For example, with ``P`` of 5 and 40 and ``N`` of 3 and 10,
sequence 0 stops after step 2 and steps 3 to 9 run sequence 1 alone.

Within a step, sequence 0's window tokens are read before sequence 1's, its
random word is read first and its token is written first. Both sequences'
logits rows of a step are written while the head streams the embedding, and
the order of their writes is free.

K/V cache
~~~~~~~~~

With ``KV_EN`` set, a generation step whose window only grew by one token
(``k > 0`` and ``n <= C``) may reuse the K/V records written by earlier steps of
the same job. The result is bit-identical to recomputing the window, so the
cache changes only time and traffic. The cache never outlives a job.

In a batched job each sequence has its own cache at its own ``KV`` with the
layout above, and a sequence's records depend only on that sequence.

Within a job each line of the K/V buffer is written at most once, and only
with its final record. Every write issued counts, whatever its response.
Records are written only by steps whose window starts at token 0, so a
written line holds the record of its layer and position. Which of these lines
are written is free. A job that ends with
BAD_TOKEN writes no record. After BAD_TRIT in a matrix of layer l, no record
of a later layer is written, nor of layer l itself when the faulting matrix is
K or V. Records of earlier layers that were still queued inside the engine at
the fault may be written or dropped.

Two sessions
------------

Each ring feeds one session, and the engine interleaves the jobs of the two
rings at boundaries. One session holds the units at a time. The other is
parked at a boundary, waits with a job that has passed its descriptor checks
but has not started, or has no job. A host that never enables ring 1 and writes
zero to the register bits that release 1.0 left unused (``CTRL`` bit 3 and
``IRQ_ENABLE`` bits 3:2) sees release 1.0 exactly, VERSION aside.

Boundaries and turns
~~~~~~~~~~~~~~~~~~~~

A job has a boundary at the end of every step of a generation job (after its
token write has received its response) and at the end of every scoring window
(after the window's logit rows have received their responses). A job that
was taken while its ring's ``LAYER_SWITCH`` was 1 also has a boundary before
each of layers 1 to L-1 of every invocation and before the final norm that
starts the head rows. ``LAYER_SWITCH`` is sampled once for each job, in the
cycle its slot is taken, so writing it while a job runs acts from that
ring's next job. The start of a job and its end are boundaries of its own
kind: the engine hands the units to the other session when a job ends, and a
job starts only when the units are free or at a boundary of the other
session.

At every boundary of the running job the engine looks at the other ring. If
that ring has a job waiting, parked or checked and not yet started, the
engine switches to it. Otherwise the running job goes on. While both rings
have work the turns therefore alternate, and a waiting job waits for at most
one turn of the other session plus one switch. A turn is what lies between
two boundaries: one step or window of a job with layer switching off, and
layer 0 with the embedding, one later layer, or the head rows with the token
or logits writes of a job with layer switching on. Jobs of one ring still
run one after the other in ring order.

The decision at a boundary is taken after the last operation before it and
before any traffic of the next layer, weight prefetch included. A job whose
descriptor checks complete after that point waits for the next boundary.
When both rings have a job ready to start and the units are free in the same
cycle, ring 0 starts first.

Ring traffic (descriptor reads and status writes) of either ring may go out
at any time, also during the other session's turn. All other traffic of a
job (tokens, random words, tables, weights, embedding rows, logits, K/V
records, save and restore) goes out only during its own turns, and at any
time only one session has such traffic outstanding. A job whose descriptor
fails its checks ends without a turn.

Switch
~~~~~~

A switch starts at a boundary of the outgoing session, when every read it
issued has returned and every write it issued has received its response. At
the ports the switch is seen as follows.

1. At a layer boundary the outgoing session's live X rows are written to its
   save area: every window row of a prefill, or row T-1 alone of a cached
   decode. Row ``r`` is written at ``SAVE + 80 H r`` as 5 H full beats, and
   the engine waits for every write response. Nothing is written at the end
   of a step or window. A batched job saves the live rows of both sequences,
   with row ``r`` of sequence ``s`` at ``SAVE + 80 H (s C + r)``.
2. The job tables of the incoming session (alpha, cos, sin, EXP and SIGMOID)
   are read again when the tables on chip belong to another model. Two jobs
   share tables when ``IMAGE``, L, H, F, V and P_ROPE are equal. A job that
   has not yet started reads its tables when it starts, as in 1.0.
3. When the incoming job was parked at a layer boundary, its X rows are read
   back from its save area, and it goes on from where it stopped.

The save area holds C rows of 80 H bytes (C x 80 H bytes, at most 327,680 at
C = 256 and H = 16) from ``SAVE`` with bits 3:0 cleared. A batched job's save
area holds 2C rows (also at most 327,680 bytes, because its C is at most 128),
and a switch at a layer boundary saves and restores the live rows of both
sequences. Its content is
private to the engine and has no defined format. A job without layer
switching never reads or writes it, so a 1.0 driver that leaves byte 40 at
zero or junk on ring 0 is safe beside a ring 1 that switches by layer.

Each job's logits, tokens, K/V records, ``GENERATED``, ``SCORED``, code and
status block are exactly those of the same job run alone, whatever the other
ring does, unless the buffers of the two sessions overlap.

Faults and ABORT with two sessions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fault of a session's data traffic (BAD_TOKEN, BAD_TRIT, SLVERR or DECERR)
ends that session's job alone, with the drain and status block of 1.0. An
error on a save write belongs to the outgoing session and one on a table or
restore read to the incoming session. The other session keeps its place and
its save area, and it gets the units next if it has a job waiting. Errors on a
ring's descriptor read or status write act on that ring alone, as in Ring
access errors.

``ABORT`` of a ring ends that ring's job wherever it is. A running job ends as
in 1.0. A parked job, or one that has passed its checks and not yet started,
has no traffic outstanding, so it ends at once with ABORTED and its status
write goes out among the other session's traffic. ``GENERATED`` and ``SCORED``
then count what the job wrote in its earlier turns. The bound of the register
access rules, ``BUSY`` at 0 within 2,000 cycles of the ``ABORT`` access,
holds for each ring, also while the other session runs and when both rings
are aborted together.

Arithmetic
----------

Every value the engine computes follows the operator table of the INT-C16
integer contract v1.1 (section "Representation and exact arithmetic"), with R
the contract's signed round-to-nearest-even division and S its 20-bit
saturation. The contract sizes its accumulators for the reference shape, so
the engine derives every width again at the maximum shape. The widths below
hold at every shape the descriptor checks accept.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound at the maximum shape
     - Width
   * - BitLinear dot of the down matrix
     - 1376 x 127 = 174,752
     - s19
   * - ``a m alpha`` before the BitLinear division
     - below 2^54.4
     - s56
   * - Sum of squares ``ΣX²`` of one row
     - 512 x 2^38 = 2^47
     - u48
   * - RMS sum ``u``
     - 2^46 + 4295
     - u47
   * - Root ``r``
     - at most 2^23
     - u24
   * - Norm output ``Y``
     - 185,385 in magnitude
     - s20 (S never clamps)
   * - Attention score sum ``t``
     - 2^43
     - s45
   * - Softmax denominator ``b``
     - 256 x 65536 = 2^24
     - u25
   * - Softmax numerator
     - 2^43
     - s44
   * - Tied-head dot
     - 512 x 127² = 8,258,048
     - s24
   * - Token ID in the argmax and the top-40 list
     - 8191
     - u13

RMSNorm
~~~~~~~

The contract writes the RMS sum as ``u = 2 ΣX² + 4295`` for its reference
width D = 128, where the 2 is 256/D and 4295 is 2^32 x 10^-6. The engine
scales the sum by the width of the job:

``u = R(256 ΣX², D) + 4295 = R(8 ΣX², H) + 4295``

``r = floor(sqrt(u))``, by the contract's restoring root of 24 iterations

``Y[i] = S(R(4 X[i] w[i], r))``

At D = 128 this is exactly the contract's ``2 ΣX² + 4295``. R applies to the
scaled sum alone and 4295 is added after it. The division is exact wherever H
divides ``8 ΣX²``, and a tie can occur only at H = 16 with ``ΣX²`` odd. The
rule covers every norm of a job: the one before attention, the one before the
FFN and the final norm before the head.

The general form is this block's reading of the contract, which writes only
the D = 128 case. It is the reading under which the contract's 47-bit ``u`` and
24-iteration root stay valid at every width, because ``u`` stays below 2^47,
and it gives a constant row the same output at every D. A literal 2 at D = 512
would halve the output of a constant row and take ``u`` to 2^48 + 4295.

.. list-table::
   :header-rows: 1

   * - Row
     - H
     - ``u``
     - ``r``
   * - X = (6, 1, 1, 0, ...)
     - 5
     - R(304, 5) + 4295 = 4356
     - 66
   * - X = (11, 0, ...)
     - 16
     - R(968, 16) + 4295 = 4355
     - 65
   * - all zero
     - any
     - 4295
     - 65
   * - X = 4096 in every element
     - any
     - 2^32 + 4295
     - 65,536

The first two rows fix where R and 4295 sit. A floor in place of R would give
4355 and ``r`` = 65 in the first, and rounding after adding 4295 would give 4356
in the second. A constant row of 4096 with ``w`` = 16384 gives ``Y`` = 4096 at
every D.

The contract bounds the norm output by 131,072 because ``r`` is at least every
``|X[i]|``. That holds up to H = 8 only. At H = 16 the largest output is
185,385, reached by X = (5137, 0, ...) and ``|w|`` = 32768, where ``r`` = 3632.
S still never clamps it.

Faults
------

On a fault (BAD_TOKEN, BAD_TRIT, AXI_SLVERR, AXI_DECERR) or an abort, the engine
stops issuing work, lets every read burst already issued finish, completes
every write burst already issued on the AW channel, and only then writes the
status block and raises the interrupt. A write still queued inside the engine
at that point may be issued or dropped. It counts only if it was issued and
answered OKAY. A write issued after the fault that the status block does not
count may hold any value. Nothing of the job is written after its status
block. The next descriptor is then taken as usual and runs correctly. The error log keeps
the first error until the host clears it.

Faults of a batched job
~~~~~~~~~~~~~~~~~~~~~~~

A fault in either sequence ends the whole batched job with one completion, as
above. Bits 9:8 of the status block's ``CODE`` word say where it came from:

.. list-table::
   :header-rows: 1

   * - Source
     - Value
     - Faults
   * - Shared
     - 0
     - SLVERR or DECERR on traffic that serves both sequences (weights,
       tables, norm weights, the head's embedding stream and scales, save and
       restore), BAD_TRIT, ABORTED, BAD_DESCRIPTOR, errors on the fetch and on
       the status write
   * - Sequence 0
     - 1
     - BAD_TOKEN in sequence 0's tokens, SLVERR or DECERR on sequence 0's
       tokens, random words, logits, K/V records, or the embedding row and
       scale of one of its tokens
   * - Sequence 1
     - 2
     - The same for sequence 1

``DETAIL`` is as for a single sequence: the lowest bad index in the named
sequence for BAD_TOKEN and the burst address for a bus error. When several
faults occur, the status reports the first one that the engine sees, and
which of two faults in one cycle it reports is free. The ``GENERATED`` halves count
each sequence's tokens as the status block section defines, and the error log
records the code in ``ERR_CODE`` without the source.

Reset
-----

``rst_n`` resets the whole engine in one cycle. While it is low, ``pready``,
``rready`` and ``bready`` are low, because they are gated by ``rst_n`` itself.
The AXI valid outputs come from flops, so they are low from the first clock
edge that samples ``rst_n`` low until the engine leaves reset. After reset
every register holds its reset value, so the ring is disabled and empty. An APB
access in the first cycle after reset completes normally. No result depends on
scratchpad or table contents from before a job wrote them.

Where requests meet
-------------------

The rules in this section belong to the specification and bind every
implementation, whatever its internal order of events. Every APB write takes
effect at the end of its access cycle, and the engine acts in each cycle on
the register values of that cycle. Most of the outcomes below follow from
those two rules and from the Completion and Counters sections. Where a rule
leaves the order free, a driver must not depend on it and a test must accept
every outcome the rule lists.

Registers while a job runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Doorbell written while a job runs
     - Accepted. The engine compares head and tail again when the job ends
   * - Doorbell written back while a job runs, to a slot between the head and
       the old tail
     - The slots from the new tail up to the old tail are withdrawn and never
       taken. The running job is not affected
   * - Doorbell written while a job runs, to the value of ``RING_HEAD``
     - Accepted. Because the head advances when the job ends, this posts
       every slot of the ring but the one of the running job, RING_SIZE - 1
       in all. For example, with slot 0 running in a ring of 3, a tail of 0
       runs slots 1 and 2 next
   * - Doorbell not below ``RING_SIZE`` while a job runs
     - Ignored, PSLVERR
   * - ``RING_BASE`` or ``RING_SIZE`` written while enabled or busy
     - Ignored, PSLVERR, also after ``ENABLE`` has been cleared while a job
       still runs
   * - Write to a read-only register while a job runs
     - Ignored without error
   * - ``ENABLE`` cleared while a job runs
     - The job runs to its end and no further slot is taken until ``ENABLE``
       is set again. Cleared and set again, the ring goes on
   * - ``CNT_CLEAR`` while a job runs
     - Every counter restarts from zero at the end of the access cycle and
       counts on. What the counters would have added at that edge is lost.
       ``ENABLE`` takes bit 0 of the same write
   * - Counter read while it counts
     - The read returns the count as it stood at the start of its access
       cycle, without the events of that cycle. The two words are read
       separately, so the high word may already hold a carry that the low
       word read earlier did not
   * - ``STATUS`` or ``RING_HEAD`` read in the cycle a job completes or a
       slot is taken
     - The value of the access cycle. ``BUSY``, ``PENDING``, ``RING_HEAD``
       and ``IRQ_STATUS`` all change on the same edge
   * - Any register read
     - No read has a side effect. A value stays until the engine or a write
       changes it
   * - Write with a strobe clear
     - Ignored with PSLVERR. No register changes, and an ``ABORT`` in it has
       no effect

Writes against the engine's own updates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``IRQ_STATUS`` write-1-to-clear in the last ``BUSY`` cycle of the job
       that sets the bit
     - The new bit stays set. The same write one cycle later clears it
   * - ``IRQ_STATUS`` write that clears one bit in the cycle the engine sets
       the other
     - The written bit is cleared and the other is set. A write clears only
       the bits written as 1
   * - Clear of the error log in the last ``BUSY`` cycle of a job that fails
     - The new error is recorded. The same write one cycle later empties the
       log
   * - Error while the log is full
     - The log keeps the first error. ``IRQ_STATUS.ERROR`` is set as usual
   * - ``IRQ_ENABLE`` written in the cycle a job completes
     - ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` in every cycle, with each
       register taking its new value from the cycle after its own edge
   * - Two errors in one job
     - The first detected sets the code and the detail. Later ones are
       ignored. A failed status write after a job error records the job's own
       code with ``RING_ERR`` set

ABORT
~~~~~

``ABORT`` acts on the job that is running or being taken in its access
cycle. A job is being taken in the cycle in which ``BUSY`` reads 0 and the
engine finds ``ENABLE`` at 1 and head and tail apart, so a job taken in the
access cycle of an ``ABORT`` ends with ABORTED within the bound of the
register access rules. Once a job's status write has been issued on AW, its
outcome is fixed. A write is issued in the first cycle in which its
``AWVALID`` is high.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``ABORT`` while idle
     - ``ENABLE`` cleared, nothing else. ``LAYER_SWITCH`` takes bit 3 of the
       same write, as in any ``CTRL`` or ``CTRL1`` write
   * - ``ABORT`` and ``ENABLE`` in one write
     - ``ABORT`` wins and ``ENABLE`` reads 0
   * - ``ABORT`` while ``ENABLE`` is 0 and a job runs
     - The job ends with ABORTED
   * - ``ABORT`` while slots are pending
     - The running job ends with ABORTED and the head advances past it. The
       pending slots wait for ``ENABLE``
   * - ``ABORT`` while the descriptor is read
     - The rest of the descriptor read is dropped and the descriptor is not
       checked. The status block in the slot holds ABORTED with ``GENERATED``,
       ``SCORED`` and ``DETAIL`` zero, ``RING_ERR`` stays clear, and the head
       advances as after any job
   * - ``ABORT`` after a slot is taken and before its descriptor request
     - As while the descriptor is read. Whether the descriptor request still
       goes out is free
   * - ``ABORT`` again while an aborted job drains
     - No further effect. The job ends once, with ABORTED
   * - ``ABORT`` that meets the job's own end, from the issue of its last
       data write to the issue of its status write, or a fault found in the
       access cycle of the ``ABORT``
     - The order is free. The status block holds either ABORTED or the job's
       own code, and ``IRQ_STATUS`` and the error log agree with the status
       block
   * - ``ABORT`` after the job's status write has been issued on AW, up to
       and including its last ``BUSY`` cycle
     - The job keeps the code of its status block. ``ENABLE`` is cleared, so
       the next slot is not taken
   * - ``ABORT`` in the first cycle after a job
     - ``ENABLE`` cleared, and the next slot is not taken
   * - ``ABORT`` in the cycle the engine takes the next slot, the second
       cycle after a job
     - The job taken ends with ABORTED and the head advances past it

Memory shared between requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Jobs take effect one at a time in ring order. Every write of a job,
including its status block, has received its response before the next
descriptor is read, so a job sees memory as the jobs before it left it.
Within a job the engine reads the descriptor once, at the start. It reads
a byte that the same job wrote only after the write of that byte has
received its response, so the result does not depend on the order in which
the memory serves reads and writes. This covers the K/V records and any read
of a generated token. A job reads nothing but its descriptor, sequence
block, image, token buffer (indices 0 to P + N - 1), random words (0 to
N - 1), K/V buffer and save area, each rounded out to whole 16-byte beats.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two jobs of the ring write the same bytes (logits, tokens or K/V
       records)
     - The later job's values remain
   * - A job reads bytes that an earlier job wrote, for example a prompt that
       holds the whole sequence of the job before
     - The job reads them as the earlier job wrote them
   * - K/V record read back by the job that wrote it
     - Read only after its write has received its response
   * - A job whose written bytes (logit rows, tokens from index P, K/V
       records, status block) overlap bytes it reads (descriptor, image,
       prompt tokens, random words) or each other
     - Not allowed. The values written, the code, ``GENERATED`` and ``SCORED``
       are not specified. The job still ends with one status block in its
       slot, writes nothing outside its buffers and its status block, and the
       next job runs as usual
   * - Host or another master writing a buffer of the running job
     - Not allowed, with the same outcome as an overlap

Two rings
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Doorbells of both rings written in back-to-back accesses while the
       engine is idle
     - Both descriptors are read, in either order, and either job may start
       first. The other job gets the units at the first boundary of the job
       that started
   * - Both rings' first jobs ready to start in one cycle
     - Ring 0's job starts first, and ring 1's job gets the units at ring 0's
       first boundary
   * - A job of one ring becomes ready while the other session is within a
       turn
     - It waits for that session's next boundary. A job whose descriptor read
       returned its last beat 200 cycles or more before a boundary gets that
       boundary. For a later one, whether it gets that boundary or the next
       is free
   * - ``ABORT`` of a parked job, or of a job that has passed its checks and
       not yet started
     - The job ends with ABORTED and one status write. The running session
       goes on undisturbed
   * - ``ABORT`` of the outgoing session during a switch, before its save
       writes have all received their responses
     - The outgoing job ends with ABORTED after its writes drain. The incoming
       job then gets the units as if the outgoing job had ended at the
       boundary
   * - ``ABORT`` of the incoming session during a switch, before its tables
       and X rows are back
     - The incoming job ends with ABORTED. If the outgoing job's save writes
       are done it stays parked and gets the units next, otherwise it goes
       on from its boundary. Its results are unchanged
   * - ``ABORT`` of both rings in two back-to-back writes
     - Both jobs end with ABORTED, each within the bound
   * - A fault of the running session while the other ring's descriptor read
       or status write is outstanding
     - The other ring's transfer completes normally and is never dropped by
       the drain. The faulting job's status write waits for the drain as in
       1.0
   * - Both rings complete in one cycle
     - Both heads advance and both rings' ``IRQ_STATUS`` bits are set on the
       same edge. If both jobs failed and the log was empty, the log records
       ring 0's error
   * - An error of either ring while the log holds an error of the other
     - The log keeps the first error. Each ring's ``ERROR`` bit is set as
       usual
   * - ``LAYER_SWITCH`` written while a job of its ring runs
     - The running job keeps the value sampled when it was taken
   * - The two sessions' buffers overlap (tokens, logits, K/V records or save
       areas of one with any buffer of the other)
     - The data in the overlap is not specified. Every job still completes with
       one status block in its slot, writes nothing outside the buffers of the
       two jobs and their status blocks, and the next jobs run as usual
   * - A job reads bytes that a job of the other ring writes
     - The bytes read are not specified unless the writing job completed
       before the reading job's slot was taken

Batched jobs
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Both sequences with the same prompt
     - Each sequence gets the results of its own job run alone, so the two
       give the same logits and tokens in greedy generation
   * - The two sequences' token or logits buffers overlap, or their K/V
       buffers overlap
     - The data in the overlap is not specified. The job still ends with one
       status block, writes nothing outside the buffers of its two sequences
       and its status block, and the next job runs as usual
   * - Both sequences end in one step
     - The job ends after that step's token writes have received their
       responses. ``GENERATED`` holds both counts
   * - A sequence writes EOS in its first step
     - It stops with a count of 1, and the other sequence goes on alone
   * - A sequence's window slides while the other decodes from its cache
     - Each sequence follows its own window and cache rules. The step runs a
       full prefill of one and a cached decode of the other
   * - ``ABORT`` during the fetch, the table load, a prefill, a cached decode
       step, the head or the token writes
     - The job ends with ABORTED, source 0, with ``BUSY`` at 0 within 2,000
       cycles of the ``ABORT`` access. The ``GENERATED`` halves count the
       tokens that were written
   * - A bad token in both prompts
     - The job ends with BAD_TOKEN for sequence 0, whose window is read
       first
   * - A batched job on one ring beside a job on the other
     - The jobs are interleaved as any two sessions (Two sessions). Each
       job's results are those of the job run alone
   * - The sequence block overlaps the descriptor, the ring or a buffer that
       the job writes
     - The block is read once, at the fetch, so the job uses the values it
       read there

Reset
~~~~~

The block has one clock and one reset, and there is no soft reset.
``ABORT`` stops a job and ``CNT_CLEAR`` clears the counters, but neither
resets anything else.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``rst_n`` during traffic
     - Everything returns to its reset state. Bursts in flight are dropped,
       so the memory model must be reset as well
   * - APB access held inside reset or with its setup phase before it
     - Completes in the first cycle after reset and acts on the reset
       registers, so the APB requester must be reset together with the
       engine
   * - APB access in the first cycle after reset
     - Completes normally
   * - ``rst_n`` while an aborted job drains or its status write is in flight
     - The same as any reset. No completion is taken
