Sarria-NPU microarchitecture
============================

Sarria-NPU runs one job at a time on one clock. A sequencer (``sn_cmd``) walks
the ring and issues operations to the units, one operation interface per unit.
Weights stream from memory through a loader into a 64x32 ternary array, whose
sums drain through a fixed epilogue into the scratchpad. Norms, A8 passes and
attention run on a vector path that reads and writes the scratchpad eight
values per cycle. The tied head streams embedding rows and writes logits. The
interface seen by software is in the interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``sn_csr``
     - APB4 registers, ring registers, interrupt, error log, counters
   * - ``sn_cmd``
     - Ring walks, descriptor checks, job, window and layer loops, completions, abort, turns of the two sessions
   * - ``sn_dma``
     - AXI4 master, read and write clients, realignment, 4 KiB splits, response errors
   * - ``sn_wld``
     - Panel fetch, trit unpacking and code 3 check, panel buffers, tile stream, table loader
   * - ``sn_tmx``
     - Ternary array, accumulators, drain into the epilogue
   * - ``sn_rnd``
     - Epilogue scale and K/V quantize stages, vector divider
   * - ``sn_rope``
     - Epilogue rotation of Q and K
   * - ``sn_ffn``
     - Epilogue sink: SiLU and product into the F store, residual into X, Q into the A buffer
   * - ``sn_nrm``
     - RMSNorm and A8 passes
   * - ``sn_att``
     - Scores, softmax weights, weighted V sum
   * - ``sn_head``
     - Embedding, tied head, argmax, top-40 and sampling
   * - ``sn_spm``
     - Scratchpad regions and their ports, K/V spill and fill

Every unit boundary is a SystemVerilog interface in ``rtl/if`` with one modport
per side. Streams use valid and ready. The exceptions are responses to read
requests (DMA data, scratchpad reads), which have no ready, because a client
only asks for what it can take. ``sn_job_if`` carries the job's shape and
section addresses, which ``sn_cmd`` computes once per job, and a ``flush``
pulse that returns every unit to idle after a fault or an abort.

Operations
----------

``sn_cmd`` issues one operation at a time to each unit on an ``sn_op_if``.
An operation is taken when ``valid`` and ``ready`` are both high and ends with
a one-cycle ``done``. No unit's ``ready`` depends on the operation offered in
the same cycle. Whether ``sn_wld`` can take an operation depends on its kind,
so it registers the kind and takes the operation at the earliest in the cycle
after it was first offered. A unit may raise ``fault`` with a completion code and a
detail word. ``sn_cmd`` never issues an operation before the operations whose
results it reads are done. The fields of ``op_t`` that each kind uses are
listed below. Slots are indices into the block buffers, starting at ``slot``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Unit
     - Fields
     - Action
   * - ``OP_TBL_JOB``
     - wld
     - none
     - Load EXP, SIGMOID, cos, sin and alpha for the whole job
   * - ``OP_TBL_NORM``
     - wld
     - ``norm_sel``, ``wsel``
     - Load ``norm[norm_sel]`` into norm weight set ``wsel`` of ``sn_nrm``
   * - ``OP_EMBED``
     - head
     - ``row``, ``token``
     - X[row] = S(R(E8[token] g[token], 4096))
   * - ``OP_NORM``
     - nrm
     - ``row``, ``count``, ``slot``, ``wsel``
     - For each of ``count`` rows from ``row``: RMSNorm of X with weight set
       ``wsel`` into the H buffer, then A8 into code buffer slot ``slot + i``
   * - ``OP_A8``
     - nrm
     - ``count``, ``slot``, ``src``, ``codes``
     - A8 of ``count`` rows of region ``src`` (A over D values, or F over F
       values) into code region ``codes`` (code buffer or F codes), same slots
   * - ``OP_MATMUL``
     - wld and tmx
     - ``layer``, ``matrix``, ``row``, ``count``, ``slot``, ``codes``
     - Matrix ``matrix`` (gate means the gate and up pair) of layer ``layer``
       against ``count`` rows of codes in region ``codes`` from ``slot``. The
       window rows are ``row`` to ``row + count - 1``. Results go down the epilogue
   * - ``OP_ATTEND``
     - att
     - ``row``, ``slot``
     - Attention of query position ``row`` over positions 0 to ``row``, all
       heads. Q is read from A buffer slot ``slot`` and the output overwrites it
   * - ``OP_HEAD``
     - head
     - ``slot``, ``addr``, ``rand_word``
     - Logits of the final-norm codes in code buffer slot ``slot``, written to
       ``addr``. ``done_data`` returns the chosen token, the argmax or, in
       sampled generation, the top-40 choice for random word ``rand_word``
   * - ``OP_SPILL``
     - spm
     - ``layer``, ``row``, ``count``
     - Write the K/V records of positions ``row`` to ``row + count - 1`` from
       the bank to the cache of layer ``layer``. Done once the last record has
       been read out of the bank, before its write responses
   * - ``OP_FILL``
     - spm
     - ``layer``, ``row``, ``count``
     - Read the K/V records of positions ``row`` to ``row + count - 1`` of
       layer ``layer`` from the cache into the bank. Done once the last record
       is in the bank
   * - ``OP_SAVE``
     - spm
     - ``row``, ``count``, ``addr``
     - Write X rows ``row`` to ``row + count - 1`` to the save area at
       ``addr``, row r at ``addr + 80 H r`` as 5 H beats of packed 20-bit
       values. Done once the last beat has gone to ``sn_dma``, before its
       write responses
   * - ``OP_RESTORE``
     - spm
     - ``row``, ``count``, ``addr``
     - Read the same rows back from the save area into X. Done once the last
       value is in X

A matmul is complete when ``sn_tmx`` has signalled ``done`` and the epilogue
sink that received its last beat has pulsed ``last_done`` on its
``sn_sink_if`` (``sn_ffn`` for Q, O, gate, up and down, ``sn_spm`` for K and
V). ``sn_wld`` signals ``done`` for a matmul once its last tile has left, so it
can take the next matmul's operation early and prefetch its panels.

Job loop
--------

A generation step either prefills its whole window or, with the cache, decodes
one row. A full prefill of T rows, with D, F and H from the descriptor, runs:

1. ``OP_EMBED`` for rows 0 to T-1.
2. For each layer: ``OP_TBL_NORM`` for ``norm[2l]`` (set 0) and ``norm[2l+1]``
   (set 1), then three phases, each over all blocks before the next starts.

   - KV, blocks of up to 64 rows: ``OP_NORM`` (set 0), ``OP_MATMUL`` K, ``OP_MATMUL`` V.
   - Attention, blocks of up to 32 rows: ``OP_NORM`` (set 0), ``OP_MATMUL`` Q,
     ``OP_ATTEND`` for each row, ``OP_A8`` from A to the code buffer, ``OP_MATMUL`` O.
   - FFN, blocks of up to ``ffn_block_rows`` rows: ``OP_NORM`` (set 1),
     ``OP_MATMUL`` gate and up, ``OP_A8`` from F to the F codes, ``OP_MATMUL`` down.

3. ``OP_TBL_NORM`` for ``norm[2L]``, ``OP_NORM`` of row T-1 into slot 0, ``OP_HEAD``.
4. The token write, then a wait for every write response.

Blocks start at slot 0. Rows are independent within a phase, and the K/V of the
whole prefix is built before any query row runs, so this order gives the
contract's results.

With ``KV_EN`` set, a step whose window only grew by one token (k > 0 and
n <= C) is a cached decode of row T-1. Each layer then runs ``OP_FILL`` of
positions 0 to T-2 (in chunks of 64), the three phases for row T-1 alone and,
when n < C, ``OP_SPILL`` of position T-1. A prefill with ``KV_EN`` set and
n < C spills every K/V block after it is stored. Every other step is a full
prefill, as the contract's window rule requires once the window slides.

Two ordering rules keep the cache coherent with the bank. A spill counts as
done once its last record has been handed to ``sn_dma``. The FFN phase, a
fill and the next layer's K/V store do not start before every spill is done,
because AWREADY can stall for as long as the slave likes. Within a layer the
K/V store of the next 64-row block may start while the previous block's spill
is pending, because it writes other rows. A fill is issued only once ``dma_ctl.wr_idle`` shows that every spill
write has its response, so a record is never read before it has been written.

``sn_cmd_layer`` registers ``wr_idle`` before it reaches the fill's ``valid``,
so no path runs from the ``sn_dma`` port to the ``sn_spm`` port in one cycle.
The flop holds ``wr_idle`` and the spill count of the same cycle, and a fill
needs it set while no spill is open in the current cycle either. This is safe
because the write path cannot look idle between the hand-over and the
response. ``sn_spm`` pulses ``done`` one cycle after ``sn_dma`` takes the last
beat of a spill, and ``sn_dma`` lowers ``wr_idle`` in the cycle after it takes
a beat. So when the flop was loaded with no spill open, the last beat had been
taken two cycles before and ``wr_idle`` already counted it. The price is one
cycle at the start of each fill.

Two sessions
~~~~~~~~~~~~

Each ring has a session in ``sn_cmd``: a walker (``sn_cmd_ring``) with its
descriptor registers, checks, status write and completion, a fault collector
(``sn_cmd_fault``) and a job loop (``sn_cmd_job``) with its step and window
state, status counts and token window. The layer sequencer, ``sn_cmd_shape``
and the op buses are shared and serve the session that holds the units. The
walker samples ``LAYER_SWITCH`` when it takes the slot and keeps ``SAVE`` only
for such a job. The walkers share the ring clients of ``sn_dma`` through
``sn_cmd_ring_arb``, one transfer at a time from the request to the last beat
or the write response, ring 0 first. The running job loop alone drives the
job clients and sees their responses.

The turn scheduler (``sn_cmd_sched``) keeps which session holds the units. A
session is waiting when its walker has a checked descriptor not yet started
or its job is parked. With the units free it starts or resumes a waiting job
at once, ring 0 first. At a boundary of the running session it switches if
the other session is waiting and otherwise answers go in the same cycle. The
job loop asks before the next step's random word read or run and before the
next scoring window's token fill. For a job with ``LAYER_SWITCH`` the layer
sequencer also asks after every layer's FFN phase, from a state that waits
for every operation and every spill write response, so nothing of the next
layer, prefetch included, is out. On park it hands over its context (layer,
rows, head rows, decode, spill, final norm next).

A switch from the running session (out) to the waiting one (in):

1. Drain: ``rd_idle``, ``wr_idle``, ``panels_empty`` and ``tile_empty``.
2. At a layer boundary, ``OP_SAVE`` of out's live X rows (every window row of
   a prefill, row T-1 of a cached decode) in blocks of up to 64 rows to out's
   ``SAVE``, each after the previous ``done``, then ``wr_idle``.
3. Swap. A job not yet started starts here as in 1.0, tables included.
4. ``sn_cmd_shape`` derives ``job_t`` from in's descriptor.
5. ``OP_TBL_JOB`` when the table tag (``IMAGE``, L, H, F, V, ``P_ROPE`` and a
   valid bit) differs from in's model. Any ``OP_TBL_JOB`` taken clears the
   tag and its ``done`` sets it to the loading session's values.
6. At a layer boundary, ``OP_RESTORE`` of in's rows from its ``SAVE``.
7. Resume of in's layer sequencer from its context, or of its job loop.

The switch owns the op buses from the park to the resume, so the layer
sequencer's pending counts never see its operations.

Job bus errors, unit faults and bad tokens go to the collector of the session
that holds the units, aborts and ring errors to their own ring. Only that
owner flushes, and its walker drains as in 1.0 before it frees the units. A
fault without the units (an abort of a parked or waiting job, a failed or
aborted fetch) lets the walker's own ring transfer end and goes to the status
write without a flush, and the parked context is dropped. A flush waits while
a ring transfer is open, and no ring request goes out while a flush is
pending. A fault of out before the swap ends out's job and in gets the units
once they are free. If in goes away before the swap, out goes on with its
rows and tables still on chip. A fault of in after the swap leaves out
parked, to restore its rows and tables on its next turn.

With ring 1 idle nothing waits: the start grant, the ring grant and the
boundary answers are combinational, the layer sequencer never enters its
boundary state, and the status write completes 2 cycles after an OKAY
response and 4 after an error, as in 1.0.

Matmul path
-----------

A panel is up to 64 consecutive output rows of one matrix with their whole
input width K (D, or F for down). For the gate and up pair a panel is 32 gate
rows and the same 32 up rows. The last panel of a matrix is clipped to the
rows that exist, so ``out_rows`` is 64 or 32 for D outputs and a multiple of 16
for F outputs. ``sn_wld`` fetches exactly the trit bytes of the rows that exist,
checks every fetched trit for code 3, and keeps two panel buffers. It sends each
64x32 tile as 16 beats of four rows, slices in increasing order, with rows and
columns that do not exist set to zero. For a paired panel, tile rows 0 to 31
are the gate rows and 32 to 63 the up rows.

``sn_tmx`` keeps a tile for every row of the block before the next tile
(weight-stationary), reading one 32-code slice of a row each cycle from the
code region. When a panel's last tile has been applied it drains the panel
while the next one accumulates. The drain order is row by row in block order,
and within a row eight outputs per beat in increasing output index. For a
paired panel the beats alternate gate and up over the same eight indices
(gate 0-7, up 0-7, gate 8-15, and so on).

The unit layout builds ``sn_tmx`` with fewer tile rows, set by its parameter
``BUILT_ROWS`` (64 in the product, 1 in the layout build). Each built row keeps
its tile registers, the three dot stages and its 19-bit accumulator as in the
product. The other rows have no logic, so they drain as zero. We pad the
accumulator RAM word of a small build past the 4,096-bit flop limit of
``sn_ram_sp``, so the RAMs stay on macros as they are in the product.

The epilogue stages are fixed: ``sn_rnd`` scale (S(R(a m alpha, 127 2^18)) with
alpha of the beat's layer and matrix), ``sn_rope`` (Q and K only, others pass),
``sn_rnd`` quantize (K and V only, per-head A8 over 32 values, out on
``sn_kv_wr_if``), then ``sn_ffn`` for everything else. Four consecutive beats of
one row hold one head, which rotation and per-head quantization need.

Every epilogue link is an ``sn_epi_if``, which carries ``valid``, ``ready`` and
one ``beat`` of type ``epi_beat_t`` from ``sn_pkg``. The beat holds the eight
values (``value``) and the tags (``epi_tags_t``) that travel with them:

.. list-table::
   :header-rows: 1

   * - Tag
     - Meaning
   * - ``seq``
     - Sequence of the row in a batched job, 0 otherwise
   * - ``row``
     - X row, which is the window row except in a batched job
   * - ``slot``
     - Block slot
   * - ``col``
     - Output index of lane 0
   * - ``matrix``
     - Matrix of the beat (gate or up for a paired panel)
   * - ``layer``
     - Layer
   * - ``amax``
     - The row's A8 maximum from the code region
   * - ``last``
     - Set on the final beat of the matmul

Each stage carries the beat whole through its pipeline and output FIFO and
rewrites only ``value``. Units read and drive ``beat`` directly. We keep
functions that read interface signals out of every synthesized unit, because
slang with the hierarchy kept, which is how synthesis reads the design, stops
with an internal error on such a call. ``make elab`` runs that read on both
builds.

``sn_ffn`` writes Q values to A buffer slot ``slot``, adds O and down values to
X row ``row`` with saturation, and for gate and up computes
``ff = S(R(S(R(gate s, 65536)) up, 4096))`` into F store slot ``slot``.
Beats enter ``sn_ffn`` through a two-entry input FIFO, so ``epi_in.ready``
and the X read request of an O or down beat both come from flops and no path
runs from an input port to an output port. The FIFO adds a cycle of latency to
every matmul and still takes a beat every cycle.

Scratchpad
----------

.. list-table::
   :header-rows: 1

   * - Region
     - Rows
     - Word
     - Ports
   * - X prefix
     - ``C_CAP`` window rows
     - eight 20-bit values
     - read: nrm, ffn. write: head, ffn
   * - H buffer
     - 2 rows
     - eight 20-bit values
     - read: nrm. write: nrm
   * - A buffer
     - 32 slots
     - eight 20-bit values
     - read: nrm, att. write: ffn, att
   * - F store
     - ``ffn_block_rows`` slots
     - eight 20-bit values
     - read: nrm. write: ffn
   * - code buffer
     - 64 slots, D codes and a maximum
     - 8 codes written, 32 read
     - read: tmx, head. write: nrm
   * - F codes
     - same slots as the F store, F codes and a maximum
     - 8 codes written, 32 read
     - read: tmx. write: nrm
   * - K/V bank
     - ``C_CAP`` positions, K and V codes, H maxima each
     - 8 codes written, 128 read
     - read: att. write: rnd

Vector regions are addressed by region, row (window row for X, slot for the
others) and word, where word ``w`` holds values ``8w`` to ``8w+7``. Code
regions are addressed by slot and word or 32-code slice. Read responses come
back in request order and cannot be refused. A region that several clients
share is arbitrated in ``sn_spm``, although the job loop never drives two of
them at once.

Every client ``ready`` of ``sn_spm`` comes from one flop, so no client's
request reaches another client's ``ready`` in the same cycle. Each region
grants one read and one write per cycle in the fixed order of the ports. A
request that is taken but loses its region (to a client of higher priority,
to the fill, or because the region's write buffers are full) waits in a hold
register of its own port. While any request is held, every client ``ready``
is low, and the held requests are granted in port order before anything new
is taken. Regions therefore see requests in the order of their handshakes,
and a read still sees every write taken in an earlier cycle. A stream that
has its region to itself keeps one beat per cycle at a read latency of three
cycles. A held read answers three cycles after its grant
instead, which is later than three cycles after its handshake. The K/V sink
pulse still comes two cycles after the last beat is taken, because no later
read can pass that beat while it is held. The hold registers, the arbiters
and the selection of each region's granted request are placed in
``sn_spm_arb``, and ``sn_spm`` keeps the client ports, the regions and the
response pipeline.

The F store lies over the K and V code arrays, six 20-bit values to each
128-bit word, which is why ``ffn_block_rows`` in ``sn_pkg`` derives the FFN
block from the bank as built: 64 rows at full size and 9 in the cut build. The
F codes of a slot are written over the start of that slot's own F values. The
A8 pass reads a word before any code lands on it, because codes are packed
more densely than values.

Vector path
-----------

``sn_nrm`` runs norms and A8 passes. A norm reads the X row once for its sum
of squares ``S``, which is exact in 48 bits. From it we form the RMS sum
``u = R(8 S, H) + 4295``, take ``r = floor(sqrt(u))`` with a 24-stage
pipelined restoring root, read the row again and send ``4 X w`` with divisor
``r`` through the vector divider into the H buffer while we track the maximum.
An A8 pass reads the vector once for its maximum ``m`` and again to send
``127 X`` with divisor ``m``, writing the codes and ``m``. The vector divider
in ``sn_rnd`` takes one divisor per vector, forms its reciprocal once and
corrects each quotient and remainder before rounding, eight values per cycle.
``sn_att`` uses the same divider for ``S(R(a, b))``.

A client owns the divider from the first beat of a vector to its last. The
divider works out the first flag of each beat from the last flag of the beat
before it and only checks the client's ``req_first`` against it, so
``req_ready`` depends on registers alone. On the way back, ``sn_nrm`` puts
each result into a two-entry queue for its H or code write and releases the
divider from the room in that queue. The scratchpad's write readies therefore
never reach ``vdiv.rsp_ready``, and a ready held high still moves one write
per cycle.

Division by H
~~~~~~~~~~~~~

H is fixed for a job, so ``sn_nrm_scale`` takes its reciprocal
``Y = floor((2^50 - 1) / H)`` from a constant table of 16 entries instead of
computing one. The division runs once per row in six pipeline stages, after
the sum of squares and before the root.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Twelve 16x16 products of the three digits of ``S`` and the four of ``Y``
   * - 2
     - One row ``S y_j`` per digit of ``Y``, one 48-bit add each
   * - 3, 4
     - Each row shifted to its weight and cut below bit 45 of the product,
       then summed in two levels. The sum shifted right by two is the trial
       quotient ``q0``
   * - 5
     - Remainder ``8 S - q0 H`` from six low bits, correction by 0, 1 or 2,
       round to nearest even
   * - 6
     - Add the correction, the rounding step and 4295

``S Y / 2^47`` is at most 1 below ``8 S / H`` because ``8 S <= 2^50``, and the
four cuts lose less than one more, so ``q0`` is ``floor(8 S / H)`` less 0, 1
or 2. The remainder is then below ``3 H <= 48``, so its low six bits are exact
and no wide multiply of ``q0`` by H is needed. For example, at H = 16 and
``S = 387`` the true quotient is 193 with remainder 8, a tie on an odd
quotient, so ``u = 194 + 4295 = 4489`` and ``r = 67``.

The root of a row is ready 36 cycles after its last beat returns from the
scratchpad (6 for the sum of squares, 6 for the division, 24 for the root).
The scan of the next row waits for that root, so the division adds a few
cycles per row and none per value.

Attention
---------

``sn_att`` takes a query row and handles four heads at a time. The first pass
reads 128 K codes and four maxima per position from the bank, dequantizes with
``S(R(q m, 127))``, multiplies by Q and sums each head's 32 products into a
45-bit score sum. The scores ``R(R(t, 4096) 46341, 2^18)`` go to a score buffer
while each head's maximum is tracked. The second pass turns each score into an
EXP weight (``j = R(max - score, 64)``, zero past 1024) and accumulates 128
numerators and four denominators against dequantized V. The divider then
writes ``S(R(a, b))`` back over the query's Q in the A buffer.

Batched jobs
------------

A batched job runs two sequences through one pass of the weights. Everything
above holds for it, and this section covers what changes.

Rows, slots and positions
~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence ``s`` owns X rows and K/V bank slots ``s C`` to ``s C + C - 1``,
where C is the job's window, at most half of ``C_CAP``. Its window position
``p`` lives in X row ``s C + p``, so every row has a slot, a sequence and a
position, and the slot doubles as the K/V bank slot. The token window buffer
of ``sn_cmd_job`` is split the same way. Operations and epilogue tags carry
X rows in ``row`` and the sequence in ``seq``, and a unit that needs the
position subtracts ``seq`` times C. In modes 0 to 2 ``seq`` is 0 and every
row is its position, as before.

For example, at C = 16 with sequence 0 decoding at ``T = 9`` and sequence 1
prefilling 16 rows, a step runs X row 8 and X rows 16 to 31. RoPE rotates
row 20 by position 4, and its attention reads bank slots 16 to 20.

Blocks of two ranges
~~~~~~~~~~~~~~~~~~~~

The layer sequencer cuts each phase's blocks from the list of the step's rows,
sequence 0's first, so a block holds at most two slot ranges. The code buffer
holds the block's rows densely in that order, and ``sn_wld`` and ``sn_tmx``
see a block of ``count`` rows as in release 1.1. The block is described in
``op_t`` as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``seq``
     - Sequence of the first (or only) range or row
   * - ``split``
     - Zero for one range. Otherwise block rows 0 to ``split - 1`` are X rows
       from ``row`` of sequence 0, and block rows ``split`` to
       ``count - 1`` are X rows from ``row1`` of sequence 1
   * - ``row1``
     - First X row of the second range
   * - ``addr1``, ``rand_word1``
     - Logits address and random word of the second row of a two-row
       ``OP_HEAD``

Only ``OP_MATMUL`` takes two ranges. ``sn_tmx`` writes each drained row's X
row and sequence into the epilogue tags, so ``sn_ffn`` and the K/V store
need no change. The sequencer issues one ``OP_NORM`` per range, the second
into code slots from ``split``, one ``OP_ATTEND`` per row, and spills and
fills per sequence. ``sn_spm`` finds a record's cache line from the bank
slot, the sequence and the sequence's own ``KV`` (``kv_base`` or
``kv_base1`` of ``job_t``). Save and restore already work on X rows, so a
switch simply issues them for both sequences' live rows.

Two-row head
~~~~~~~~~~~~

When both sequences are live, their final norms go to code slots 0 and 1
and one ``OP_HEAD`` with ``count`` 2 computes both rows' logits from one pass
over the E8 stream. ``sn_head`` has a second set of 16 MAC lanes, so each
E8 beat is used by both rows in the cycle it arrives, and a second argmax and
top-40 list. The sampling choice runs for each row with its own random word.
``done_data`` returns the first row's token in bits 12:0 and the second's in
bits 28:16. With one sequence left, the head runs its row alone as in 1.1.

Traffic sources
~~~~~~~~~~~~~~~

Every read and write request to ``sn_dma`` carries a source, ``req_src``
(``src_e``): the sequence for token reads and writes, random words, the
embedding rows of ``OP_EMBED``, logits writes and K/V records, and shared for
weights, tables, norm weights, the head's E8 stream, save, restore and ring
traffic. ``sn_dma`` keeps the source with each burst and returns it as
``err_src`` beside ``err`` and as ``resp_src`` beside each counted response.
``sn_cmd_fault`` records the source of the first fault, and the walker puts
it into bits 9:8 of a batched job's status code. The job loop counts each
sequence's tokens in the order it issued their writes, which with one write
ID is the order of the responses, and ``sn_cmd_seq_chk`` checks that
``resp_src`` agrees.

Table loader
------------

``sn_wld`` writes tables one entry per cycle on ``sn_tbl_if``. Each owner
keeps the entries whose ``id`` it holds. The loader and the panel fetch
compute their read addresses and lengths from copies of the job fields taken a
cycle late. The fields only change between jobs, and an operation is taken at
the earliest a cycle after it is offered, so the copies are current when they
are used. The table address and length go out from registers that trail the
table position by a cycle, which keeps the address addition off the path to
the bus port. A table request therefore waits out the first cycle of a load
and the cycle after each take. ``sn_dma`` holds ``req_ready`` low in that
second cycle anyway, because the client's request slot is full.

.. list-table::
   :header-rows: 1

   * - ``id``
     - Owner
     - ``index``
     - Source
   * - ``TBL_EXP``
     - att, head
     - j, 0 to 1024
     - ``EXP[j]``
   * - ``TBL_SIGMOID``
     - ffn
     - j, 0 to 1024
     - ``SIGMOID[j]``
   * - ``TBL_COS``, ``TBL_SIN``
     - rope
     - 16 p + i
     - ``cos[p][i]``, ``sin[p][i]``
   * - ``TBL_ALPHA``
     - rnd
     - 7 l + m
     - ``alpha[l][m]``
   * - ``TBL_NORM``
     - nrm
     - ``D_MAX wsel + i``
     - ``norm[norm_sel][i]``

Bus clients
-----------

``sn_dma`` serves five read clients (cmd, wld, head, spm, ring) and four write
clients (cmd, head, spm, ring). A read request names a 4-byte aligned address
and a length in 4-byte words. The data returns realigned, so word 0 of the
request is in bits 31:0 of the first beat, with ``data_last`` on the final beat
and any unused words of that beat zero. A client makes a request only when it
has room for all of its data. A write request names a 16-byte aligned address
and a beat count, and the beats follow with their strobes. ``sn_dma`` collects
each burst's data before it issues the address, so the W channel never waits on
a unit.

The write arbiter of ``sn_dma`` chooses among the requests of the previous
cycle, so no client's ``req_ready`` depends on a ``req_valid`` in the same
cycle. A client holds its request until it is taken, so the request it chose
is still there. A request raised while the write path is idle is therefore
taken one cycle after it rises, and one that waits behind another request
costs nothing extra.

The ``flush`` pulse from ``sn_cmd`` does not reach the client readies of
``sn_dma`` in the cycle it arrives, because that would be a path from one unit
port to another. In the flush cycle a request or beat can therefore see
``req_ready`` or ``data_ready`` high, but ``sn_dma`` drops it, exactly as it
drops the rest of the open request. Every client gets the same pulse on
``sn_job_if`` and clears its own request in that cycle, so both sides forget
the handshake. The job loop of ``sn_cmd`` offers no write in the flush cycle,
because it is halted from the fault on, and the ring writes its status block
only after the drain. From the next cycle on, ``sn_dma`` is draining and all
its readies stay low until the drain is done.

Ring clients
~~~~~~~~~~~~

The ring clients carry the descriptor reads (one 3-beat burst) and the status
writes (one beat) of both rings, and they go ahead of the job clients. A
descriptor burst wins the read arbitration whenever its request slot is full,
and the round-robin pointer of the job clients stays where it was. A status
write skips the collector. Its request is taken one cycle after it is seen,
also while a job request is being collected, its beat goes into a holding
register, and its burst goes out on AW before any queued job burst. The head
hands over logits as it computes them, so a job burst can take hundreds of
cycles to collect, and a status write behind it would wait as long. With a
150-cycle memory and every job client streaming, a ring transfer must complete
within 450 cycles of its request. The unit test measures at most 260 for a
descriptor read and 176 for a status write.

A descriptor read is taken in the cycle its request rises, and a status write
one cycle later, as any read or write request of an idle path. Both therefore
keep the timing they had on the cmd client in 1.0. The holding register takes
a status write of one beat only.

Errors on ring bursts never raise ``err``. They come out on ``ring_err`` with
``ring_err_code``, once per burst and with the delay of ``err``, through a
merge of their own. A read error and a write error of the same cycle leave one
after the other, read first. The ring read client also sees ``data_err`` on its
beats. ``rd_idle`` and ``wr_idle`` cover the ring clients and both merges.

``sn_cmd`` never has a ring transfer open or requested when it raises
``flush``, so the drain never drops ring traffic. ``sn_dma_chk`` asserts this.

Status counts
~~~~~~~~~~~~~

``GENERATED`` and ``SCORED`` follow the write responses, not the moment a unit
hands its data to ``sn_dma``. Each burst in ``sn_dma_wr`` carries the kind of
request it came from. Every head write of a one-row ``OP_HEAD`` is one logits
row, and a cmd write is a token write while ``sn_cmd`` holds
``dma_ctl.wr_token``. A two-row ``OP_HEAD`` writes its rows in requests of up
to four beats, alternating between the rows, so its responses are reported as
rows but never counted, because scoring has no batched mode. When a B response
arrives, ``sn_dma_wr`` reports it to ``sn_cmd`` on the signals below. With one
write ID the responses come back in issue order, so ``sn_cmd_job`` only counts.
A token counts on its OKAY response and a row on the OKAY response to its last
burst, and the first error of a kind stops that count for the rest of the job.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``wr_token``
     - cmd to dma
     - The cmd write request is a token write
   * - ``resp_token``
     - dma to cmd
     - Response to a token write
   * - ``resp_row``
     - dma to cmd
     - Response to a burst of a logits row
   * - ``resp_last``
     - dma to cmd
     - The burst ends its request
   * - ``resp_ok``
     - dma to cmd
     - The response was OKAY
   * - ``ring_wr_resp``
     - dma to cmd
     - Response to a status write, in the cycle after its B
   * - ``ring_wr_ok``
     - dma to cmd
     - The status write response was OKAY

A burst dropped from the queue at a flush never gets a response, so it is never
counted. Counting carries on after a fault, because every burst already
presented on AW is completed first. The report comes one cycle after B, and
``wr_idle`` stays low until it has gone out, so the counts are final when the
ring writes the status block. For example, if row 5 of a scoring job gets
SLVERR on its second burst, the job reports ``SCORED`` = 5 even when rows 6 and
7 were issued before and came back OKAY. The job loop keeps its own step count
for its end test.
