Verification
============

The engine is checked against one transaction-level reference model, a Python
implementation of the INT-C16 integer contract v1.1 generalized to every shape
of ``interface.rst``. The model and the top-level tests were written from the
specification alone, without the RTL. Expected values always come from the
model or from an implementation written independently of the design, never
from the design itself.

Reference model
---------------

``dv/model/sn_model`` holds the model. Every rounding uses the contract's R on
Python integers, and numpy int64 is used only where the operand bound is below
2^63 (each such site states its bound and checks it at run time). The model
reads an image the way the engine does, ignoring the bits of a container above
the field width, and runs the contract's state schedule: the whole prefix K/V
of a layer first, then each query row in order. ``jobs.py`` runs greedy,
sampled and scoring jobs on the ring exactly as ``interface.rst`` describes
them, and predicts the status block, including BAD_DESCRIPTOR, BAD_TOKEN and
BAD_TRIT.

The model's own tests (``make model-test``) check every R site against a
brute-force definition for every sign and tie, the corner values of the
requirements (ties with 2r = d and negative numerators at each divisor, an
all-zero vector with m = 1, residuals at +524287 and -524288, score deltas
giving j of 1024 and 1025, dequantization that needs the clamp), the layout
of the reference shape (283,804 bytes and the contract's offsets), the tables,
the window rules, and a second, scalar model that agrees with the vectorized
one bit for bit.

RMSNorm scales the sum of squares to the width of the job, as the interface
specification gives it under Arithmetic, RMSNorm. The model computes
``u = R(8 ΣX², H) + 4295`` and takes ``floor(sqrt(u))`` with ``math.isqrt``,
which equals the contract's 24-iteration restoring root because ``u`` stays
below 2^47 at every width. The scalar model works from the other form,
``R(256 ΣX², D) + 4295``, with a restoring root of its own, so the two share
nothing but R and S. Both are run on the rows below, where ``u``, ``r`` and
every output were worked out from the specification on Python integers, not
taken from either model.

.. list-table::
   :header-rows: 1

   * - Row
     - H
     - ``u``
     - ``r``
     - What it checks
   * - X = 4096 everywhere, w = 16384
     - 1, 3, 4, 5, 16
     - 2^32 + 4295
     - 65,536
     - Y = 4096 at every width
   * - all zero
     - 1, 3, 4, 5, 16
     - 4295
     - 65
     - The smallest root
   * - X = (6, 1, 1, 0, ...)
     - 5
     - 4356
     - 66
     - R in place of a floor
   * - X = (11, 0, ...)
     - 16
     - 4355
     - 65
     - A tie with an even quotient, and 4295 added after R
   * - X = (19, 5, 1, 0, ...)
     - 16
     - 4489
     - 67
     - A tie with an odd quotient (193.5 goes to 194)
   * - X = -524288 everywhere
     - 16
     - 2^46 + 4295
     - 2^23
     - The largest ``u``, where Y = R(-w, 4) and ties of w/4 round both ways
   * - X = 524287 everywhere
     - 16
     - 8,388,592² + 4295
     - 8,388,592
     - Y = R(w, 4)
   * - X = (±5137, 0, ...), w = -32768
     - 16
     - 13,198,679
     - 3632
     - The largest output, ∓185,385, above the contract's 131,072

The model's tests also check that both forms of the sum agree on random rows
at every width and equal ``2 ΣX² + 4295`` at D = 128, and that the restoring
root matches ``math.isqrt`` on each side of the squares it meets.

Test cases
----------

``dv/model/gen_case.py`` writes one case directory per test at test time. The
images are random: ternary codes, E8 codes including negative values, scales,
norm weights, EXP and SIGMOID from the contract's offline definitions, and cos
and sin from the rule in ``interface.rst``, all evaluated with the decimal
module. A ``stress`` profile drives activations to saturation and score
deltas past 1024, and makes every argmax a tie.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``memory.hex``
     - Initial memory: ring, descriptors, tokens, model image, guard bytes
   * - ``apb.txt``
     - Host program: register writes and reads with expected values, waits
       for ``irq`` and idle
   * - ``expect.hex``
     - Expected memory after the run, with a byte mask: every logit row, every
       token, every status block and the guard line after each buffer
   * - ``meta.txt``
     - Shape, mode and bounds for the testbench log, and the expected
       ``CNT_BUSY`` when every job ends OK or with BAD_DESCRIPTOR
   * - ``results.txt``
     - One line per job with its buffers and the lowest and highest
       ``GENERATED`` and ``SCORED`` the model allows
   * - ``clean.hex``
     - Token and logit buffers as the fault-free run leaves them
   * - ``kv_expect.hex``
     - Every line of every K/V buffer with its record (padding masked) or
       the buffer's fill, and whether it must hold the record (``=``), may
       also keep the fill (``?``) or must never be written (``-``), with the
       spills of each step as comments

Three options set chosen values over the random image. ``--embed-row
TOKEN:SCALE:CODES`` gives one token its E8 row and scale, and ``--norm-row
NORM:WEIGHTS`` gives one norm (0 to 2L, or ``all``) its weights. A list is
padded with zeros, and a last value written ``V*`` fills the rest of the row,
so ``--embed-row 3:132104:127*`` makes token 3 a constant row. ``--matrix-fill
LAYER,MATRIX=TRIT`` puts one trit in every weight of a matrix. The first norm
sees the embedding ``X = S(R(e g, 4096))``, so this is how we put a chosen row
into a norm. With e = 127, g = 132104 gives X = 4096 and g = 165680 gives
5137, while g = 4096 passes e through unchanged.

The ``norm_`` tests use these options at L = 1 or 2 with F = 48 and V = 68.
Every prompt starts with the chosen token, and in a scoring job the logits of
row 0 depend on nothing else of the prompt. The model's tests build each
``norm_`` image from its line in the test list and check that the intended row
reaches the norm, because a change to the random draw could move it. Each case
was also generated with the rule misread in the model, and the table gives the
misreadings that change its expected memory. A misreading that leaves ``r`` unchanged for the row
cannot show in its case.

.. list-table::
   :header-rows: 1

   * - Test
     - Row and mode
     - Misreadings it shows
   * - ``norm_const_h1``, ``_h3``, ``_h4``, ``_h5``, ``_h16``
     - X = 4096 everywhere at the first norm, w = 16384, greedy
     - A literal 2 at every H except 4, where the rules agree
   * - ``norm_round_h5``
     - X = (6, 1, 1, 0, ...), scoring
     - A literal 2, a floor in place of R
   * - ``norm_tie_even_h16``
     - X = (11, 0, ...), scoring
     - A literal 2, 4295 added before R, ties rounded up
   * - ``norm_tie_odd_h16``
     - X = (19, 5, 1, 0, ...), scoring
     - A literal 2, a floor, 4295 added before R
   * - ``norm_largest_out_h16``
     - X = (±5137, 0, ...), w = -32768, scoring
     - A literal 2, an output clamped to 131,072
   * - ``norm_zero_h3``
     - All zero, so every norm of both layers sees zero for rows 0 and 1,
       scoring
     - None in rows 0 and 1. Row 2, a random row, shows a literal 2
   * - ``norm_stress_h16``
     - ``stress`` residuals at the second norm, about 230 of 512 elements
       on a rail, scoring
     - A literal 2
   * - ``norm_rail_high_h16``
     - 524287 everywhere at the second norm, scoring
     - A literal 2
   * - ``norm_rail_low_h16``
     - -524288 everywhere at the second norm, ``u`` = 2^46 + 4295, scoring
     - A literal 2, a root of 23 bits

The two ``norm_rail`` tests reach full scale through the stress image of
seed 23. Token 3 is a constant row of e = ±127 at g = 262143, and every weight
of o in layer 0 is +1, so every element of the attention branch takes the
same value, which saturates the residual on the rail of the embedding. Rows 0
to 2 of the prompt 3, 3, 3, 10 are full scale.

A few more options place the jobs and fill the image. ``--mode`` and
``--context`` take a comma separated list that gives job i its i-th entry, so
one ring can mix modes and context lengths (``audit_ring_modes``).
``--ring-base`` and ``--data-base`` move the ring and the buffers, and the
``audit_high_addresses`` tests put the ring in the last 256 bytes of the 32-bit
space and every buffer above 2 GiB. ``--container-junk`` sets random bits above
the field of every container in the image (alpha, g, cos, sin, EXP and
SIGMOID), which the engine must ignore.

``--chain`` makes the jobs of a ring share the token and logits buffers of
job 0. Job i takes P from the P + N of job i - 1, so its prompt is the whole
sequence that job left, and the model runs each job on the memory that the
jobs before it wrote. The model's tests replay such a ring from
``memory.hex`` alone, slot by slot, and compare the result with
``expect.hex``. The option holds only generation jobs without the cache and
without faults, and its overlapping buffers would confuse the scoreboard's
count of tokens and rows per job, so ``meet_chain`` runs it as a hand-written
case without ``results.txt``.

Cases that need a host program written by hand are kept in
``dv/tests/cases``. Where such a case also needs a model image, its folder
holds the program and a ``model.txt`` with the ``gen_case.py`` arguments, and
the runner builds the image and expected memory at test time. Rows of an
optional ``expect_patch.hex`` then replace the expected rows at the same
address, for memory that the hand-written program changes (for example a
status write that the memory model fails).

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` is module-based SystemVerilog on Verilator with assertions
on. It connects ``sn_top`` to an AXI4 memory model with configurable latency,
jitter, backpressure on every ready, gaps in R and delayed B, and error
responses on chosen address ranges. The memory model checks the AXI rules
that ``interface.rst`` states (INCR, 16-byte beats, at most 16 beats, no 4 KiB
crossing, stable payloads, nothing valid during reset). An error range in a
case's ``errors.txt`` answers every beat of a burst that touches it, or with
``RBEAT`` in place of ``R`` only the read beats inside it, so an error can land
on a later beat of a burst. APB4 tasks run ``apb.txt``, a cycle watchdog
bounds each test, and the scoreboard compares every byte of ``expect.hex``. ``+reset_at`` resets the engine and the memory
model in mid-traffic and runs the whole program again, with an APB access in
the first cycle after reset.

Besides writes, reads and waits, ``apb.txt`` can check the level of ``irq``
(``IRQ 0``, ``IRQ 1``), check that a register is nonzero or differs from a value
(``RNZ``, ``RNE``), wait for a write burst at an address (``WAIT_AW``), and
pulse ``rst_n`` with ``RESET <cycles>``. That resets the engine and the memory
model and goes on with the next line in the first cycle after reset. A
``RESET`` line can also hold an APB access inside the pulse (``DURING``) or with
its setup phase just before it (``ACROSS``), which must never see PREADY. The
plusargs ``+first_access`` and ``+pprot`` choose the access after the
testbench's own resets and the value driven on ``pprot``.

The abort tests post two jobs and write ``ABORT`` while job 0 runs, then
enable the ring again and check that job 1 ends with every logit and token
equal to the model. ``gen_case.py --abort-after N`` writes ``ABORT`` N cycles
after the doorbell. ``--abort-on EVENT[:COUNT][:DELAY]`` writes it DELAY
cycles after the COUNT-th burst of job 0 in one address region, which the
program waits for with ``WAIT_BURST AR|AW first last count limit``. The events
are ``weight`` (reads of the trits, or of one matrix as in ``weight.1.down``),
``kv-spill`` and ``kv-fill`` (writes and reads of the K/V cache) and
``logits`` (writes of the logits buffer). A matrix region leaves out the line
it shares with each neighbour, because the matrices start 8 bytes past a
line. Attention moves nothing over the bus, so ``attention.L`` waits for the
first read of the q matrix of layer L and then, with ``WAIT_QUIET``, for DELAY
cycles without a handshake on any channel. A trace of every AR
(``+log_reads``) showed about 8,500 cycles from the first q read of the first
32-row block of layer 0 to its first o read in ``abort_on_attention``, and the
q reads and the q matmul take well under 1,000 of them. An ``ABORT`` 3,000
quiet cycles in therefore falls in attention, but that is inferred from the
trace and cannot be seen at the ports.

For every ``ABORT`` write the testbench takes the time to idle at the ports.
It runs from the access cycle of the write to the first cycle in which
``BUSY`` reads 0, one cycle after the last ``BUSY`` cycle that the status
write response gives (interface specification, Counters). It must be at
most 2,000 cycles when a job was running, which the testbench takes to mean
that a descriptor was requested after the last status write response. When
``ERROR`` is enabled and ``irq`` was low at the write, ``irq`` must rise in
exactly that cycle. No read burst may be open when the aborted job raises its
status write on AW, where a last R beat in the same cycle counts as done, and
the scoreboard already fails a status write with a data write unanswered. The
log gives ``METRIC abort_cycles``, and ``abort_reads_open`` and
``abort_writes_open`` for the bursts open at the write. An ``ABORT`` while no
job was seen running, such as the idle one of ``audit_apb_regs``, is logged
and not measured. The tests below read with 150 cycles of latency
(``+rd_lat=150``), and the figures are from seed 1. ``+r_gap_pct`` holds
back R beats at random, so the later beats of a burst come after more than
150 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - ``--abort-on``
     - More memory options
     - Reads and writes open at the write
     - Cycles to idle
   * - ``abort_on_weight``
     - ``weight.2.gate:3``
     -
     - 5, 0
     - 273
   * - ``abort_on_weight_bp``
     - ``weight.1.down:8``
     - ``+bp_pct=30 +r_gap_pct=20 +b_delay=20``
     - 10, 0
     - 390
   * - ``abort_on_weight_gaps``
     - ``weight.3.up:6``
     - ``+bp_pct=30 +r_gap_pct=30 +b_delay=20``
     - 16, 0
     - 340
   * - ``abort_on_attention``
     - ``attention.1:1:3000``
     -
     - 0, 0
     - 18
   * - ``abort_on_attention_bp``
     - ``attention.0:1:3000``
     - ``+bp_pct=30 +b_delay=20``
     - 0, 0
     - 20
   * - ``abort_on_kv_spill``
     - ``kv-spill:3``
     -
     - 16, 2
     - 374
   * - ``abort_on_kv_spill_bp``
     - ``kv-spill:3``
     - ``+bp_pct=50 +b_delay=150``
     - 16, 4
     - 482
   * - ``abort_on_kv_spill_gaps``
     - ``kv-spill:3``
     - ``+bp_pct=50 +r_gap_pct=30 +b_delay=150``
     - 16, 4
     - 536
   * - ``abort_on_kv_fill``
     - ``kv-fill:2`` (in the first cached decode step)
     -
     - 3, 0
     - 197
   * - ``abort_on_kv_fill_bp``
     - ``kv-fill:4``
     - ``+bp_pct=30 +r_gap_pct=20 +b_delay=20``
     - 5, 0
     - 241
   * - ``abort_on_logits``
     - ``logits:10`` (V = 4096)
     -
     - 14, 1
     - 192
   * - ``abort_on_logits_bp``
     - ``logits:20``
     - ``+bp_pct=50 +b_delay=150``
     - 7, 1
     - 262

The 106 tests that ``run_top.py -k abort`` selects passed, and 105 of them
measured an abort. ``audit_reset_abort_drain`` resets the engine before its
abort completes. The largest time was 536 cycles, in
``abort_on_kv_spill_gaps``, where 16 reads and 4 writes were open and R beats
were held back past the 150 cycles of latency. The largest of the tests with
fixed abort times was 175 cycles, in ``abort_head``. We ran seven of these
tests on a copy of the testbench with the limit at 300 cycles and the
expected idle cycle one cycle late. All seven failed on the ``irq`` check, and
``abort_on_kv_spill``, ``abort_on_kv_spill_bp`` and ``abort_on_weight_bp``
also failed on the limit. On another copy, which keeps each read burst open
for 100 cycles after its last beat, the ten tests tried that had reads open
at the write all failed on the drain check. With 8 cycles in place of 100 the
16 tests tried passed, so in those the status write comes more than 8 cycles
after the last read beat.
The review of the later architecture changes (``design_review.rst``) added
81 abort tests. The 80 of them that must pass took at most 316 cycles, and
``abort_after_job_end`` is expected to fail.

The scoreboard also counts, from the write responses, the tokens and rows of
each job that were answered OKAY from the first, and checks the count against
the status block, the model's range and the fault-free run. After a failed
status write the block issued on W is checked in place of memory. A status
block issued while a data write of its job is still unanswered is an error,
and so is any write of a job after its status block.

Every write beat is checked against the strobe rule of the interface
specification. A beat with any strobe clear may write only generated tokens of
a job, a beat with every strobe set may not touch a generated token, and no
strobe may touch a prompt token, so the neighbour of a token at an odd index
is never written. The check takes the buffers from ``results.txt`` and is
therefore off in hand-written cases without one. The memory model answers
with ``rid`` and ``bid`` zero, or with a random ID on every beat and response
under ``+random_ids``, because the engine must not check them.

The K/V records are checked line by line at the end of the test. The job loop
of ``architecture.rst`` spills a window only while it is shorter than C. The
first step spills its whole prefill and each cached decode spills its last
row, and a window that is full or has slid is never spilled, because no later
step reads it back. A job whose last step has n tokens therefore leaves the
records of positions 0 to min(n, C - 1) - 1 in every layer, and none when
P >= C. Each of them is written once, by a step whose window starts at token
0. ``kv_spills`` in ``jobs.py`` gives the positions of each step, and
``gen_case.py`` takes every record from a run of that step's own window.
``kv_expect.hex`` lists every line of every K/V buffer. A record line must
hold the model's K codes, V codes and maxima, with only the padding after the
maxima masked, and every other line must still hold the buffer's fill. This
holds whether or not the window slid later, so a spill dropped in the last
step of a job fails the test, and so does a write at a position that the job
loop never spills. For example, ``kv_aw_stall_p15`` (P = 15, C = 16, three
steps) must leave positions 0 to 14 of its five layers as records and
position 15 at the fill.

A job stopped by a bus error must leave exact records for the steps it
completed. The records of the step it stopped in and of later steps may also
keep the fill, because the model cannot tell how far that step got. The
model does not know which steps of an aborted job completed, so every record
of that job may keep the fill.

BAD_TOKEN and BAD_TRIT are both found in the first step of a generation job.
Generation reads only the last min(P, C) prompt tokens, and the job loop
embeds every window row before layer 0 starts, so a job that ends with
BAD_TOKEN has spilled nothing and every line of its K/V buffer is marked
``-``. A cached decode never reads a token from memory, so a bad token cannot
turn up in a later step. A bad trit ends the job when its panel is fetched.
By then no later layer has started, and the faulting layer has not stored its
K/V when the trit is in k or v. A spill of an earlier layer, or of the
faulting layer when the trit is in q, o, gate, up or down, may have been
handed to ``sn_dma`` before the fault. The interface specification lets a
write that is still queued inside the engine at the fault be issued or
dropped, so none of those records is required. After BAD_TRIT in matrix m
of layer l, the model therefore marks the first step's records of layers 0
to l - 1 as ``?``, adds layer l unless m is k or v, and marks every other line
``-``. The records come from a run of the window with code 3 read as 0,
which cannot change them, since they do not depend on the faulting matrix.
Neither document says which of these records must reach memory.

.. list-table::
   :header-rows: 1

   * - Test
     - Fault
     - Lines ``?``
     - Lines written
   * - ``kv_bad_trit_l0_k``
     - k of layer 0, reference shape, P = 9
     - none
     - 0 of 0
   * - ``kv_bad_trit_l2_q``
     - q of layer 2, P = 9
     - layers 0 to 2
     - 358 of 486, layer 2 cut short
   * - ``kv_bad_trit_l3_v``
     - v of layer 3, P = 9
     - layers 0 to 2
     - 486 of 486
   * - ``kv_bad_trit_l1_gate_wbp``
     - gate of layer 1, P = 12, ``+w_bp_pct=97``
     - layers 0 and 1
     - 432 of 432
   * - ``kv_bad_trit_last_down``
     - down of layer 4, last row and column
     - layers 0 to 4
     - 810 of 810
   * - ``kv_bad_trit_blocks_l1_o``
     - o of layer 1, L=3, H=2, C=128, P = 100 (two K/V blocks)
     - layers 0 and 1
     - 1,800 of 1,800
   * - ``kv_bad_trit_blocks_l1_k``
     - k of layer 1, same shape
     - layer 0
     - 900 of 900
   * - ``kv_bad_token_last``
     - token 8 of 9, the last one read
     - none
     - 0 of 0
   * - ``kv_bad_token_block1``
     - token 90 of 100, in the second K/V block
     - none
     - 0 of 0
   * - ``kv_bad_token_score_window2``
     - scoring with ``KV_EN``, token 13 in the second window
     - none
     - 0 of 0

The log counts the lines found as records (``kv_lines_records``), as the fill
where the fill is required (``kv_lines_fill``), left at the fill where that
is allowed (``kv_lines_untouched``) and listed with an empty mask
(``kv_lines_unknown``). It also counts the record lines that equal the fill
under their mask (``kv_lines_record_as_fill``), where a dropped write could
not be seen. The model gives every line a record or the fill, so
``kv_lines_unknown`` is zero in every generated case.

The memory model also checks every write beat into a K/V buffer as it is
taken, against the same lines. A line marked ``-`` must never be written.
Any other line may be written once between resets, and the beat must carry
the line's record under its mask. The job loop spills each position in one
step only, and a spill copies finished records out of the bank, so the
specification allows no other value on the way. Without this check a line
written twice would show only its last value. A reset clears the count,
because the program then runs again from the start. Beats that take an
error response are checked as well. The log gives the number of K/V beats
checked (``kv_writes_checked``).

We planted two faults in a copy of the testbench, applied to memory at the
end of the run just before the comparison. One puts the fill back into the
lines of the last K/V write burst, as a spill dropped in the last step would
leave them. The other copies a record line into the last line of the buffer,
a position that the job loop never spills. The same plants were run on a
copy of an earlier testbench, which compared records only in jobs whose
window never slid and accepted a record line left at the fill.

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - This testbench
     - Earlier testbench
   * - None
     - ``kv_spill_ffn_decode_h16``
     - Passes
     - Passes
   * - Last K/V write burst (8 lines) left at the fill
     - ``kv_spill_ffn_decode_h16``
     - Fails
     - Passes, with 8 lines counted as untouched
   * - Record line written into position 7
     - ``kv_spill_ffn_decode_h16``
     - Fails
     - Passes
   * - Last K/V write burst (2 lines) left at the fill
     - ``kv_aw_stall_p15``
     - Fails
     - Passes, no line compared
   * - Record line written into position 15 of layer 4
     - ``kv_aw_stall_p15``
     - Fails
     - Passes, no line compared

We also ran ``syn_h1_kv`` on copies of its ``kv_expect.hex``. One flipped bit
in a record line, a record line given as the fill, a fill line given as a
record, one line left out and the whole file left out each failed the test.
With every line marked ``?`` the test passed, as it should, because the
engine wrote every record, and adding the flipped bit made it fail again.

The write check and the fault rules were tried the same way, on a copy of
the memory model and on copies of the model, none of them committed. The
memory model copies leave memory as the engine writes it, so the comparison
at the end passes in every row, and only the write check can fail. The model
copies change only ``kv_expect.hex``.

.. list-table::
   :header-rows: 1

   * - Plant
     - Tests
     - Result
   * - None (the copies as committed)
     - ``kv_h1``, ``kv_bad_token_last``, ``kv_bad_trit_l2_q``
     - Pass
   * - Every K/V beat taken twice with its own value
     - ``kv_h1``, ``kv_spill_ffn_decode_h16``
     - Fail, 70 and 144 second writes
   * - An intermediate value (bit 0 flipped) ahead of every K/V beat
     - ``kv_h1``, ``kv_bad_trit_l2_q``
     - Fail, a wrong value and a second write at every K/V beat
   * - The status write also writes the first K/V line with its record or fill
     - ``kv_bad_token_last``, ``kv_bad_trit_l0_k``, ``kv_bad_token_score_window2``
     - Fail, a write to a line that no step spills
   * - Model: no layer spills before a bad trit
     - ``kv_bad_trit_l2_q``, ``kv_bad_trit_last_down``, ``kv_bad_trit_blocks_l1_o``,
       ``kv_bad_trit_l1_gate_wbp``
     - Fail, both at the first spill write and at the end
   * - Model: the faulting layer never spills
     - ``kv_bad_trit_l2_q``, ``kv_bad_trit_blocks_l1_o``, ``kv_bad_trit_last_down``
     - Fail, because this engine spills some or all of the faulting layer
       before the bad panel of q, o or down stops it
   * - Model: records of a fault taken from the window shifted by one token
     - ``kv_bad_trit_l2_q``, ``kv_bad_trit_blocks_l1_k``
     - Fail
   * - Model: one bit of a maximum of layer 0, position 0, flipped
     - ``kv_bad_trit_l3_v``, ``kv_bad_trit_blocks_l1_o``
     - Fail

Every test of the top-level list that uses ``--kv``, slides, decodes or has
a bad token or trit passed in the plain build, 82 in all (``run_top.py -k``
with each name). They compared 45,554 record lines and 38,648 lines that
must keep the fill, and 2,570 lines of aborted or failed jobs kept the fill
where that is allowed. The memory model checked 45,555 K/V write beats, one
of them before the reset of ``reset_write``. No record line equalled the fill
under its mask and no line was listed with an empty mask. The other 221 tests
of the list passed in the same builds, so all 303 passed with the write check
in place, in 11 and 10 minutes of wall time with two workers.

Reads of the K/V buffers are checked against the writes. A read burst that
overlaps a K/V write burst whose response has not yet been taken fails the
test, and a write taken on AW in the same cycle counts as unanswered. The
microarchitecture issues a fill only once every spill write has its response,
and a slave may answer a read ahead of an earlier write, so an earlier read
could return stale records. The log gives the number of K/V reads checked
(``kv_reads_checked``).

The memory model's plusargs ``+rd_lat``, ``+lat_jitter``, ``+r_gap_pct``,
``+bp_pct`` and ``+b_delay`` set the read latency, its jitter, the share of
cycles without R data, the share of cycles with each ready low, and the
largest delay of a write response. Two more act on the write channel alone.
``+w_bp_pct`` replaces ``+bp_pct`` for AWREADY and WREADY, so a test can hold
writes off while reads flow, and ``+aw_hold=N`` keeps AWREADY low until a
burst's AWVALID has waited N cycles. Without them the write readies draw from
``+bp_pct`` as before, and the random stream is unchanged. Seven tests with
backpressure (``kv_aw_stall_p5``, ``kv_aw_stall_p15``, ``ref_bp``,
``syn_bp_lat150``, ``kv_h1``, ``kv_slide_c16`` and ``reset_write``) ran to
the same job cycles on the testbench before and after the change.

``dv/tests/run_top.py`` builds the testbench once per build (full, cut and
stub), generates the cases and runs ``dv/tests/top_tests.txt`` in parallel. A
test marked ``xfail`` runs and is reported, but its failure is a known issue
listed in the README and does not fail the run. The three tests of the stub
build (``tb_stub``, ``tb_stub_reset`` and ``tb_stub_commands``) run the
testbench against a small behavioural stand-in for ``sn_top``
(``dv/tb/tb_stub_engine.sv``). They check the testbench's own memory model,
error injection, reset handling and host commands, not the design.

Interrupt races, counters and outstanding reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+cycle_check`` the testbench keeps its own copy of ``STATUS``,
``RING_HEAD``, ``IRQ_STATUS`` and ``CNT_CYCLES``, built only from what it sees
at the ports: the APB writes, the descriptor requests on AR, and the status
write of each job with its code and its write response. It follows the
Completion and Counters sections of the interface specification. A doorbell
in access cycle t starts ``BUSY`` in cycle t + 2 when the engine is enabled
and idle. The last ``BUSY`` cycle is the second after the status write
response, or the fourth when the response is SLVERR or DECERR, and the next
job can start no earlier than the third cycle after that, which leaves the
two idle cycles of a back-to-back pair. The testbench then checks the
following:

- every ``STATUS`` read returns the ``BUSY`` and ``PENDING`` of its access
  cycle, and every ``RING_HEAD`` read the head of its access cycle
- ``irq`` equals ``IRQ_STATUS & IRQ_ENABLE`` in every cycle, with the job's
  bits set on its last ``BUSY`` edge (``DONE`` for code OK, ``ERROR`` for any
  other code or a failed status write), so it rises in the next cycle
- the first descriptor ``arvalid`` of a job started by a doorbell in cycle t
  comes in cycle t + 5, and no descriptor is requested while ``BUSY`` is 0
- ``CNT_CYCLES`` read at the end equals the copy exactly, with ``CNT_CLEAR``
  zeroing the copy at the end of its access cycle

An aborted job ends on its status write response like any other, two or
four cycles after it, so ``ABORT`` only clears ``ENABLE`` in the copy, also
when the same write sets bit 0. A register is decoded from ``paddr`` bits 11:2,
as the engine must. Every counter read at the end of a test, with
``+counters`` or either check option, must read zero in bits 31:16 of its high
word.

A ``RACE register data address offset`` line of ``apb.txt`` writes ``data``
to ``IRQ_STATUS`` or ``ERR_CODE`` so that the write is taken exactly
``offset`` cycles after the AW handshake of the burst at ``address``, the
status block of the job just started. The program enables only the job's
bit onto ``irq``. From the status write response in cycle b, the job
completes on edge s = b + 2 (b + 4 after an error response), and ``irq``
must rise in cycle s + 1, since the specification decodes it without a
register. A write in cycle s or earlier must leave the new bit or the new
error in place, and a write in cycle s + 1 or later must clear it. A cleared
``IRQ_STATUS`` bit must drop ``irq`` from the cycle after the write, and a
cleared error log must leave ``irq`` high. When the log keeps the error, its
``ERR_CODE`` must hold the code of the status block, with ``RING_ERR`` set
after a failed status write. Each race test fails unless one of its writes
falls in cycle s and another in cycle s + 1.

With ``+counter_check`` the testbench also runs ``+cycle_check`` and checks
two more counters. ``CNT_BUSY`` must equal ``busy_cycles`` of ``meta.txt``,
which ``gen_case.py`` counts from the invocations of the jobs by the rule of
the interface specification (section Counters). ``CNT_BITLINEAR`` is only
checked to lie between ``CNT_BUSY`` and ``CNT_CYCLES``, because its cycles
cannot be seen at the ports. The specification bounds only what an aborted
job adds to ``CNT_BUSY``, so a case with one gives a range in place of
``busy_cycles``. It runs from the count of the other jobs
(``busy_cycles_min``) to that count plus the count of the aborted job's
fault-free run (``busy_cycles_max``), since the job can only have started
some of those invocations.

``tb_axi_chk`` fails a test with more than 16 read bursts between the AR
handshake and the last R beat, and records the largest number seen
(``max_reads_open`` in the log). ``+min_reads_open=N`` fails a test that
never reaches N.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
     - Checks
   * - ``irq_race_done``
     - 12 greedy jobs at L=1, H=1, F=16, V=64, C=2, one doorbell each
     - ``DONE`` cleared 2 to 13 cycles after the status AW of each job. In the
       last run the status response came 4 cycles after the AW, so the
       writes at offsets 6 and 7 fell on the two sides of the completion
   * - ``irq_race_error``
     - 12 BAD_DESCRIPTOR jobs, one doorbell each
     - The same for ``ERROR``, with the same two offsets, and the error log
       still holding slot 0 at the end
   * - ``err_log_race``
     - 12 BAD_DESCRIPTOR jobs, one doorbell each, with the status writes of
       slots 6 to 11 answered SLVERR
     - The log cleared 4 to 9 cycles after the status AW of slots 0 to 5 and
       6 to 11 cycles after it for slots 6 to 11, and emptied after each
       job. The completion fell at offset 6 after OKAY and at offset 8 after
       SLVERR, and each was raced on both sides
   * - ``cnt_score_ref``
     - One scoring window of 19 rows at the reference shape
     - The counters, with ``CNT_CYCLES`` of 111,520 and ``CNT_BUSY`` of 9,310
   * - ``cnt_greedy_kv_slide``
     - Greedy at L=2, H=3, F=80, C=8 with the cache: a prefill of 3 rows,
       five cached decodes and a slid window of 8, with 150 cycles of read
       latency and backpressure
     - The counters, with ``CNT_CYCLES`` of 71,166 and ``CNT_BUSY`` of 1,248
   * - ``cnt_ring_modes``
     - Sampled, scoring and greedy jobs at C of 8, 2 and 6. The second and
       third doorbells come while the first job runs, so the jobs run back
       to back
     - The counters over three jobs, with ``CNT_CYCLES`` of 82,410 and
       ``CNT_BUSY`` of 1,120
   * - ``cnt_status_slverr_kv``
     - Two greedy jobs at L=2, H=1, F=48, C=8 with the cache, posted by one
       doorbell, with backpressure. The status write of job 0 gets SLVERR
     - Both ``IRQ_STATUS`` bits and the log (code OK with ``RING_ERR``,
       detail 0, slot 0) after job 0, two cycles with ``BUSY`` at 0 before
       job 1, ``CNT_CYCLES`` of 26,267 and ``CNT_BUSY`` of 224
   * - ``cnt_status_decerr_score``
     - Two scoring jobs of four windows at L=1, H=3, F=80, C=6 with 150
       cycles of read latency. The status write of job 0 gets DECERR
     - The same, with ``CNT_CYCLES`` of 88,348 and ``CNT_BUSY`` of 1,872
   * - ``axi_reads_16``
     - Greedy at the reference shape with 150 cycles of read latency
     - 16 read bursts outstanding at some point, never 17, and the
       ``+cycle_check`` rules
   * - ``score_p65535``
     - Scoring with P = 65,535 at L=1, H=1, F=16, V=64, C=4, token 9 set to 64
     - BAD_TOKEN with detail 9 in the fourth window, ``SCORED`` of 8, the
       logits of the first three windows, and the ``+cycle_check`` rules

``+cycle_check`` also runs in ``ring_status_slverr`` (two zero descriptors
posted by one doorbell, the first status write answered SLVERR),
``audit_status_fail_detail`` (two BAD_TRIT jobs, the first status write
answered SLVERR) and ``audit_cnt_cycles``. We showed that these checks can
fail by running them on a copy of the testbench with one expectation moved
by one cycle at a time, either way: the last ``BUSY`` cycle, the first, the
descriptor ``arvalid``, the two idle cycles between jobs, the completion
edge of the races, and ``irq`` one cycle late. Each of the 22 runs failed,
as did one that expected ones in bits 31:16 of the high words, and the same
copy with nothing moved passed. A moved end of a job is caught
by the ``irq`` check before the counters are read, and a moved gap between
jobs by ``CNT_CYCLES`` (82,408 against 82,410 in ``cnt_ring_modes``).

``gen_case.py --axi-error-on status`` answers the status write of job 0 with
the response of ``--axi-error`` and leaves the job's own result alone, so
its code stays OK. The memory model drops a write answered with an error,
so the status block keeps its fill, and the scoreboard checks ``GENERATED``
and ``SCORED`` on the beat that the engine issued instead. The program reads
``IRQ_STATUS``, the error log and ``RING_HEAD`` just after the interrupt,
while job 1 still runs, because the ``DONE`` of job 1 would hide a missing
``DONE`` of job 0 at the end. ``CNT_BUSY`` must count both jobs in full, as
for any job that ends with code OK.

The 104 abort tests that the list held before the review of the later
architecture changes, and the two that come with a failed status write, run
with ``+counter_check``, and the hand-written ones
(``abort_in_fetch``, ``audit_abort_pending``, ``audit_abort_disabled``,
``audit_abort_with_enable`` and ``audit_reset_abort_drain``) with
``+cycle_check``, since their ``meta.txt`` gives no count.
``audit_apb_regs``, which writes ``ABORT`` while idle and then a doorbell
while disabled, also runs with ``+cycle_check``. ``--axi-error-on status``
can also go with an abort, and ``abort_status_slverr`` and
``abort_on_logits_status_decerr`` use it, so the aborted job ends four cycles
after its status write response and its log holds ABORTED with
``RING_ERR``. The 106 tests that ``run_top.py -k abort`` selects passed with
these checks in 268 s of CPU. In ``abort_layer`` the aborted job added 684
cycles to ``CNT_BUSY``, so the range check sees a partial job, and in
``abort_early`` it added none.

Four copies of the testbench show that the new checks can fail. With the
completion three or five cycles after an error response in place of four,
both ``cnt_status`` tests fail on the ``irq`` check. With ``GENERATED`` and
``SCORED`` taken from memory after a failed status write, both fail on the
status count. With ``ENABLE`` left set by an ``ABORT`` that also writes bit
0, ``audit_abort_with_enable`` fails on a ``STATUS`` read. ``abort_early``
and ``abort_in_fetch`` ran on every copy and passed, as they should, since
their status writes are answered OKAY and their ``ABORT`` writes bit 0 as 0.

The high words of the counters stay zero in these tests, since none gets
near 2^32 cycles or bytes, so bits 47:32 are only seen at zero. ``score_p65535`` reaches neither the last window nor a row index
above 7, because scoring all 65,534 rows would take millions of cycles.

Requests that meet
~~~~~~~~~~~~~~~~~~

Section Where requests meet of the interface specification gives the outcome
of every place where two requests meet on a register, a slot or a buffer.
The table below names the test of each rule, and the ``meet_`` tests cover
the rules that no other test reached. The 37 tests that the table names
passed at seed 1 (``run_top.py -k NAME``), and so did ``kv_aw_stall_p15`` and
``kv_slide_c16`` for the K/V row.

``meet_abort_at_end`` runs ten rounds, each on its own pair of slots after a
``RESET``. A round posts two jobs, waits for the status write of the first on
AW (``WAIT_AW``) and writes ``ABORT`` 0 to 9 cycles later. Whatever the cycle,
the first job must keep code OK in its status block and in ``IRQ_STATUS``,
``ENABLE`` must read 0, the head must be 1 or 2, and ``BUSY`` must read 0
2,000 cycles after the write. The second job is long enough that it would
still be busy then had it run to its end. Its status block, tokens and logits
are masked in ``expect_patch.hex``, because whether it was taken depends on
the cycle. In the seed 1 run the status write response came 4 cycles after the
AW handshake, and the ``ABORT`` writes fell 2 to 11 cycles after it. Rounds 0
to 4 fell on or before the job's last ``BUSY`` cycle, round 5 in the first
idle cycle after it, where the second job was not taken, and round 6 in the
cycle that took the second job, which ended with ABORTED 15 cycles later. In
rounds 7 to 9 the second job was running. A copy of the case that reads
``STATUS`` 10 cycles after each ``ABORT`` in place of 2,000 fails in round 6,
so the check sees a job taken in that cycle.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Rule in ``interface.rst``
     - Test
   * - Doorbell while a job runs
     - Registers while a job runs
     - ``ring_doorbell_each``, ``cnt_ring_modes``
   * - Doorbell written back over posted slots
     - Registers while a job runs
     - ``meet_tail_withdraw``
   * - Doorbell written to the head while a job runs
     - Registers while a job runs
     - ``meet_tail_at_head``
   * - Doorbell not below ``RING_SIZE`` while a job runs
     - Register access rules
     - ``audit_enable_toggle``, ``reg_rules_job``
   * - ``RING_BASE`` or ``RING_SIZE`` while enabled or busy
     - Register access rules
     - ``reg_rules_job``, ``audit_enable_off_mid_job``
   * - Read-only register written while enabled or while a job runs
     - Register map
     - ``reg_rules_job``, ``meet_tail_withdraw``
   * - ``ENABLE`` cleared, or cleared and set, while a job runs
     - Register access rules
     - ``audit_enable_off_mid_job``, ``audit_enable_toggle``
   * - Doorbell against the engine's check after a job
     - Register access rules
     - ``cnt_ring_modes``, ``irq_race_done`` (``+cycle_check``)
   * - ``CNT_CLEAR`` while a job runs
     - Counters
     - ``meet_cnt_clear_busy`` (``+cycle_check``)
   * - Counter read while it counts
     - Registers while a job runs
     - None
   * - ``STATUS`` or ``RING_HEAD`` read as a job completes
     - Completion
     - Every ``+cycle_check`` test
   * - Repeated reads, no side effect
     - Registers while a job runs
     - ``audit_status_write_ok``, ``audit_irq_mask``
   * - Write with a strobe clear, with ``ABORT`` in it
     - Ports
     - ``audit_pstrb_ignored``
   * - ``IRQ_STATUS`` cleared as the job sets its bit
     - Completion
     - ``irq_race_done``, ``irq_race_error``
   * - ``IRQ_STATUS`` cleared for one bit as the engine sets the other
     - Writes against the engine's own updates
     - None
   * - Error log cleared as a new error arrives
     - Completion
     - ``err_log_race``
   * - Error while the log is full
     - Writes against the engine's own updates
     - ``audit_err_log_full_status``, ``audit_err_log_full_desc``
   * - ``IRQ_ENABLE`` written as a job completes
     - Completion
     - None on that edge. ``irq`` is compared in every cycle under
       ``+cycle_check``
   * - Two errors in one job
     - Writes against the engine's own updates
     - ``audit_bad_token_two``, ``audit_status_fail_detail``
   * - ``ABORT`` while idle
     - ABORT
     - ``audit_apb_regs``
   * - ``ABORT`` and ``ENABLE`` in one write
     - ABORT
     - ``audit_abort_with_enable``
   * - ``ABORT`` with ``ENABLE`` at 0 while a job runs
     - ABORT
     - ``audit_abort_disabled``
   * - ``ABORT`` with slots pending
     - ABORT
     - ``audit_abort_pending``
   * - ``ABORT`` while the descriptor is read
     - ABORT
     - ``abort_in_fetch``
   * - ``ABORT`` twice
     - ABORT
     - ``meet_abort_twice``
   * - ``ABORT`` against the job's own end before its status write
     - ABORT (order free)
     - None
   * - ``ABORT`` after the status write is issued
     - ABORT
     - ``meet_abort_at_end``, rounds 0 to 4
   * - ``ABORT`` in the first cycle after a job
     - ABORT
     - ``meet_abort_at_end``, round 5
   * - ``ABORT`` as the next slot is taken
     - ABORT
     - ``meet_abort_at_end``, round 6
   * - ``ABORT`` against ``rst_n``
     - Reset
     - ``audit_reset_abort_drain``
   * - Two jobs writing the same logits
     - Memory shared between requests
     - ``meet_chain``, ``meet_chain_fast``
   * - A job reading tokens an earlier job wrote
     - Memory shared between requests
     - ``meet_chain``, ``meet_chain_fast``
   * - K/V record read back in the same job
     - Memory shared between requests
     - Every ``--kv`` test (``kv_reads_checked``)
   * - Generated token read back in the same job
     - Memory shared between requests
     - None
   * - Descriptor read once per job
     - Memory shared between requests
     - None
   * - A job's outputs over its own inputs or over each other
     - Memory shared between requests
     - None
   * - ``rst_n`` during traffic
     - Reset
     - ``reset_early``, ``reset_write``, ``reset_mid``, ``reset_mid_score``,
       ``reset_mid_sampled``, ``audit_reset_regs_mid``
   * - APB access inside or across reset, and just after it
     - Reset
     - ``audit_reset_access``, ``tb_stub_commands``
   * - ``rst_n`` with a status write in flight
     - Reset
     - ``audit_reset_status_write``

The rules without a test need something the testbench does not have. A
counter read in mid-count needs the expected count of its access cycle, which
``+cycle_check`` keeps only for ``CNT_CYCLES`` and compares only at the end
of a test. ``RACE`` checks only the bit of the job it races, so it cannot
clear the other bit on the completion edge. Nothing places an ``IRQ_ENABLE``
write or an ``ABORT`` on a cycle before the status write, because the host
program can only wait for bursts that have been issued. The model cannot
give the values of a job whose outputs overlap its inputs, and the testbench
has no command that writes memory during a run, so a descriptor changed in
mid-job or a token read back cannot be shown.

Spills under write backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFN phase writes its F store over the K/V bank, so it must not start
while a spill still has records to read out of the bank. A spill stays open
only while ``sn_dma`` cannot take its records, which happens once its four
collected write bursts (DMA read and write paths, below) are full and AW or
W is held low. The ``kv_spill_ffn``
tests hold the write channel off with ``+w_bp_pct`` or ``+aw_hold`` and leave
reads free, so the job reaches the FFN phase quickly and then waits for the
spill. Each test is meant to make the first F store write follow the spill's
done as closely as the sequencer allows. An F store write that came early
would overwrite records not yet read out, which the testbench sees as wrong
K/V records in memory and, where a later cached step reads them, wrong logits.

A cached decode spills one record of ``2 D + 8 H`` bytes, and the fill at
the start of the layer has already waited for every earlier spill write to be
answered, so the spill meets an empty write queue. At the reference shape the
record is 18 beats and the collected bursts take it whole, so a decode spill
there is done as soon as it is read out, whatever the bus does. The decode
test therefore runs at H = 16, where a record is 72 beats, more than the 64
beats of the collected bursts and the 4 W beats together. It holds each AW
for 10,000 cycles, which is longer than the reads of the Q and O weights
(4,096 beats each).

The ports do not show when the FFN phase starts. As evidence that a spill was
waited on, the log gives ``kv_write_stretch_max``, the longest run of cycles
with K/V record data on AW or W still to be taken, and ``kv_read_gap_max``,
the longest such run without any read or other write that ends in a read
outside the K/V buffers. In a one-layer job a long gap is most likely the FFN
phase waiting for the spill, but the ports cannot tell it from other pauses
in reading. The figures below are from one run at ``-j 2`` on the shared
machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Job
     - Write channel
     - Spill waited on
     - Job cycles
     - ``kv_read_gap_max``
   * - ``kv_spill_ffn_ref_p16``
     - Reference shape, prefill of 16 rows and one cached decode
     - ``+w_bp_pct=97``
     - 16 records of 18 beats in every layer of the prefill
     - 111,336
     - 4,878
   * - ``kv_spill_ffn_ref_p16_b300``
     - The same with another image
     - ``+w_bp_pct=97 +b_delay=300``
     - The same
     - 111,611
     - 4,878
   * - ``kv_spill_ffn_l1_h8``
     - L=1, H=8, F=96, C=32, prefill of 12 rows and two cached decodes
     - ``+w_bp_pct=97``
     - 12 records of 36 beats
     - 47,648
     - 7,364
   * - ``kv_spill_ffn_h16_p8``
     - L=1, H=16, F=48, C=16, prefill of 8 rows and one cached decode
     - ``+w_bp_pct=97``
     - 8 records of 72 beats
     - 63,072
     - 4,082
   * - ``kv_spill_ffn_cut_p20``
     - Cut build, reference shape, prefill of 20 rows (FFN blocks of 9) and
       one cached decode
     - ``+w_bp_pct=97 +b_delay=300``
     - 20 records of 18 beats in every layer of the prefill
     - 148,415
     - 5,766
   * - ``kv_spill_ffn_decode_h16``
     - L=1, H=16, F=48, C=8, prefill of one row and one cached decode
     - ``+aw_hold=10000 +w_bp_pct=50 +b_delay=300``
     - One record of 72 beats in each step
     - 172,604
     - 21,342
   * - ``kv_spill_ffn_aw_hold_l1``
     - L=1, H=4, F=336, C=32, prefill of 16 rows and one cached decode
     - ``+aw_hold=1000``
     - 16 records of 18 beats
     - 56,112
     - 24,932

Every test passed, with every K/V line as the model gives it.
The two ``kv_aw_stall`` tests hold AR as well, through ``+bp_pct=95``. In
``kv_aw_stall_p15`` the window slides in the last step, and its records are
compared like those of the other tests. The K/V
read check was shown to fail on a copy of the testbench that counted every
K/V write burst as unanswered for ever. There ``kv_aw_stall_p5`` and
``kv_spill_ffn_decode_h16`` both failed on their first fill read of a spilled
record.

Unit testbenches
----------------

The hardest units have testbenches of their own in ``dv/unit``, each with
expected values from a Python generator or testbench functions written from
the contract.

Each testbench draws its random traffic from a seed given by ``+seed``, with a
fixed default. ``make unit`` runs the default and then the extra seeds listed in
the unit's ``seeds.txt``, which were picked from a sweep of 100 to 200 seeds per
unit for the paths furthest from the default. Note that Verilator gives every
process that forks or calls ``process::self`` its own generator, which
``$urandom(seed)`` does not reseed, so the shared ``seed_random`` function seeds
both. ``make coverage`` runs the default seed only.

.. list-table::
   :header-rows: 1

   * - Test
     - Units
     - Main cases
   * - ``dma``
     - sn_dma
     - Random traffic from every client, latency up to 150 cycles,
       backpressure, errors, flush and reset in mid-traffic, read throughput
   * - ``csr``
     - sn_csr
     - Reset values, access types, PSLVERR, ring rules, W1C against a
       same-cycle event, abort, access in the first cycle after reset
   * - ``cmd``
     - sn_cmd
     - Exact operation sequences for generation and scoring, every descriptor
       check, faults, aborts, ring access errors. As in sn_dma, a flush drops
       every read beat the bus model still owes, and a knob holds read beats
       apart
   * - ``mm``
     - sn_wld, sn_tmx
     - Panels and blocks against a model, odd block sizes, clipped last panels,
       paired gate and up, code 3, table loads
   * - ``rnd``
     - sn_rnd
     - Every rounding site at every tie and sign, scale and quantize stages at
       the bounds, the vector divider with both clients
   * - ``rope``
     - sn_rope
     - Random heads and positions, bypass order
   * - ``ffn``
     - sn_ffn
     - Residual saturation both ways, SiLU at j of 1023, 1024 and beyond,
       negative gates, Q pass-through
   * - ``nrm``
     - sn_nrm
     - Random rows at every H from 1 to 16, a row of 4096 at D = 32, 96,
       128, 160 and 512, ties of ``R(8 S, 16)`` on even and odd quotients,
       rows of -524288 and +524287 at D = 512, an all-zero row, the rows of
       the specification that place R and 4295, the largest output, A8 over
       A and F, flushes. ``u`` and ``r`` of every norm row are compared with
       the model as well as the outputs
   * - ``head``
     - sn_head
     - Embedding, logits and argmax at V = 192 and 8192, the head dot at its
       maximum, ties
   * - ``sample``
     - sn_head_sample
     - Top-40 order with ties, words 0 and 2^32-1, xorshift32 words, targets on
       a cumulative boundary
   * - ``spm``
     - sn_spm
     - Every port against a model array, ordering under contention (held
       requests), the F store in place, both builds
   * - ``att``
     - sn_att
     - Heads at H = 3, 4 and 16, causal mask, j of 1024 and 1025, the clamp

Coverage
--------

``make coverage`` builds the top-level testbench and every unit testbench
with Verilator's line and user coverage, runs the whole top-level list and
every unit test, merges the results and reports each RTL file under ``rtl/``
(the checkers, macro models, interfaces and package are left out). A line is
covered when a coverage point spanning it was hit. Every arm point counts as a
branch: both arms of each if (including an implicit else), each case item
including the default, and both arms of each conditional operator. The check
fails below 90% of lines or branches, on an exclusion without a reason in
``dv/coverage/exclusions.txt`` (there are none), and on any cover point of
``dv/coverage/cover_points.txt`` that was never hit. The cover points are
``cover property`` statements in the bound checkers for the corner cases of
the requirements: an argmax tie, j of 1024 and beyond, a clamped
dequantization, residuals saturating both ways, an all-zero A8 row, ties of
the RMS sum at H = 16 on even and odd quotients, the largest root, a 4 KiB
split, an odd accumulator block, a clipped panel, code 3, spill, fill, a flush
in mid-operation, DECERR and SLVERR.

Verilator 5.052 records no hits on case items inside functions that are
evaluated from continuous assignments, so a few such items in ``sn_wld_tbl``,
``sn_spm`` and ``sn_ffn`` read as missed although they run. They are counted
as missed, not excluded.

Formal
------

``make formal`` runs every task of every ``dv/formal/*.sby`` file and every
deliberate test bug of ``dv/formal/planted.tsv`` through ``dv/formal/run.py
all``, in one pool of ``FORMAL_JOBS`` jobs with a time limit per job, and the
divider comparison runs in simulation beside the pool. A task passes only on
PASS. A test bug is applied to a copy of ``rtl`` and ``dv`` and passes only if
its task ends FAIL with a counterexample. ``make formal-prove`` and ``make
formal-planted`` run either half on its own. Each task runs with its own
status database, because the tasks of one file run at once. Every property
proved here is also a concurrent assertion in a bound checker, so each test
that contains the unit checks it too.

The pool starts the longest jobs first. It takes their CPU times from the last
run in the same output folder (``build/formal/cpu_times.tsv``), or in a fresh
folder from the rough figures at the top of ``run.py``. In file order the
divider tasks started last and set the wall time. sby starts each engine in
its own process group and leaves an engine it stops unreaped, so the runner
makes itself the subreaper of its jobs. It charges every process it reaps to
the task it ran for, and kills whatever is left of a task once sby exits or
the time limit passes. Before that, a task that ran out of time left its
solvers running, and the CPU figures missed every engine that sby stopped.
``--only`` runs a subset, for example ``python3 dv/formal/run.py all --only
'abort *' 'planted abort-*'``.

Vector divider
~~~~~~~~~~~~~~

The vector divider core of ``sn_rnd`` is proved equal to a plain restoring
divider, with the contract's rounding and saturation, at 12-bit
numerator and divisor widths. The core is used as built, with its parameters
narrowed. SymbiYosys proves it by k-induction at depth 12 for two output
widths (20 bits, where S never clamps, and 8 bits, which exercises the
clamp), backed by bounded runs of depth 24 and a cover trace. The proof uses
one lane, because the lanes are identical copies that share only the
per-vector divisor state. The same comparison runs in Verilator over every
12-bit numerator and every divisor from 1 to 4095 on all eight lanes.

FIFO
~~~~

The FIFO proof (``dv/formal/fifo.sby``) runs ``sn_fifo`` with free inputs on
both sides and tracks two words that the solver picks by their push index,
the i-th and the j-th push after reset or flush with i < j. The i-th pop must
carry the i-th word with its data, and the j-th pop must carry the j-th word
after the i-th has left. Because every pair of indices is covered, no word is
lost, duplicated or reordered, whatever the data. The same harness checks that
no push is taken while the FIFO is full, counted from the handshakes alone.
We prove it at depth 4, where the pointers wrap, and at depth 3, where they
wrap below a power of two. The tracker sits inside the FIFO through a bind so
that its induction invariants can name the pointers and the storage.

Spill guard
~~~~~~~~~~~

The spill proof (``dv/formal/spill.sby``) covers finding 1 of the design
review. From the take of a spill until its last bank read has been answered,
the spill owns the K/V arrays, so the following must not happen:

- a fill write to the K/V array,
- an F store write (a vector write to region F or a code write to the F codes),
- a K/V store into one of the spill's rows,
- a done for the spill.

A client write that was taken at the ports of ``sn_spm`` up to the cycle of
the take can still wait in the hold stage after it. Such a write belongs
before the spill, so it may be granted inside that window, but only ahead of
the spill's first read. The harness follows every client write from its
handshake at the port to its grant, which tells these writes apart from any
later one, and it checks that no spill read is granted while an F store write
or a K/V store into the spill's rows is still waiting. It also counts the
spill's reads on its own (four per head and row) and checks that every spill
read falls inside the open spill and its rows. The cover task reaches a held F
store write and a held K/V store into the spill's rows that are granted after
the take (``c_f_store_after_take`` and ``c_kv_store_after_take``), so the
exception is not empty.

``sn_spm`` runs with the cut parameters (C_CAP = 32, H_CAP = 4, F_CAP = 336)
and every client interface is a free input. The three storage blocks
(``sn_spm_vec``, ``sn_spm_code`` and ``sn_spm_kv``) are cut out, so their data
and ``room`` outputs are free in every cycle. This covers any behaviour of
the banks. The hold stage and arbiters in ``sn_spm_arb``, the response
pipeline, the spill and fill and the output FIFO are used as built. The
clients follow the rules that ``sn_cmd`` keeps, and every rule is stated on
the ports of ``sn_spm``, ahead of its hold stage:

- one operation at a time from take to done,
- a spill or fill of 1 to C_CAP rows that fit the bank,
- a head count from 1 to H_CAP that holds still while an operation is open,
- no F store write and no K/V store into the spill's rows offered while the
  spill is open.

A write offered in the same cycle as the spill needs no rule of its own,
because the proof shows that it lands ahead of the spill's first read like
any earlier write. For the induction we tie the harness's waiting writes to
the hold registers and show that clients are taken only while nothing is
held. The proof therefore shows that ``sn_spm`` raises done only after the
bank has answered every read, that its own fill cannot overlap a spill, and
that no spill read overtakes a write taken before the spill. Note that the
rows rule is narrower than the review's wording, because ``sn_cmd`` lets the
K/V stores of the next 64-row block start while the previous block's spill is
pending. Those rows never overlap.

Every formal property also runs as a concurrent assertion in simulation. The
FIFO checker keeps a reference queue of the words held, and ``sn_spm_chk``
carries the ownership properties together with the client rules above, so every
test that contains ``sn_spm`` also checks that its clients keep them. In a copy
in which ``sn_cmd`` offers the spill without waiting for its units to go idle,
``ref_c16_slide_kv`` and ``kv_aw_stall_p15`` stop on
``a_spill_kv_store_excluded``.

The bounded tasks leave out the induction invariants (``NO_INVARIANTS``), so a
planted bug shows up on the properties themselves. The planted bugs ``spill-3``
and ``spill-4`` let the clients be taken while a write is held, so a spill read
can overtake a held F store write or K/V store into its rows. We also ran both
against a harness that states the F store and K/V rules after the hold stage,
as this one did before. That harness assumes such a held write away, and both
bugs passed its bounded run and its proof.

Sequencer spill rules
~~~~~~~~~~~~~~~~~~~~~

The spill guard above assumes two client rules at the ports of ``sn_spm``.
The sequencer proof (``dv/formal/cmd_spill.sby`` and
``dv/formal/cmd_spill_bmc.sby``) shows that ``sn_cmd_layer`` keeps them. From
the take of an ``OP_SPILL`` until its done, the sequencer never offers:

- an operation whose unit writes the F store or the F codes, which is a gate
  or up matmul (``sn_ffn`` writes the up results into region F) or an
  ``OP_A8`` with ``codes`` set to ``CREG_FCODES`` (``sn_nrm`` writes its codes
  into the region that ``codes`` names),
- a K or V matmul whose rows ``row`` to ``row + count - 1`` meet a row of the
  spill. ``sn_tmx`` tags each beat with its window row, and ``sn_rnd`` stores
  K and V codes at that position of the bank.

The destinations were read from those units and are not part of the proof.
Both rules are checked on ``valid``, so an operation counts from the first
cycle it is offered. A third property (``a_spill_take_quiet``) shows that no
norm and no matmul of either epilogue sink is still open when the spill is
taken, so no write issued earlier can land inside the spill either.

``sn_cmd_layer`` runs as built, with runs of up to 256 rows and
FFN_ROWS = 64. The job and every unit are free inputs held to these rules:

- a run has 1 to 256 rows with its head rows inside them, and the layer count
  (1 to 12) holds still,
- a unit or sink raises done only for an operation it took in an earlier
  cycle, after any number of cycles,
- a fault (``halt``) flushes every unit and closes the spill, so nothing taken
  before it completes after it,
- every ``ready``, the window tokens, the head result and ``wr_idle`` are
  free.

The ``prove`` task passes by k-induction at depth 4. The helper invariants in
``dv/formal/cmd_spill_track.sv`` tie the harness counts to the pending counts
of the loop, say where the loop can be while a spill is open (the K/V blocks,
the attention phase and the first FFN norm) and that the next K/V block
starts at the spill's end. They copy the state encoding of ``sn_cmd_layer``.
The ``bmc`` task runs the same harness without the invariants to depth 35
with ``abc bmc3``. That depth reaches a one-row run through its spill, the
spill's done and the first F store operation after it, as the ``cover`` task
shows at step 34 (``c_f_store_after_spill``).

The nearest approach is three cycles from the done to the gate matmul: the
FFN norm is offered in the next cycle, and the matmul waits for the norm's
done to clear the vector count. ``c_f_store_nearest`` reaches it at step 34.
A scratch run of the ``prove`` task with an added assertion that no F store
operation comes sooner also passed.

The planted bugs ``cmd_spill-1`` (the FFN norm does not wait for the spills)
and ``cmd_spill-2`` (the loop repeats the K/V phase after its last block)
make the ``bmc`` task fail at steps 34 and 22, on
``a_f_store_outside_spill`` and ``a_kv_store_outside_spill``. A next K/V
block that starts one row early overlaps only in runs of more than 64 rows,
beyond the bounded depth. Against the ``prove`` task it breaks the helper
invariant ``a_spill_behind``, which gives UNKNOWN rather than a trace, so it
is not in the table.

``sn_cmd_layer_chk`` carries the three properties with its own completion
tracking, so every top-level test checks them. It tracks the open spill and
its rows with ``sn_cmd_spill_track_chk``, the same module the proof harness
uses, so both check the rules against one definition of the spill and of
the F store and K/V writers. Its cover
``c_f_store_after_long_spill`` is hit by the first F store operation after a
spill whose done came at least 65 cycles after its take, when the FFN norm
was offered in the first cycle after that done. In a run of ``kv_aw_stall_p15`` and
``kv_aw_stall_p5`` built with ``--coverage-user`` it was hit twice in
``kv_aw_stall_p15`` and not at all in ``kv_aw_stall_p5``.

We also applied each planted bug to a copy and ran ``kv_aw_stall_p15``.
With ``cmd_spill-2`` the test stopped on ``a_kv_store_outside_spill``. With
``cmd_spill-1`` it stopped on the older ``a_ffn_after_spill``, which checks
the norm itself. With that assertion also removed from the copy,
``kv_aw_stall_p15``, ``kv_aw_stall_p5`` and ``ref_c16_slide_kv`` passed,
because each spill closed while the early norm was still running. Those
tests hold reads back as much as writes, so the norm was as slow as the
spill. The ``kv_spill_ffn`` tests leave reads free. On the same copy all six
of them, and ``kv_spill_ffn_aw_hold_l1``, stopped on
``a_f_store_outside_spill``, so the F store rule does fire in simulation.

``kv_spill_ffn_aw_hold_l1`` leaves the widest margin. Its prefill spills 16
records of 18 beats (288 beats, well past the 64 that ``sn_dma`` collects)
with every AW held for 1,000 cycles. On the design its longest pause in
reading (``kv_read_gap_max``), most likely the FFN phase waiting for the
spill, is 24,932 cycles, against 4,878 in ``kv_spill_ffn_ref_p16``. Mutant
row 32 (Mutants, below) makes the sequencer count a spill as done in the
cycle ``sn_spm`` takes it. ``a_ffn_after_spill`` trusts that same count and
stays quiet, and the test stops on ``a_f_store_outside_spill``.

DMA read and write paths
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/dma_rd.sby`` and ``dv/formal/dma_wr.sby`` prove the two halves of
``sn_dma`` on their own, ``sn_dma_rd`` and ``sn_dma_wr`` as built with two
clients. Each is run from the repository root, for example
``sby -f --prefix build/formal/dma_rd dv/formal/dma_rd.sby``. The clients and
the AXI slave are free inputs, held to the handshake rules of the interface
specification and of the bus clients in the microarchitecture: a request holds
until it is taken or flushed, never asks for zero words or beats, and a token
write is one beat. The slave returns R only for a burst whose AR it has taken
and B only once the last W beat of a burst has gone.

The AR and AW channels carry no client, so the harnesses tag each request by
its address. The top address bit names the client, and on the write side the
next bit marks a token write. No decision in either path looks at address
bits above the 4 KiB page offset, so the tags change none, and they let the
harness tell on the bus which client a burst belongs to. To keep the state small we also hold addresses in
the low 64 KiB below the tags, reads to at most 128 words and writes to at
most 40 beats. That still gives requests of three bursts and 4 KiB splits.
The queues keep their built depths (16 bursts in flight, 4 collected write
bursts, 4 W beats), because the RTL fixes them as local parameters. Data and
strobes are left free and drop out of the model.

Most properties follow one burst that the solver picks at its AR or AW
handshake. The harness counts the bursts still ahead of it and then checks
its beats, so one free choice covers every burst without a model of the whole
queue. For example, ``a_route`` says that every beat of the picked read burst
leaves on the client named by its AR address.

Induction needs a few helper assertions that tie the harness counters to the
queues inside each unit (burst count and pointers, queue entries, request
slots). They name internal signals and must follow them when the RTL
changes. The queue entries are read at fixed indices through
``--no-implicit-memories``, and the design is mapped to gates before the
proof, so unused fields of each entry fall out of the model. The same
properties, without the address tags, are concurrent assertions in
``sn_dma_rd_chk`` and ``sn_dma_wr_chk``, so they also run in the ``dma`` unit
test and every top-level test.

Each file also has a cover task (depth 24 for reads, 16 for writes). It
reaches a picked burst that ends after several beats, a read request split
over several bursts, 16 read bursts in flight, a token write whose B comes
after a flush and an AW presented while beats of the next burst are already
buffered. ``dma_rd.sby`` adds a bounded run of depth 22, deep enough to hold
17 bursts, for the planted bug that the proof of depth 10 cannot reach. That
run uses ``abc bmc3`` and catches the other planted bugs of the read path in
less time than the proof, so all five rows run against it.

The read path reports a response error once per burst, on its first error
beat. A burst of two beats that both return SLVERR raises ``err`` once.
``a_err_once`` states that rule, and every error beat is still flagged to its
client.

Abort progress
~~~~~~~~~~~~~~

The abort group (``dv/formal/abort.sby``) checks that an abort empties the bus
and ends the job with its status block. ``abort_formal.sv`` runs ``sn_cmd`` and
``sn_dma`` as built, at capacities C 4, H 1, F 16 and P_ROPE 4, and drives the
ring registers and the abort pulse of ``sn_ring_if`` directly. The datapath is
cut at the operation interfaces. Each of the six units is a free model that
takes operations, raises ``done`` or ``fault`` only while it holds one, and is
emptied by ``job.flush``. The two epilogue sinks answer ``last_done`` in the
same way. The bus clients of wld, head and spm request freely while their unit
holds an operation and are quiet from the cycle after the flush. The real units
do the same, as ``abort_quiet.sby`` proves (Bus clients after a flush, below).
Client reads are at most 8 words and client writes at most 2 beats. Every read
returns the words of a small descriptor (L 1, H 1, F 16, V 64, C 2) with MODE,
KV_EN, P and N partly free, so token reads see those words too and can give a
bad token. Response codes are free, so bus errors can
meet the abort.

The AXI slave (``abort_slave.sv``) answers in order. ``READY_WAIT`` bounds the
cycles from a valid to its ready on AR, AW and W, and ``RESP_WAIT`` bounds the
cycles an owed R beat or B response can be held back. With both at zero the
slave is always ready and presents each beat or response in the cycle after
it is owed, which is the slave of every task except ``fetch``.

``abort_dma_formal.sv`` takes ``sn_dma`` alone with all seven clients free up to
one flush, and quiet after it. This is where outstanding bursts of several
clients meet the flush, because the clients can load the bus from the first
cycle after reset instead of waiting for the descriptor and the shape.

Every run is a bounded model check from reset (step 0), so it covers the aborts
or flushes that come early enough for the limit to elapse inside the depth.
The abort age is 1 in the cycle after the ``ring.abort`` pulse, and the flush
age is 1 in the cycle after the flush. The last descriptor beat reaches
``sn_cmd`` in step 11 at the earliest, so the ``top`` task checks aborts in
steps 12 and 13. Its limit was age 18 until ``sn_cmd_layer`` took ``wr_idle``
through a flop and the write arbiter of ``sn_dma`` moved to the requests of the
previous cycle. The first run after that change failed at age 19 on an abort
in step 12, so the task now checks completion by age 19 at depth 34, one step
deeper to keep the same two abort steps. The ``drain`` task checks every completion after an abort up
to step 29, and the ``dma`` task checks flushes up to step 6. A planted bug
makes each of them fail, and the cover task reaches a flush with both read
and write bursts open in step 6. The drain properties run in their own task at
depth 30, because all three properties in one run at depth 33 took 240 s of
CPU time.

A fault during the descriptor fetch (an abort, or SLVERR or DECERR on any
descriptor beat) used to hang the ring. The flush that follows the fault drops
the descriptor read in ``sn_dma`` (the request slot if its burst was not yet
issued, the beats otherwise), and ``R_FETCH_DATA`` waited for a last beat that
never came, so ``BUSY`` stayed high. The ring now leaves the fetch in the cycle
after the collector takes the fault, stops requesting the descriptor, and waits
in ``R_DRAIN`` until the flush has gone out and both bus directions are idle.
Every beat of a burst already on AR is therefore back before the status block
is written. No job traffic can follow such a fault, so the ring skips the
settle time of ``R_DRAIN`` there. ``sn_cmd_ring_chk`` checks in simulation that
the fetch is over once the flush has gone out (``a_fetch_before_flush``).
The top-level tests ``abort_in_fetch`` (ABORT a few cycles after the doorbell,
with 150 cycles of read latency) and ``ring_desc_slverr_beat`` (SLVERR on the
second descriptor beat only, with gaps in R) and two cases of the ``cmd`` unit
testbench hit both paths. Each of them hangs with the ring as it was before.

The ``fetch`` task lets the abort fall anywhere from the descriptor request
on, with a slave that holds each ready one cycle and each R beat and B
response up to two. A first run with the limit of the ``top`` task (age 18)
failed on the time limit, never on a hang: an abort after the descriptor AR
was taken must wait for that burst to drain, and every wait of the slave adds
to it. In the worst trace found the job completed at age 32. The task now
checks completion by age 39 at depth 52, which covers every abort up to step
12 and passes. These bounds belong to the small slave of the harness. The
2,000-cycle figure of the specification is checked in simulation below.

The job loop group (``dv/formal/abort_loop.sby``) lets the abort fall inside
the loop. It uses the same harness with ``LOOP_PHASE`` set, and each task
assumes that the abort pulse comes only while its phase is open: a matmul held
by tmx (``matmul``), an attend held by att (``attend``), a spill or a fill held
by spm (``spill``, ``fill``), or a logits row held by head (``logits``). Every
task checks all three properties with the limit at age 24. The descriptor is
the smallest that reaches the phase, a greedy job at L 1, H 1, F 16, V 64,
C 2 and P 1. N is 1, except for the fill, whose cached decode needs a second
step, so N is 2 there. KV_EN is set for the spill and the fill only. Reads
after the descriptor return token 0, because the KV_EN bit would otherwise be
read back as a bad token.

A free environment does not get this deep. With the units free from reset,
the cover of an abort in a matmul had reached only step 35 after two minutes,
and the first matmul is held in step 65. So the job runs in its fastest form
until its phase first opens. The ring holds this one job from reset (base 0,
head 0, tail 1), no unit faults, every response is OKAY and the slave answers
at once. Up to the phase every unit is ready, is done in the cycle after its
take and keeps its bus client quiet, and both sinks answer at once. From the
first cycle of the phase on, ready, the sinks and the bus clients are free as
in the other tasks, except that a unit is done at most 4 cycles after its take
or its previous done (``DONE_WAIT``). The spm client only reads while spm
holds a fill and only writes while it holds a spill, because ``sn_spm_spill``
issues cache reads for a fill and cache writes for a spill and nothing else.
Bit 12 of every unit write address is forced high, which keeps unit writes
out of the ring slot. The first runs without it failed the spill and logits
tasks on ``a_abort_status_last``, because a free unit write to the status
address counted as the status block.

Each proof task therefore checks the aborts in the first three cycles of its
phase, with the unit and bus timing free from the phase on. The cover task of
each phase must reach an abort in the phase (``c_abort_in_phase``) and the
completion after it (``c_abort_done``) from reset, and sby fails a cover task
when a cover is left unreached. The covers use ``smtbmc`` with yices and skip
the steps before the phase.

A bounded run from reset spends its time on the last steps, where the whole
job so far is part of every query. The fill opens in step 123, after a full
first step of the job, and its proof took 67 minutes of CPU time at depth 150,
most of it in the last ten steps. We therefore start each proof three steps
before its phase opens, from the state the job reaches there, and run it for
30 steps. That covers the same steps as a run from reset to depth 92, 101,
95, 150 and 121.

``dv/formal/abort_start.sv`` wraps the harness. For its first ``START`` cycles
it drives the inputs that the loop assumptions fix (reset in step 0, the ring
registers, no abort, no fault, OKAY responses, every unit ready and done at
once, both sinks at once, no client requests) and leaves every other input
open. In the ``.sby`` script Yosys simulates those cycles with the open
inputs at x, after ``dffunmap`` so that flop enables and resets become
multiplexers, and ``sim -w`` makes the state it reached the initial state of
the proof. Without ``dffunmap``, ``sim`` keeps a flop whose enable or reset
is x at its old value, which would not be conservative. On small designs
``sim`` gave x wherever an x input could change the result for ``$add``,
``$sub``, ``$shl``, ``$mux``, ``$bmux``, ``$demux``, ``$eq``, ``$ne``,
``$ge`` and ``$reduce_or``. The other cell kinds of these designs (``$pmux``,
``$bwmux``, the other compares, reductions and logic cells) were not tested on
their own. We take the simulation as conservative, so a flop that is 0 or 1
there has that value after every run of the first ``START`` steps, and a flop
left at x starts free. The script then checks that the simulation ran
``START`` cycles, that the phase has not opened and that no abort is open.
The properties can only fail while an abort is open, so the steps before
``START`` need no further check. The Yosys log of these tasks reports the assumptions on open inputs as
failed during the simulation, because x does not meet them. That is expected.

Bit 0 of the head's result is the one open input held in those cycles. It is
set to 1, because with it open the first token could be EOS and the job state
would turn x. The script frees the five registers that hold that token (the
token in ``sn_cmd_job`` and ``sn_cmd_layer``, and the token beat in the write
data store of ``sn_dma_wr``), so the fill proof starts with any token.
``make formal-start`` (``dv/formal/abort_start_tokens.py``) simulates the
fill start 13 times, each time holding one token bit to a value that EOS does
not have, which together covers every token but EOS. It fails when two of
these start states differ anywhere but in the freed registers. On this tree
they did not (85 s of CPU time). The ``*_start_cover`` tasks reach the abort
and the completion from each start in the same steps as the covers from
reset, so the start states do not contradict the harness assumptions.

The proofs use ``abc bmc3``. In the first runs, with the environment still
free, it reached step 48 of the matmul proof in about two minutes, where
``smtbmc`` with yices had reached step 35 of the cover. On the fill proof
from reset, ``bmc3`` with Glucose (``-g``) or CaDiCaL (``-c``) was several
times slower than its default solver in the first 50 steps, and we stopped
those runs. Bitwuzla was not tried. The times below are CPU times of each sby
run on a machine shared with other jobs. The proof times before the start
states were 550, 361, 304, 4,027 and 153 s. The covers from reset are
unchanged and now take most of the group's time. On the logits cover,
``smtbmc`` with boolector was slower than with yices (step 95 against step
104 after 11 minutes of wall time under similar load), and so were the
``--syn`` and ``--stbv`` options of ``smtbmc`` on the matmul cover, so the
covers keep their engine. Under the load of these
runs their wall time was more than twice their CPU time, and the logits cover
took 798 s, close to the 900 s limit of ``make formal``.

.. list-table::
   :header-rows: 1

   * - Task
     - Phase opens in step
     - Proof steps
     - Aborts checked in steps
     - Proof, CPU time
     - Start cover, CPU time
     - Cover from reset, steps reached, CPU time
   * - ``matmul``
     - 65
     - 62 to 91
     - 65 to 67
     - PASS, 147 s
     - 27 s
     - 65 and 81, 158 s
   * - ``attend``
     - 74
     - 71 to 100
     - 74 to 76
     - PASS, 94 s
     - 29 s
     - 74 and 90, 194 s
   * - ``spill``
     - 68
     - 65 to 94
     - 68 to 70
     - PASS, 62 s
     - 27 s
     - 68 and 84, 295 s
   * - ``fill``
     - 123
     - 120 to 149
     - 123 to 125
     - PASS, 122 s
     - 28 s
     - 123 and 139, 349 s
   * - ``logits``
     - 94
     - 91 to 120
     - 94 to 96
     - PASS, 56 s
     - 33 s
     - 94 and 110, 359 s

Steps of the start tasks are counted from reset here and in the planted bug
table, so sby's step 27 of the fill proof is step 147.

The same three properties run in simulation in every top-level test through
``sn_cmd_abort_chk``, bound to ``sn_top``. There the limit is the
specification's 2,000 cycles from the APB write to ``irq``, so ``ring.complete``
must come within 1,999 cycles of the write. The 106 tests selected by
``run_top.py -k abort`` passed with the checker in place. On a copy with the
limit set to 60 cycles, ``abort_layer_bp`` fails on ``a_abort_in_time``, so the
checker does see the aborts of these tests.

Bus clients after a flush
~~~~~~~~~~~~~~~~~~~~~~~~~

The free units of the abort harness drop their operations at the flush, so
their bus clients can still request in the flush cycle but never after it.
``dv/formal/abort_quiet.sby`` shows that the real clients keep the same window.
``abort_quiet_formal.sv`` runs ``sn_wld``, ``sn_head`` and ``sn_spm`` as
built, at the product capacities and with every input free, the flush
included. The RAMs are cut points, so their read data is free too. From reset or a flush until a unit takes its next
operation, none of its clients may raise ``req_valid`` or a write
``data_valid`` (``a_wld_quiet``, ``a_head_quiet``, ``a_spm_quiet``). Because
``sn_cmd_layer`` offers no operation from the fault on, and the fault holds
until the next job is taken, this window covers the whole drain.

The ``prove`` task passes by k-induction at depth 2. Its helper assertions
state that the registers below are clear while a unit is quiet, and they name
those registers, so they must follow the RTL. The ``bmc`` task runs without
them to depth 10, and the cover task reaches a request of each of the five
clients by step 6. The planted bug ``abort_quiet-1`` takes the flush out of
the request reset of ``sn_head_fetch``, and the ``bmc`` task fails on
``a_head_quiet`` at step 5.

.. list-table::
   :header-rows: 1

   * - Client
     - Registers cleared by the flush
   * - ``sn_wld`` read
     - ``state`` of ``sn_wld_tbl`` and of ``sn_wld_fetch``, which request only
       in ``S_RUN`` and in ``S_REQ_MAIN`` or ``S_REQ_UP``
   * - ``sn_head`` read
     - ``req_valid``, ``e8_left`` and ``g_left`` of ``sn_head_fetch``
   * - ``sn_head`` write
     - ``wr_req`` and ``wr_open``
   * - ``sn_spm`` read
     - ``request_active`` of ``sn_spm_spill``
   * - ``sn_spm`` write
     - ``spill_request`` and ``spill_data`` of ``sn_spm_spill``

``R_DRAIN`` waits out a settle time of ``SETTLE`` = 4 cycles after the flush
before it looks at ``rd_idle`` and ``wr_idle``. The value is a local parameter
of ``sn_cmd_ring`` and is not derived anywhere in the RTL or these documents.
The count starts in the flush cycle, so the ring first checks the idle flags
in the third cycle after the flush and offers the status block in the fourth
at the earliest. That margin would matter only for a request that reaches
``sn_dma`` after the flush, and there is none. ``sn_dma`` drops a request
offered in the flush cycle, no client requests after it, and from the next
cycle on ``sn_dma`` is draining, with both idle flags and every ready low until
the drain is done. A ring that left ``R_DRAIN`` in the flush cycle would still
write its status block behind the drain.

We tried this on a copy in which ``R_DRAIN`` waits only for the flush and an
idle ``sn_dma``, as it already does after a fault in the fetch
(``if (!flush_pending && dma_rd_idle && dma_wr_idle) begin``). The ``spill``
task passed with it in 79 s of CPU time as sby counts it, and the ``drain``
and ``top`` tasks passed in 81 and 20 s. The change is therefore not in the
planted bug table. A harness that let the free clients request later than the
real ones could catch it, but the failure would then come from a request the
design never makes.

To see what the settle time does cover, we ran the ``spill`` task on a scratch
harness in which a client whose unit held an operation at the flush may still
raise a request up to K cycles after it and hold it until it is taken. The
limit there was age 60, so only the two drain properties could fail. The
results are below, with sby's process time and steps counted from reset.

.. list-table::
   :header-rows: 1

   * - K
     - Ring as built
     - Ring without the settle time
   * - 1
     - PASS, 186 s
     - FAIL, ``a_abort_status_last`` at step 77, 27 s
   * - 2
     - PASS, 188 s
     - not run
   * - 3
     - PASS, 290 s
     - not run
   * - 4
     - FAIL, ``a_abort_status_last`` at step 80, 26 s
     - not run

The settle time therefore covers requests raised up to three cycles after the
flush. A write request raised in the fourth cycle meets the status request in
the arbiter of ``sn_dma_wr`` and can lose to it. Whether a job that ends
without a fault needs the settle time was not examined.

Results
~~~~~~~

The results below are from runs of each group on the shared eight-core
machine. Depths are in clock cycles from reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Mode
     - Depth
     - Result as run
   * - ``sn_fifo``: the i-th and j-th pops carry the i-th and j-th pushed
       words in order, no push is taken when full, ``out_valid`` exactly
       when a word is held (DEPTH 4 and 3, WIDTH 3)
     - ``fifo_formal.sv``, ``fifo_track.sv``
     - k-induction (``prove_d4``, ``prove_d3``), bounded (``bmc_d3``), cover
     - induction at 12, bounded 16, cover 16
     - PASS on all four tasks
   * - ``sn_spm``: no fill write, F store write or K/V store into the
       spill's rows while a spill read is pending, apart from writes taken
       before the spill, which are granted ahead of its first read, no spill
       done before its last read is answered, spill reads only inside the
       open spill (cut parameters, client rules on the ports)
     - ``spill_formal.sv``, ``spill_track.sv``, ``spill_out_track.sv``
     - k-induction (``prove``), bounded (``bmc``), cover
     - induction at 3, bounded 12, cover 24
     - PASS on all three tasks
   * - ``sn_cmd_layer``: no F store or F code writer and no K/V store into
       the spill's rows offered while a spill is open, nothing open at the
       spill's take (runs up to 256 rows, units and job free)
     - ``cmd_spill_formal.sv``, ``cmd_spill_track.sv``,
       ``sn_cmd_spill_track_chk.sv``
     - k-induction (``prove``), bounded (``bmc``), cover
     - induction at 4, bounded 35, cover 35
     - PASS on all three tasks
   * - ``a_route``: every R beat of a burst reaches the client of its AR, in AR order
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_beat_from_r``, ``a_last_on_rlast``: client beats come only from R beats, and a request ends only on RLAST
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_outstanding``: at most 16 read bursts between AR and RLAST, counting one presented on AR
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_credit``, ``a_credit_spent``: no AR for a client beyond the bus beats it asked for, and exactly those once its slot is free again
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_err_once``, ``a_err_to_client``: every error beat raises ``err`` exactly once, two cycles later, and is flagged to its client
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_idle``: read idle only with nothing owed, presented or returning
     - ``dma_rd_formal``
     - k-induction
     - 10
     - PASS
   * - ``a_aw_buffered``: an AW is presented only once all LEN+1 of its client beats have been taken
     - ``dma_wr_formal``
     - k-induction
     - 12
     - PASS
   * - ``a_w_after_aw``, ``a_w_last``: W only after its AW handshake, LEN+1 beats with WLAST on the last
     - ``dma_wr_formal``
     - k-induction
     - 12
     - PASS
   * - ``a_b_report``, ``a_report_after_b``: each B is reported once, in the cycle after it, with the kind of its burst
     - ``dma_wr_formal``
     - k-induction
     - 12
     - PASS
   * - ``a_idle``: write idle only once every B has returned and nothing is buffered or on W
     - ``dma_wr_formal``
     - k-induction
     - 12
     - PASS
   * - An abort while busy is followed by ``ring.complete`` by age 19
       (``a_abort_in_time``)
     - ``abort_formal.sv`` (``top``)
     - bounded
     - 34
     - PASS
   * - At the ``ring.complete`` that ends an abort no read or write burst is
       open on AXI and the status write was accepted (``a_abort_drained``),
       and no AW follows the status write (``a_abort_status_last``)
     - ``abort_formal.sv`` (``drain``)
     - bounded
     - 30
     - PASS
   * - ``a_abort_in_time`` with aborts also allowed during the descriptor
       fetch, slave waits 1 and 2, complete by age 39
     - ``abort_formal.sv`` (``fetch``)
     - bounded
     - 52
     - PASS
   * - After a flush ``rd_idle`` and ``wr_idle`` are high by age 14
       (``a_flush_in_time``), and after the flush each of them high means no
       read (``a_read_idle_empty``) or write (``a_write_idle_empty``) burst is
       open on AXI
     - ``abort_dma_formal.sv`` (``dma``)
     - bounded
     - 21
     - PASS
   * - A flush with read and write bursts open (``c_flush_busy``)
     - ``abort_dma_formal.sv`` (``dma_cover``)
     - cover
     - 12
     - Reached in step 6
   * - The three abort properties with the abort in the first three cycles
       of a matmul, attend, spill, fill or logits row of the job loop
     - ``abort_formal.sv``, ``abort_start.sv`` (``abort_loop``: ``matmul``,
       ``attend``, ``spill``, ``fill``, ``logits``)
     - bounded, 30 steps from a simulated start
     - 92, 101, 95, 150, 121
     - PASS
   * - An abort in the phase (``c_abort_in_phase``) and the completion after
       it (``c_abort_done``)
     - ``abort_formal.sv``, ``abort_start.sv`` (``abort_loop``: ``*_cover``,
       ``*_start_cover``)
     - cover
     - 90, 99, 93, 148, 119 from reset, and the proof steps from the start
     - Reached in every task, in the steps given above
   * - From reset or a flush until its unit takes an operation, no bus
       client of ``sn_wld``, ``sn_head`` or ``sn_spm`` raises a request or a
       write beat (``a_wld_quiet``, ``a_head_quiet``, ``a_spm_quiet``)
     - ``abort_quiet_formal.sv`` (``prove``, ``bmc``, ``cover``)
     - k-induction, bounded, cover
     - induction at 2, bounded 10, cover 12
     - PASS on all three tasks, every client request reached by step 6

The planted bugs below are deliberate test bugs. Each is applied to a copy of
the tree, never to the product.

.. list-table::
   :header-rows: 1

   * - Row
     - Task
     - Bug
     - Result as run
   * - ``fifo-1``
     - ``fifo`` ``prove_d4``
     - ``in_ready`` held high, so a push is taken when full
     - FAIL, ``a_no_push_full`` at step 6
   * - ``fifo-2``
     - ``fifo`` ``bmc_d3``
     - The pointers wrap at a power of two instead of at DEPTH
     - FAIL, ``a_first_pop`` at step 6
   * - ``spill-1``
     - ``spill`` ``bmc``
     - The spill ends when its last beat is issued, with bank reads still in
       flight
     - FAIL, ``a_done_after_reads`` at step 10
   * - ``spill-2``
     - ``spill`` ``bmc``
     - Fill writes follow cache data in any state, also during a spill
     - FAIL, ``a_fill_excluded`` at step 3
   * - ``spill-3``
     - ``spill`` ``bmc``
     - Clients are taken past a held vector or code write, so a spill read
       overtakes a held F store write
     - FAIL, ``a_f_store_before_reads`` at step 6
   * - ``spill-4``
     - ``spill`` ``bmc``
     - Clients are taken past a held K/V store, so a spill read overtakes a
       held K/V store into its rows
     - FAIL, ``a_kv_store_before_reads`` at step 6
   * - ``dma_rd-1``
     - ``dma_rd`` bmc
     - Beats follow the arbiter grant instead of the burst record
     - FAIL, ``a_route``
   * - ``dma_rd-2``
     - ``dma_rd`` bmc
     - The request end is flagged on every beat of its last burst
     - FAIL, ``a_last_on_rlast``
   * - ``dma_rd-3``
     - ``dma_rd`` bmc
     - A request that fills its last burst exactly issues one more burst
     - FAIL, ``a_slot``
   * - ``dma_rd-4``
     - ``dma_rd`` bmc
     - The burst queue is one entry deeper than the outstanding limit
     - FAIL, ``a_queue_ptr``
   * - ``dma_rd-5``
     - ``dma_rd`` bmc
     - Errors on beats drained after a flush are dropped
     - FAIL, ``a_err_once``
   * - ``dma_wr-1``
     - ``dma_wr`` prove
     - A burst is queued one beat before its data is complete
     - FAIL, ``a_buffer``
   * - ``dma_wr-2``
     - ``dma_wr`` prove
     - WLAST comes one beat early
     - FAIL, ``a_w_open``
   * - ``dma_wr-3``
     - ``dma_wr`` prove
     - W is released when AW is loaded, before its handshake
     - FAIL, ``a_w_open``
   * - ``dma_wr-4``
     - ``dma_wr`` prove
     - Token write responses are not reported
     - FAIL, ``a_b_report``
   * - ``dma_wr-5``
     - ``dma_wr`` prove
     - The write path reports idle with B responses outstanding
     - FAIL, ``a_idle``
   * - ``abort-1``
     - ``top``
     - The collector never issues the flush, so the ring never leaves
       ``R_DRAIN``
     - FAIL at step 32
   * - ``abort-2``
     - ``dma``
     - ``wr_idle`` ignores the write path
     - FAIL at step 6
   * - ``abort-3``
     - ``drain``
     - ``R_STATUS_WAIT`` completes without waiting for the status response
     - FAIL at step 18
   * - ``abort-4``
     - ``abort_loop`` ``fill``
     - The collector is disarmed once the job starts, so an abort in the job
       loop is dropped and the job runs to its end
     - FAIL, ``a_abort_in_time`` at step 147
   * - ``abort-5``
     - ``abort_loop`` ``fill``
     - Read bursts drained after a flush never leave the burst queue of
       ``sn_dma_rd``, so the read path stays busy and the aborted job never
       completes
     - FAIL, ``a_abort_in_time`` at step 147
   * - ``abort_quiet-1``
     - ``abort_quiet`` ``bmc``
     - The embedding and scale requests of ``sn_head_fetch`` survive the
       flush, so a read request goes out after it
     - FAIL, ``a_head_quiet`` at step 5

A drain with no settle time in ``R_DRAIN`` is not in the table. No task fails
with it, because no real client requests after the flush, so the settle time
guards against nothing on the abort path (Bus clients after a flush, above).

Engines and run time
~~~~~~~~~~~~~~~~~~~~

Each task uses the engine that finished it soonest in our runs. The bounded
runs of the abort group, the read path and the sequencer use ``abc bmc3``.
The covers of the spill guard, the sequencer, both DMA paths and the abort
group, the bounded spill run and the sequencer proof use ``smtbmc`` with
yices. The divider and FIFO tasks and the spill and DMA proofs use ``smtbmc``
with bitwuzla. The engines of the job loop group are given above.

The table gives the user plus system CPU time of the tasks whose engine was
compared, each run alone beside other jobs that kept the shared eight-core
machine at a load between 17 and 30. An engine that was stopped is given
with the point it had reached. Tasks not in the table kept their engine and
take under 10 s each.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine now
     - CPU before (s)
     - CPU now (s)
     - Other engines tried
   * - ``abort`` ``top``
     - ``abc bmc3``
     - 62 (yices)
     - 29
     -
   * - ``abort`` ``drain``
     - ``abc bmc3``
     - 157 (yices)
     - 85
     - btormc, stopped at step 24 of 30 after 7 minutes
   * - ``abort`` ``fetch``
     - ``abc bmc3``
     - 256 (yices)
     - 52
     -
   * - ``abort`` ``dma``
     - ``abc bmc3``
     - 38 (yices)
     - 28
     -
   * - ``dma_rd`` ``bmc``
     - ``abc bmc3``
     - 35 (yices)
     - 11
     -
   * - ``dma_rd`` ``prove``
     - bitwuzla
     - 25
     - 25
     - boolector 26
   * - ``dma_wr`` ``prove``
     - bitwuzla
     - 45
     - 45
     - boolector 260
   * - ``dma_wr`` ``cover``
     - yices
     - 34 (bitwuzla)
     - 12
     - boolector 16
   * - ``spill`` ``bmc``
     - yices
     - 7.5 (bitwuzla)
     - 5.6
     - ``abc bmc3`` 6.2
   * - ``spill`` ``cover``
     - yices
     - 51 (bitwuzla)
     - 11
     - boolector 15
   * - ``fifo`` ``bmc_d3``
     - bitwuzla
     - 18
     - 18
     - ``abc bmc3`` 23, yices 82
   * - ``cmd_spill`` ``cover``
     - yices
     - 53
     - 53
     - bitwuzla stopped at step 26 after 70, boolector stopped later and
       slower
   * - ``cmd_spill_bmc`` ``bmc``
     - ``abc bmc3``
     - 83
     - 83
     - yices 122, bitwuzla stopped at step 24 after 72
   * - ``div_equiv`` ``bmc_out8``
     - bitwuzla
     - 548
     - 548
     -
   * - ``div_equiv`` ``prove_out20``
     - bitwuzla
     - 320
     - 320
     -
   * - ``div_equiv`` ``prove_out8``
     - bitwuzla
     - 305
     - 305
     - yices, stopped at step 2 of the induction after 10 minutes, and
       boolector, stopped behind bitwuzla in the base case
   * - ``div_equiv`` ``bmc_out20``
     - bitwuzla
     - 289
     - 289
     - btormc and ``abc bmc3`` stopped at step 21, bitwuzla with
       ``--rewrite-level=1`` 276, and slower with a flattened model, a
       synthesized model (``--syn``) or ``--abstraction-bv-size=8``

The divider tasks are the largest cost left among these. Every bounded step
after the first quotient leaves the pipeline is a full equivalence check of
the 12-bit divider, and the last steps of the two bounded runs take one to two
minutes each. No engine we tried did better than bitwuzla there.

The planted bugs run against the cheapest task that catches them. The four
read path rows that used the proof now run against the bounded task with
``abc bmc3``, where each took 4 to 6 s against 8 to 20 s before, and every
row fails on the same property as before. ``abort-1`` and ``abort-3`` take
27 and 26 s with ``abc bmc3``, against 48 and 30 s with yices. The other rows
kept their task.

The engines were compared on an earlier tree, before the loop proofs started
from a simulated state, when ``make formal`` had 34 tasks and 22 planted bugs.
There the 21 rows other than ``abort-4`` took 447 s of CPU with the old
engines, as the old runner counted it. That figure misses the engines that sby
stopped, such as the induction of a proof whose base case failed. On that
tree ``make formal FORMAL_JOBS=3`` passed all 34 tasks, caught all 22 planted
bugs and passed the divider simulation in 30 minutes of wall time and
79 minutes of user plus system CPU (4,756 s), beside other jobs that kept the
machine at a load near 18. Of the 4,691 s that ``run.py`` counted, the job
loop group took 2,265 s and its planted bug ``abort-4`` 511 s, the divider
1,332 s, the other tasks 328 s and the other 21 planted bugs 255 s. The run
before these changes took 5,666 s with six jobs, and that figure lacks the
engines that sby stopped. The three longest jobs (``div_equiv`` ``bmc_out8``,
``abort_loop`` ``matmul`` and ``abort-4``) take about 520 s of CPU each, so
eight jobs on an idle machine need at least nine minutes. That run was not
made. The ``make formal`` figures of this tree are those of its CI run
(Continuous integration).

``abort_quiet.sby`` and ``abort_quiet-1`` came after that run. Run on their own
with ``run.py all --only 'abort_quiet *' 'planted abort_quiet-*' --jobs 2``,
the ``prove``, ``bmc`` and ``cover`` tasks passed in 15, 17 and 34 s of CPU
time, and ``abort_quiet-1`` was caught in 17 s. These tasks use the engines of
the spill proof, and no other engine was tried on them.

Performance
-----------

``make perf`` runs ``dv/tests/perf_tests.txt`` at the maximum shape with a
150-cycle memory and no backpressure, and reads the counters through APB. The
prefill figure is ``CNT_BUSY`` over ``CNT_BITLINEAR`` at T = 256. The cached
decode figure is the difference of two jobs with the same seed and cached
prefill, one of one step and one of two. It is taken twice, after a prompt of
8 tokens and after a prompt of 255, where the second step runs on a full
window of 256 and still reuses the cache.

Acceptance
----------

Acceptance covers the reference shape and three synthetic shapes up to the
maximum. ``make accept`` runs those jobs from
``dv/tests/accept_tests.txt`` on the full build, outside CI. The images are
random and drawn by ``gen_case.py`` like those of the top-level list, and the
scoreboard compares every logit row, token and status block with the model.
With ``JOBS=3`` the runner uses three workers, and the list was sized to take
about two hours on the shared eight-core machine.

.. list-table::
   :header-rows: 1

   * - Shape
     - L
     - H
     - F
     - V
     - C
     - P_ROPE
   * - Reference (``acc_ref``)
     - 5
     - 4
     - 336
     - 192
     - 32
     - 32
   * - Middle (``acc_h7``)
     - 3
     - 7
     - 688
     - 2000
     - 64
     - 64
   * - Large (``acc_l6``)
     - 6
     - 12
     - 1024
     - 5000
     - 128
     - 128
   * - Maximum (``acc_max``)
     - 12
     - 16
     - 1376
     - 8192
     - 256
     - 256

Every shape gets four jobs. Greedy generation and cached decode start from a
prompt just below C and run more steps than C - P, so the window slides during
the job, and with ``--kv`` the steps before the slide are cached decodes.
Scoring prompts are longer than C, so the first window scores C rows and the
next one steps by C/2. Sampled generation runs a ring of four jobs, one per
word source: xorshift32 words, all zero, all ones, and per step a word whose
target lands exactly on a cumulative sum of the top-40 weights. The xorshift32
words start from 260500 plus the prompt index and the state is updated before
each word, as the contract says.

.. list-table::
   :header-rows: 1

   * - Job
     - Reference
     - Middle
     - Large
     - Maximum
   * - Greedy, P and N
     - 28, 12
     - 58, 12
     - 125, 5
     - 256, 2
   * - Cached decode, P and N
     - 28, 12
     - 58, 12
     - 124, 7
     - 255, 3
   * - Scoring, P and C
     - 81, 32
     - 129, 64
     - 193, 128
     - 257, 256 (also 81, 64 and 33, 16)
   * - Sampled, P and N of each job
     - 9, 8
     - 12, 6
     - 10, 4
     - 8, 3

The maximum shape had to be cut down. There a window of 254 tokens took
12.8M cycles, about 40 minutes of simulation on the loaded machine, and every
logits row streams the whole 4 MiB embedding at 16 bytes a cycle, which is
262k cycles. Greedy generation and cached decode therefore slide only once,
and the sampled jobs run three steps on an 8-token prompt, as three separate
tests so that they can run in parallel. Scoring at C = 256 needs a prompt of
257 tokens and writes 256 rows from one window, about 80M cycles. Two more
scoring jobs keep the maximum image with a smaller C in the descriptor, so
their windows end at 64 and 80 (C = 64) and at 16, 24 and 32 (C = 16).

``make accept JOBS=2`` passed all 20 tests of the list on this tree's RTL in
2 hours 42 minutes. The detailed routes of two layouts, the proofs and
simulations of other checks, and for its last hour a CI run shared the
machine, so the minutes below are long. ``acc_max_score_c256`` wrote 256
logits rows from one window in 82,491,598 cycles, the same count as on the
previous tree. The other jobs ran up to a few hundred cycles apart from the
runs on earlier trees, whose RTL and memory model differ from this one.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles of the last job
     - Minutes
   * - ``acc_max_kv_slide``
     - 26,844,172
     - 37
   * - ``acc_max_greedy_slide``
     - 25,745,239
     - 28
   * - ``acc_l6_score``
     - 27,112,150
     - 32
   * - ``acc_max_score_c256``
     - 82,491,598
     - 98
   * - ``acc_max_score_c64``
     - 26,963,167
     - 38
   * - ``acc_max_score_c16``
     - 11,413,184
     - 14
   * - ``acc_max_sampled_extreme``
     - 3,068,104
     - 10
   * - ``acc_max_sampled_xorshift``
     - 3,068,105
     - 6
   * - ``acc_max_sampled_boundary``
     - 3,068,110
     - 5
   * - ``acc_l6_greedy_slide``
     - 9,932,757
     - 12
   * - ``acc_l6_kv_slide``
     - 7,360,136
     - 9
   * - ``acc_l6_sampled``
     - 1,481,336
     - 8
   * - ``acc_h7_greedy_slide``
     - 3,355,755
     - 4
   * - ``acc_h7_kv_slide``
     - 2,143,194
     - 3
   * - ``acc_h7_score``
     - 4,575,486
     - 5
   * - ``acc_h7_sampled``
     - 589,674
     - 3
   * - ``acc_ref_greedy_slide``
     - 1,454,664
     - 2
   * - ``acc_ref_kv_slide``
     - 1,090,064
     - 1
   * - ``acc_ref_score``
     - 640,490
     - 1
   * - ``acc_ref_sampled``
     - 428,708
     - 2

Soak
----

``make soak`` runs random jobs that the fixed lists do not hold.
``dv/tests/soak.py`` draws ``SOAK_COUNT`` tests (20 by default) from
``SOAK_SEED`` (1 by default) in the format of the test lists, writes them to
``build/soak/soak_tests.txt`` and runs them with ``run_top.py``, outside CI.
The seed is also the ``+seed`` of every simulation, so each batch draws its own
bus timing, and ``JOBS`` sets the workers. Every test is compared with the
model like a test of the top-level list and runs under ``+counter_check``, so
``CNT_BUSY``, ``STATUS``, ``RING_HEAD``, ``irq`` and ``CNT_CYCLES`` are checked
as well.

Every draw passes the descriptor checks of its build, and ``soak.py`` stops if
one does not. One test in five runs on the cut build. H runs from 1 to 16 and L
from 1 to 12. F is a multiple of 16 up to 1376 and V a multiple of 4 up to
8192, and most draws take an odd multiple, so F is often not a multiple of 32
and V not a multiple of 8. C is even from 2 to 256. P_ROPE equals C in half the
draws and lies between C and 2C in the others, which is the only RoPE choice
the descriptor offers. Wide heads come with one or two layers and long
contexts with one or two heads, and a rough cycle estimate rejects draws above
5M, so a test takes a few minutes at most.

The jobs are greedy and sampled generation (with the four word sources),
scoring, cached decode with ``--kv``, and rings of two or three jobs with mixed
modes and contexts, rung once, once per job or around a full ring. Some scoring
jobs set ``KV_EN``, which must be ignored. Half of the prompts slide the
window, some from far beyond C (14 tests had P above 1,000, up to 62,536). The
bus plusargs are drawn one by one: backpressure on every ready or on the writes
alone, R gaps, read latency from 1 to 150 cycles with jitter, B delays, AW
holds and random IDs. One test in twelve resets the engine in mid-traffic, and
some move the buffers, set junk in unused descriptor bits and image containers,
or use the ``stress`` profile.

These batches ran with ``JOBS=2`` on the loaded machine. The cycles are the
sums of ``METRIC cycles`` over the tests that passed.

.. list-table::
   :header-rows: 1

   * - Seed
     - Tests
     - Passed
     - Cycles
     - Wall time
   * - 1
     - 100
     - 100
     - 22,064,388
     - 13 min
   * - 2
     - 250
     - 246
     - 58,836,337
     - 34 min
   * - 3
     - 200
     - 200
     - 46,315,387
     - 35 min

The 550 tests held 648 jobs, and the model ended every one of them with OK.
They covered every H from 1 to 16 and every L from 1 to 12, F from 16 to 1376,
V from 68 to 8136 and C from 2 to 256, with P_ROPE above C in 256 tests. 113
ran on the cut build, 216 set ``KV_EN``, 66 were rings, 277 slid the window,
42 reset the engine in mid-traffic and 360 had backpressure. Greedy
generation appeared in 272 tests, sampled generation in 152 and scoring in
181.

The four failures of seed 2 are time-outs of the testbench, not mismatches.
The host program waits for ``irq`` for the cycles that ``gen_case.py``
estimates (``cycles_bound`` in ``meta.txt``), and all four are deep jobs with a
narrow model. We ran each case again on a copy with longer waits, and each then
passed with every expect line, every K/V line and ``CNT_BUSY`` equal to the
model. The estimate is left as it is. The four draws are in the top-level
list with expect ``fail``, where they run with ``+seed=1``, and
``make soak SOAK_SEED=2 SOAK_COUNT=250`` fails on them.

.. list-table::
   :header-rows: 1

   * - Test
     - Shape (L, H, F, V, C, P_ROPE) and job
     - Estimate
     - Cycles of the job
   * - ``soak_s2_026``
     - 11, 1, 144, 356, 20, 24, cut build, sampled with ``--kv``, P = 39,
       N = 5
     - 410,340
     - 497,039
   * - ``soak_s2_038``
     - 10, 1, 160, 380, 28, 32, cut build, sampled, P = 20, N = 2
     - 173,260
     - 195,975
   * - ``soak_s2_128``
     - 11, 2, 240, 132, 28, 30, cut build, greedy with ``--kv``, P = 30,
       N = 6, ``+rd_lat=150``
     - 1,049,744
     - 1,250,131
   * - ``soak_s2_198``
     - 12, 2, 48, 284, 28, 45, sampled with ``--kv``, P = 31, N = 2,
       ``+rd_lat=150``
     - 291,616
     - 327,884

To see that a soak test can fail, we ran ``soak_s1_012`` (a ring of a sampled
job with ``--kv`` and a scoring job) on three copies of its case. One had a bit
of a logit flipped in ``expect.hex``, one had the ``busy_cycles`` of
``meta.txt`` raised by one and one had a bit flipped in a K/V record line of
``kv_expect.hex``. Each failed, on the expect line, on ``CNT_BUSY`` and on the
K/V line.

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults with ``shuf`` across the units,
half in control logic, and picks each fault from a fixed list of operators.
A line counts as control when it lies in the sequencer, bus or register units
or names a handshake, state, counter or flag, and as data otherwise.
The table ``dv/mutants/mutants.tsv`` is committed before any run. A row leaves
it only if it does not build or its line is gone, and later draws only add
rows. ``make mutants`` applies each row whose test is listed in
``dv/mutants/enabled.txt`` to a copy of the tree and runs that test, a unit
test through ``make unit`` or a test of ``dv/tests/top_tests.txt`` through
``run_top.py``. A mutant is killed when the test fails, including by its
cycle watchdog. The build of a row may take an hour, and the simulation 900 s
from the start of its first seed, so a slow build on a loaded machine leaves
the test its full time. A build error, a build or simulation past its limit
and a failed case generation are runner errors, never kills, and each fails
``make mutants``. A row listed in ``dv/mutants/equivalent.txt`` is instead
proved equal to the design with eqy, and that proof runs each time. A waiver
covers a surviving row only. These are deliberate test bugs, never switches
in the product.

A unit row is built with the coverage flags of ``make test COVERAGE=1``,
so after that step in CI the objects it shares with the unmutated unit come
from ccache. A top-level row is built without them. ``run_top.py`` names the
testbench files by their absolute paths, so a copy misses most of CI's
top-level objects anyway, and the plain build costs less. The runner starts
the top-level rows first, then one row of each unit test, and holds the
later rows of a test until its first row has built, because a copy compiled
beside it would miss the cache. It prints the CPU time of every row's build
and run.

.. list-table::
   :header-rows: 1

   * - Row
     - Outcome
     - Note
   * - 2
     - killed
     - Survived the first run. The attention testbench now checks that each
       divider vector runs from a first beat to a last beat over four beats
   * - 28
     - equivalent
     - ``(a > n) ? n : a`` and ``(a >= n) ? n : a`` agree when a equals n,
       proved by ``eqy``
   * - 13
     - left the table
     - Its line in ``sn_dma_wr`` is gone, because the text now appears twice
       after the write path started tagging its bursts. Row 31 was drawn in
       its place with ``draw.py --count 1 --seed 2``
   * - 31
     - waived
     - The reset value of ``complete_ring_err`` in ``sn_cmd_ring`` is never
       read. ``sn_csr`` samples it only in ``R_COMPLETE``, which is entered
       only from ``R_STATUS_WAIT``, where the flop is written every cycle. The
       mutated module differs at its own output right after reset, so eqy on
       the module cannot prove it, and a proof over ``sn_top`` was not run
   * - 7
     - killed
     - The mutant never frees an accumulator, so the ``mm`` test hangs and
       its cycle watchdog stops it. At the default limit of 50 million cycles
       that took longer than the runner's 15 minutes, so ``mm`` sets its
       watchdog to 5 million cycles in ``dv/unit/mm/plusargs.txt`` (its seeds
       end near 154,000)
   * - 32
     - killed
     - Planted by hand, not drawn. ``sn_cmd_layer`` counts a spill as done
       in the cycle ``sn_spm`` takes it, so the FFN norm and the gate matmul
       no longer wait for the spill. Its test ``kv_spill_ffn_aw_hold_l1``
       stops on ``a_f_store_outside_spill`` (Sequencer spill rules)
   * - all others
     - killed
     - By their unit test

The table gives the user plus system CPU of each test's rows, build and run
together, as ``make mutants`` printed them in two runs with one worker on
the shared machine at a load near 20. The first run built every unit row
plain with an empty cache, as the runner did before. The second built the
unit rows with coverage after ``make unit COVERAGE=1`` of the same units had
filled the cache, as in CI.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Plain builds (s)
     - Coverage builds after CI's (s)
   * - ``unit:att``
     - 6
     - 181
     - 153
   * - ``unit:cmd``
     - 2
     - 530
     - 397
   * - ``unit:dma``
     - 3
     - 100
     - 53
   * - ``unit:ffn``
     - 1
     - 49
     - 16
   * - ``unit:head`` (with the eqy proof of row 28)
     - 7
     - 320
     - 311
   * - ``unit:mm``
     - 5
     - 260
     - 205
   * - ``unit:nrm``
     - 6
     - 167
     - 104
   * - ``top:kv_spill_ffn_aw_hold_l1``
     - 1
     - 232
     - 493
   * - All rows
     - 31
     - 1,606 for the 30 unit rows
     - 1,730, of which 1,237 for the unit rows

The first build of a unit drops from 48 to 69 s to between 14 and 44 s,
except in ``cmd``, where a mutant in ``sn_cmd_job`` recompiles almost every
object (304 s plain, 324 s with coverage). In the plain run the eqy proof of
row 28 ran past 900 s of wall time with one job and was reported as a
time-out, so its 94 s are only part of its CPU, and that run failed. With
three jobs it took 161 s in the second run. Row 7 spends 110 s in simulation
until the ``mm`` watchdog fires. The top-level row was built with coverage
in the second run. Built plain, as the runner now does, with an empty cache
and three jobs, it took 232 s and was killed the same way. A whole run
therefore comes to about 1,470 s, against 1,606 s for one row fewer before.

Continuous integration
----------------------

``.ci/run`` runs every check once, in four stages that run side by side. A
stage that fails leaves the others running, and CI fails when any of them
fails.

.. list-table::
   :header-rows: 1

   * - Stage
     - Commands
     - Parallel work
   * - ``tests``
     - ``make test COVERAGE=1``, then ``make coverage-report`` and
       ``make mutants``
     - ``nproc / 2`` unit builds of two compile jobs each, ``nproc``
       top-level workers, ``nproc / 2`` mutant workers of two compile jobs
       each
   * - ``formal``
     - ``make formal``
     - ``nproc / 2`` tasks
   * - ``elab``
     - ``make elab``
     - One read per 8 GB of available memory once 8 GB is set aside, at
       least one and at most four
   * - ``lint``
     - ``make lint``
     - One tool at a time

Each stage writes its output to ``build/ci/<stage>.log``. When the last stage
ends, the script prints the result and minutes of each stage, the last 15
lines of every log and the whole log of a failed stage, so a failure can be
read in the CI output. Every stage runs in a process group of its own, so a
cancelled run stops all of them and exits with 130. ``CI_DRY_RUN=1 .ci/run``
goes through the same scheduling but only prints the commands, with the sizes
this machine would get. We checked the scheduling with a stand-in ``make``
that fails one chosen target. A failure of ``make lint``, of ``make formal``
or of ``make coverage-report`` inside the tests stage each made the run exit
with 1 and name that stage, and the other stages ran to their end.

Memory decides the layout. An elaboration read peaks near 7 GB, and the
compile jobs of the other stages can take about 8 GB between them, so the
reads are counted after setting that aside. On a machine with 24 GB the reads
therefore run one at a time. The mutants run after the tests rather than
beside them because their unit builds would otherwise compile at the same
time as the test builds.

``make test COVERAGE=1`` builds each unit testbench and the three top-level
builds with line and user coverage under ``build/cov``, and passes or fails
exactly as ``make test`` does. ``make coverage-report`` then merges the data
those runs left and applies the checks of ``make coverage`` without building
or running anything. It fails when a unit, or a listed top-level test
expected to pass, left no data, so a partial or stale run cannot pass. As in
``make coverage``, only the default seed of each unit is merged, and the
extra seeds write their data under their own names. The C++ of every
Verilator build goes through ccache, with the cache in ``build/ccache``. The
mutants gain most from it, because the copies of one unit share all but one
or two of its object files.

``run_top.py`` builds the full, cut and stub testbenches one at a time, the
full one first because most of the tests use it, and the tests of a build
start as soon as it is built. One build at a time keeps the compile memory
where it was. The model's C++ compiles at ``-O1`` (``OPT_FAST`` and
``OPT_GLOBAL``) in place of Verilator's ``-Os``, and the slow path keeps its
default of ``-O0``. On the cut build with coverage this took the compile from
490 to 264 s of CPU, and the nine cut tests did not run slower.

The memory model draws its bus timing (the ready backpressure, the gaps in R,
the read latency jitter, the write response delay and the random IDs) from a
splitmix64 generator of its own, seeded from ``+seed``. It used to draw from
``$urandom``, whose stream Verilator shares with the random values of
``--x-initial unique`` and ``--x-assign unique``. A coverage build draws from
that stream differently, so 14 of the first 50 tests ran a different number
of cycles there than in a plain build. With the generator of its own, all of
the first 50 tests ran the same job cycles and the same total cycles in the
plain and the coverage builds, with the same verdicts. With ``+seed=2`` the
two ``tb_stub`` tests ran 128 and 109 job cycles against 137 and 102 at the
default seed, so the draws do follow ``+seed``. Note that the new generator
gave every test with random bus timing new stimulus. In the CI run below 411 of the 412 tests passed with it in the coverage
builds, with ``abort_after_job_end`` failing as expected, and on an earlier
tree the first 50 passed in the plain builds.

The table gives the user plus system CPU of the top-level runs on an earlier
tree, whose list held 292 tests, measured with ``run_top.py`` on the shared
eight-core machine while other jobs (a layout, a synthesis run and proofs)
kept its load between 10 and 27.
CPU seconds on a machine that busy run higher than on an idle one, and wall
times there mean little, so only CPU is given.

.. list-table::
   :header-rows: 1

   * - Run
     - CPU (s)
     - Note
   * - Cut build with coverage, ``-Os``
     - 490
     - ``run_top.py -k cut_ -j 3`` with the coverage flags
   * - Cut build with coverage, ``-O1``
     - 264
     - The same command
   * - The nine cut tests, ``-Os`` and ``-O1``
     - 228 and 192
     - Cases and simulations, the same cycles in both
   * - Builds with coverage, ``-O1`` (full, cut, stub)
     - 271, 264 and 105
     - 627, 432 and 115 at ``-Os`` in the earlier measurement
   * - Plain builds, ``-O1`` (full, cut, stub)
     - 173, 181 and 96
     - 356, 237 and 80 at ``-Os`` in the earlier measurement
   * - The first 50 tests, plain builds
     - 382
     - Cases and simulations, ``run_top.py -j 2`` on the first 50 lines of
       the list. All 50 passed. The earlier measurement at ``-Os`` gave 463
   * - The same tests, coverage builds
     - 620
     - All 50 passed. Part of this ran at a higher load than the plain run.
       The earlier measurement at ``-Os`` gave 609
   * - The whole list, coverage builds
     - 1,991
     - Cases and simulations of all 292 tests of that list, one run of each,
       spread over several ``run_top.py`` runs of one to three workers. All
       passed

Over these 50 tests the coverage builds took about 1.6 times the CPU of the
plain ones, which makes coverage the largest cost of the top-level run.

The unit builds already compile at ``-O1``. Leaving their slow path at
``-O0`` was tried on ``rope`` alone, where
``make unit UNIT=rope COVERAGE=1 JOBS=2`` took 75 s of CPU before and 74 s
after, so the unit flags stay as they were.

The coverage builds put no line counters in the testbench and memory model
files (``dv/coverage/coverage.vlt``), because the report counts only design
lines. On the cut build and its nine tests this took the build and the
simulations together from 322 to 256 s of CPU, with the same cycles, and the
line, branch and cover point figures of the CI run below are the same as
before the change.

A clean ``.ci/run`` with an empty HOME on this tree's RTL, tests and proofs
(the list without the four ``soak_s2_*`` draws) passed in 51 minutes 55 s of
wall time and 11,296 s (188 minutes) of user plus system CPU, on the
eight-core machine with 24 GB. The detailed route of the att layout, with
five threads, and two acceptance simulations ran beside it the whole time, so
22 GB were free at the start and the elaboration reads ran one at a time.
Both figures are above the targets of 30 minutes and 160 minutes. On an
earlier tree, whose list held 293 tests, the same run took 22 minutes 29 s
and 8,510 s beside a synthesis run on one core. The 119 tests added since
then, and the counter checks now on in 106 abort tests, took the top-level
CPU from 2,274 to 3,445 s. The formal stage grew by its three new tasks and
planted row, about 100 s, and the rest of each stage's growth came with the
heavier load. The table gives what each stage reported.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time (min)
     - CPU (s)
     - Result
   * - ``lint``
     - 3
     - not reported
     - passed
   * - ``formal``
     - 17
     - 3,796 for the tasks and planted rows, as the runner counts them
     - 43 of 43 tasks, 24 of 24 planted rows caught, ``formal-sim`` and
       ``formal-start`` passed
   * - ``elab``
     - 48
     - not reported
     - four reads passed, one at a time
   * - ``tests``
     - 52
     - 3,445 for the top-level builds, cases and simulations, 1,515 for the
       mutant rows
     - model tests, 12 units, 411 of 412 top-level tests passed and
       ``abort_after_job_end`` failed as expected, coverage 97.9% of 3,792
       lines and 96.5% of 1,851 branches with 24 of 24 cover points, 31
       mutant rows (29 killed, 1 equivalent, 1 waived)

The other 2,540 s or so of the whole went to lint, the model and unit tests,
the elaboration reads, the coverage merge, and the divider simulation and
start check of ``make formal``. A run on two cores was not measured to its
end. At 188 minutes of CPU it
cannot take less than 94 minutes there, and the formal stage then runs one
task at a time. The coverage figures of ``make coverage-report`` were not
compared with a run of ``make coverage`` on this tree. Both merge the data of
the same build commands and seeds, but the check was not run.

The runner's 900 s limit on a mutant row used to count the unit's build, and
with the machine under a load near 20, row 3 (``cmd``) ran out of time in its
build. The build now has an hour of its own, and the 900 s count only the
simulation. The eqy proof of row 28 still has 900 s of wall time for about
2,200 yosys runs. At a load near 24 it ran past that with one job, so it now
runs with the row's compile jobs.

Synthesis and layout
--------------------

``make synth`` runs the stock OpenROAD-flow-scripts synthesis on ASAP7 with
the slang frontend and ``syn/constraints.sdc``, one clock of 2,220 ps with
separate minimum and maximum delays on every port. Mapped as one flat netlist,
abc did not finish in over an hour, so ``syn/synth_keep.tcl`` keeps every unit
and its large blocks as modules of their own and abc maps them one at a time.
``syn/timing.tcl`` then times the whole netlist at the WC corner and writes
the worst slack, the cells and flops of each unit, the largest flop arrays and
the worst paths traced back to their RTL files, and ``syn/check_report.py``
fails on any missing or unparsed section.

``make elab`` reads both builds through slang once flattened and once with the
flags of this flow (``--keep-hierarchy`` among them), and runs the checks of
``syn/elab.ys`` after each read. A frontend failure of the synthesis read
therefore shows up in CI without a synthesis run. The reads pass
``--no-proc``, and the script converts the processes itself without
``opt_expr`` or ``opt_clean``, so the checks see every cell that slang
produced. A latch cell fails the read, and ``check -assert`` then fails on a
combinational loop, a net with two drivers or a net that is used but never
driven. Note that the slang frontend turns an ``always_comb`` block that
misses an assignment into a loop rather than a latch, and ``check`` reports
it as one.

``check`` copies a cell's whole port for every arc it follows, so its cost
grows with the square of a cell's width. The tile buffers of ``sn_tmx`` and
``sn_tmx_dot`` give muxes of 8,192 bits, and these took most of the check.
The script therefore splits every demux into muxes and cuts every mux wider
than 64 bits into slices with the rules of ``syn/elab_slice.v``. The slices
keep every path and driver of the cell they replace.

``check`` works within one module and does not follow a path through an
instance, so a loop that crosses module boundaries is only seen in a flat
netlist. The two reads that keep the hierarchy also run the script from its
``hier`` label on. In every module it keeps only the cells on flop-free paths
between the module's ports and the ports of its instances, flattens what is
left and runs ``check`` again. Loops within a module were already found, and
the undriven nets left by the deleted cells are tied off first. Without this
step a read that keeps the hierarchy passes such a loop. With the loop
through ``sn_rnd_pow2`` below, the first ``check`` of ``make elab-cut_keep``
found no problem and the second reported 576 loops.

The table gives the user plus system CPU and the peak resident memory of
each read, measured with ``/usr/bin/time -v`` around ``make elab-<read>`` on
the shared eight-core machine while other jobs kept its load between 20 and
27. The flow before is the one without ``--no-proc``, with ``proc``,
``opt_clean`` and a plain ``check`` on the whole netlist. Its cut read was
timed on the same Yosys command with per-pass timing turned on.

.. list-table::
   :header-rows: 1

   * - Read
     - CPU before (s)
     - CPU now (s)
     - Peak before (GB)
     - Peak now (GB)
   * - ``full``
     - 580
     - 242
     - 7.6
     - 6.9
   * - ``cut``
     - 699
     - 215
     - 7.9
     - 6.9
   * - ``full_keep``
     - 476
     - 372
     - 5.1
     - 5.3
   * - ``cut_keep``
     - 504
     - 343
     - 5.1
     - 5.3

In the cut read before, ``check`` took 373 s, ``opt_clean`` 175 s and the two
``opt_expr`` runs 89 s. Now ``check`` takes about 85 s in a flat read, the
slicing about 50 s and ``proc_dlatch`` about 40 s. The reads that keep the
hierarchy spend about 150 s in their two runs of ``check``, and the second
one raises their peak a little above the flow before. The four reads
now take 1,172 s of CPU together, against 2,259 s before.

Each read was run on copies of the tree with faults planted, and every read
failed and reported each of them. The two reads that keep the hierarchy ran
the faults of ``sn_csr`` in one copy and the loop through ``sn_rnd_pow2`` in
another, because a read stops at the first failed ``check``. The flat reads
ran all five in one copy.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change in the copy
     - Reported as
   * - Latch
     - ``sn_csr`` loses the default ``read_data = '0`` of its read mux
     - Loops through ``read_data``
   * - Loop in a module
     - ``sn_csr`` ORs ``pslverr`` into ``write_error``
     - A loop through ``write_error`` and ``pslverr``
   * - Loop across modules
     - ``sn_ffn`` XORs the quotient of each ``u_round64`` into its own input
     - Loops through ``sn_rnd_pow2``
   * - Undriven net
     - ``pready`` in ``sn_csr`` also needs a wire ``spare_n`` that nothing drives
     - ``spare_n`` used but not driven
   * - Multiply driven net
     - A wire ``err_pick`` in ``sn_csr`` gets two continuous assignments
     - Conflicting drivers of ``err_pick``

RAM mapping in the cut build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` counted 3.06 million cells in the cut build and 2.69 million in
the full one, although the cut build is smaller. The RAM wrapper mapped an
array to a fakeram macro only above 4,096 bits, and the arrays that the cut
parameters shrink fell under that line and were built from flops. That was a
mistake of the wrapper, so it now decides from the size the same array has in
the full build (its ``FULL_WIDTH`` and ``FULL_DEPTH`` parameters, which
default to ``WIDTH`` and ``DEPTH``). The scratchpad banks, the attention score
buffer and the norm weights pass them, and the full build maps exactly as
before.

We count the arrays by reading each build through slang flattened, as
``make elab`` does, then running ``memory_collect`` in Yosys and adding up the
``$mem_v2`` cells of ``sn_ram_sp`` and ``sn_ram_tp`` (the flop arrays of the
wrapper) and the fakeram instances.

.. list-table::
   :header-rows: 1

   * - Build
     - Wrapper flop bits before
     - Wrapper flop bits after
     - Macros before
     - Macros after
   * - full
     - 19,584
     - 19,584
     - 171
     - 171
   * - cut
     - 99,540
     - 15,572
     - 49
     - 89

Before the change most of the difference was the K/V code bank (32 arrays of
64 x 32 bits, 65,536 bits), then the K/V maxima and the H buffer (5,120 bits
each), the attention score buffer and the norm weights (4,096 bits each). The
cut build has not been synthesized again since the change, so its per-unit
cells and flops are not recorded on this tree.

``make synth`` of the full build ran on a tree whose product RTL is the same
as this one's (only checker files differ). It met 2,220 ps at the WC corner
with a worst setup slack of +192.3 ps and no failing endpoint, at 2,727,484
cells and 171 macros, with no latch and no problem from the Yosys check. The
worst path runs from the scratchpad's read word select to the address pins of
its bank macros, in five levels. The run took 3 hours 8 minutes on the shared
machine, mostly on one core, and peaked at 12.1 GB. The table gives its
cells, flops and macros by unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
   * - att
     - 1,213,372
     - 35,095
     - 5
   * - tmx
     - 434,018
     - 19,160
     - 20
   * - rnd
     - 227,571
     - 19,513
     - 0
   * - spm
     - 202,028
     - 23,229
     - 126
   * - nrm
     - 150,321
     - 9,176
     - 1
   * - ffn
     - 130,305
     - 11,619
     - 4
   * - head
     - 124,047
     - 12,495
     - 3
   * - rope
     - 103,058
     - 6,339
     - 4
   * - wld
     - 51,783
     - 5,560
     - 8
   * - dma
     - 50,288
     - 8,777
     - 0
   * - cmd
     - 37,538
     - 5,222
     - 0
   * - csr
     - 3,155
     - 370
     - 0

Unit layout
~~~~~~~~~~~

``make pnr`` takes each unit through the stock flow to detailed route, from
one config (``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraints.sdc``).
The unit's SystemVerilog interface ports become flat ports through slang.
Ports that reach the chip keep the budgets of the top-level SDC, and every
interface port gets half the cycle on each side. ``syn/pnr/check.tcl`` and
``syn/pnr/check_pnr.py`` fail a unit on an unrouted net, a router DRC
violation, a row without a tap cell or negative setup or hold slack at the WC
or BC corner.

The flow rebuilds a stage only when a file it lists is newer than the stage's
result, and it does not list ``syn/pnr/config.mk``. Before its first flow call
for a unit, each of ``make pnr``, ``make pnr-ports``, ``make pnr-xcheck`` and
``make gate-test`` therefore runs ``syn/pnr/stamp.py``. It stamps the unit at
its size with the flow's value of every variable that the config sets and with
the SHA-256 of the config, the SDC, every file of ``VERILOG_FILES`` and every
``.svh`` or ``.vh`` file in their folders or in ``VERILOG_INCLUDE_DIRS``. When
the stamp differs from ``sn_stamp.txt`` in the unit's results folder, or that
file is missing, the unit's results, logs, reports and objects of that size are
removed, so every stage runs again. Other units and the other size are left
alone. Each stamp holds the whole config and every file of ``rtl/sn_top.f``,
so any edit of them, even a comment or a line for another unit, makes every
unit synthesize again on its next run.

The stamp does not cover a new release of the flow, of its tools or of the
ASAP7 platform files, nor a flow variable that the config does not set and
that is given on the make command line or in the environment. After such a
change the unit's folders under ``build/pnr`` must still be removed by hand.

A unit past about 40,000 cells in the cut build is laid out with fewer lanes,
rows or heads. With ``SN_SIZE=layout``, the default of ``make pnr``,
``make pnr-ports`` and ``make pnr-xcheck``, the flow adds the parameters under
"Layout-only sizes" in ``syn/pnr/config.mk`` to those of the cut build, and
``SN_SIZE=cut`` leaves them out. Each parameter defaults to the product. The
lanes that are not built drive zero on the unit's outputs and ignore their
inputs, so synthesis removes their logic, while the ports keep their full
width and each built lane keeps every pipeline stage and adder width of the
product. Four blocks are laid out alone as units of their own, and the
layout of their parent leaves them out: the sampler of ``sn_head``
(``head_sample``, with ``SAMPLER 0`` in the head), the K/V bank of ``sn_spm``
(``spm_kv``, that is ``sn_spm_kv`` with its code and maxima banks and the F
slot maxima, with ``KV_BANK 0`` in the scratchpad), the vector divider of
``sn_rnd`` (``rnd_vdiv``, with ``DIVIDER 0``) and the RMS scale of ``sn_nrm``
(``nrm_scale``, with ``SCALE 0``). Without its divider, ``sn_rnd`` drives zero
on the divider ports. Without the scale, the row sum of ``sn_nrm`` goes to the
square root as it is, because otherwise the root and the sum of squares would
fold away and be laid out nowhere. ``in_sum`` and ``in_valid`` of
``nrm_scale`` get the delay of a flop output in the unit SDC instead of half
the cycle. In ``sn_nrm`` they come straight from flops of ``sn_nrm_sumsq``,
and the sum feeds the digit multipliers in the same cycle, which at half the
cycle missed setup by 329 ps in OpenSTA on the synthesized netlist.

The sizes below are the flow's synthesis statistics. The cut column was taken
on earlier trees, before the RAM rule above and the changes listed under
"Port paths", and is given for scale. The layout figures of wld, tmx, att,
head, rope and rnd come from the synth step of ``make pnr-xcheck`` on this
tree.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cut build cells
     - Layout parameters
     - Layout cells
     - Flops
     - Macros
   * - csr
     - 2,342
     - none
     - 2,342
     - 370
     - 0
   * - cmd
     - 15,570
     - none
     - 15,570
     - 2,297
     - 0
   * - dma
     - 49,093
     - ``BUILT_WORDS 2``
     - 30,795
     - 5,261
     - 0
   * - wld
     - 46,962
     - ``BUILT_SLOTS 2``
     - 35,714
     - 4,718
     - 8
   * - tmx
     - not run
     - ``BUILT_ROWS 3``
     - 36,438
     - 4,263
     - 4
   * - att
     - not run
     - ``BUILT_HEADS 1 BUILT_LANES 4``
     - 27,438
     - 2,041
     - 2
   * - ffn
     - 95,330
     - ``COPIES 1``
     - 28,964
     - 3,795
     - 1
   * - head
     - 97,844
     - ``H_CAP 2 DOT_MACS 8 EMB_LANES 1 SAMPLER 0``
     - 35,256
     - 4,349
     - 2
   * - head_sample
     - (in head)
     - none
     - 27,519
     - 3,265
     - 1
   * - rope
     - 63,209
     - ``BUILT_LANES 4``
     - 34,738
     - 3,833
     - 2
   * - rnd
     - not run
     - ``BUILT_LANES 1 DIVIDER 0``
     - 31,121
     - 5,031
     - 0
   * - rnd_vdiv
     - (in rnd)
     - ``BUILT_LANES 1``
     - 13,250
     - 1,708
     - 0
   * - nrm
     - 90,340
     - ``BUILT_LANES 2 SCALE 0``
     - 28,068
     - 4,337
     - 1
   * - nrm_scale
     - (in nrm)
     - none
     - 14,187
     - 718
     - 0
   * - spm
     - 497,061
     - ``C_CAP 16 KV_LANES 32 VEC_LANES 1 SLICE_BANKS 1 KV_BANK 0``
     - 29,633
     - 4,634
     - 7
   * - spm_kv
     - (in spm)
     - ``C_CAP 16 LINE_LANES 32``
     - 20,895
     - 2,051
     - 9

In ``sn_dma`` the parameter keeps two of the four 32-bit words of the R
register, the realigner and the write buffer, and in ``sn_wld`` two of the
eight word slots of each panel line. ``sn_tmx`` builds 3 of its 64 tile rows,
with the accumulator RAM word padded past the 4,096-bit line so that the
accumulators stay on macros. ``sn_att`` keeps one of its four heads with 4 of
its 32 lanes. The place of a lane that is not built takes the product of a
built one (lane 5 takes lane 1), so each of the eight first-level adders of
the score sum still adds four different products. ``sn_ffn`` keeps lanes 0
and 4 on one SIGMOID copy, so both table read stages are laid out. ``sn_spm``
keeps a context of 16 rows, one of the eight lanes of the vector regions, 32
of the 128 codes of a K/V line and one of the four banks of a code slice, and
``spm_kv`` is the same K/V bank, with eight code banks and one maxima bank.
With the K/V bank still inside, ``sn_spm`` came to 54,943 cells, 8,053 flops
and 16 macros.

No unit stays above 40,000 cells. ``sn_att`` had 41,773 cells at two heads
of two lanes on an earlier tree. The settings below were synthesized on this
tree with the synth step of the flow (``UNIT=att``), and there the same two
heads of two lanes came to 29,846 cells. The last two columns give the
worst path into the first-level and second-level registers of the score sum
(``part_q`` and ``total_q``), from OpenSTA at WC on the synthesized netlist.
A path near 120 ps is a flop feeding a flop, which means that the level has
folded away.

.. list-table::
   :header-rows: 1

   * - Heads
     - Lanes
     - Cells
     - Flops
     - First-level path
     - Second-level path
   * - 2
     - 1
     - 20,485
     - 2,128
     - 109 ps
     - 124 ps
   * - 2
     - 2
     - 29,846
     - 2,618
     - 1,698 ps
     - 124 ps
   * - 1
     - 2
     - 17,246
     - 1,555
     - 1,396 ps
     - 124 ps
   * - 1
     - 4
     - 27,438
     - 2,041
     - 1,374 ps
     - 124 ps
   * - 1
     - 9
     - 54,635
     - 3,546
     - 2,007 ps
     - 1,942 ps

With one lane the four products of a first-level adder are one signal, and
synthesis turns both levels into shifts. With two lanes a first-level adder
sees only two different products (p0 + p1 + p0 + p1), and synthesis keeps
one adder and a shift of it. With two or four lanes the eight first-level
sums are equal, so the second level folds. The first lane of part k is lane
4k modulo the built lanes, so the second level keeps eight different sums only
from 9 lanes on, and one head of 9 lanes came to 54,635 cells. No setting of
the two parameters under 40,000 cells keeps the whole score tree. The layout
takes one head of four lanes, the smallest setting with four different
products in every first-level adder. It gives up the second head, so the
score and weight buffers are one head wide and the head select of the
divider numerator and denominator folds away.

``sn_rnd`` at one lane and ``sn_nrm`` at two had 43,787 and 44,399 cells,
most of it shared by the lanes. In ``sn_rnd`` that was the tag pipelines and
FIFOs, the alpha table in flops and the reciprocal loop of the divider, and
in ``sn_nrm`` the 48 by 50-bit product of the RMS scale, the square root and
the queues. Laying the divider and the scale out alone brings every piece of
the two units under 40,000 cells without taking more lanes out. ``sn_nrm``
keeps two lanes so that its sum of squares keeps a real adder.

The reduced build is not the product in every path. Where lanes meet in a
tree (the sum of squares and maxima of ``sn_nrm``, the head maximum of
``sn_rnd_quant``, the second adder level of the head dot with 8 of its 16
MACs), the stages stay but the nodes fed only by removed lanes fold away.
The second adder level of the ``sn_att`` score sum folds into a shift,
because its eight inputs are equal.
The wide selects shrink with the lanes as well: the 64:1 drain mux of
``sn_tmx``, the 16:1 select in front of the divider numerator of ``sn_att``
and the word shift of the ``sn_dma`` realigner. In the nrm layout the first
root stage takes the row sum from the accumulator flops instead of the
output flops of the scale, so the root keeps its stages and widths but not
its data. No simulation runs with a layout parameter below its product
value.

The scratchpad is cut at the ports of ``sn_spm_kv``. In the ``spm`` layout the
K/V read data and maxima are tied to zero and the bank's room is held high, so
synthesis also removes the logic that carries only K/V data. This is the K/V
address and write data selects of the arbiter, the fill's write data, the K/V
line and spill beat responses, the K/V branch of the code and vector
responses, and the code part of the spill's output FIFO, which keeps the 80
maxima bits of each beat. In ``spm_kv`` the same paths start at input ports
that feed its request registers, and its read rotation ends at output ports,
each side with the half cycle of the unit SDC. Neither layout has the whole
path from an arbiter grant to a K/V request register, or from a K/V bank to a
response register.

Layout results
~~~~~~~~~~~~~~

Each layout ran alone, but beside simulations and other checks on the same
machine. Slack is in ps after detailed route at the 2,220 ps clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router DRC
     - Result
   * - csr
     - 2,462
     - +123.2
     - +22.5
     - +296.5
     - +17.5
     - 0
     - Pass
   * - cmd
     - 16,107
     - +214.0
     - +27.5
     - +687.9
     - +40.0
     - 0
     - Pass
   * - dma
     - 31,791
     - +265.4
     - +56.9
     - +560.7
     - +42.1
     - 0
     - Pass
   * - nrm_scale
     - 14,043
     - +399.4
     - +39.0
     - +959.4
     - +23.4
     - 0
     - Pass
   * - rnd_vdiv
     - 13,171
     - +241.3
     - +24.0
     - +709.5
     - +25.5
     - 0
     - Pass
   * - att
     - 30,914
     - +115.7
     - +58.8
     - +442.9
     - +6.5
     - 0
     - Pass
   * - head_sample
     - 27,598
     - +69.6
     - +25.5
     - +652.0
     - +40.6
     - 0
     - Pass
   * - spm_kv
     - 23,764
     - +51.1
     - +102.3
     - +444.9
     - +31.4
     - 0
     - Pass
   * - tmx
     - 36,438 (synthesis)
     - +37.0 after global route
     - no violation after global route
     - not reached
     - not reached
     - 1,125 left in the second iteration
     - Detailed route killed for lack of memory at 14.4 GB

In the earlier round cmd failed setup by 143 ps on ``dma_ctl.wr_idle`` to
``op_spm.valid`` and dma by 296 ps on ``ctl.flush`` to its readies. Both
paths are now registered, and both have passed since. The csr, cmd and dma
runs were made on earlier commits whose RTL of those units is the same as
this tree's, and the nrm_scale, rnd_vdiv and tmx runs on this tree's RTL of
those units. The whole dma run took 2 hours 25 minutes, 105 minutes of it in
detailed route at a peak of 11 GB. nrm_scale took 28 minutes and rnd_vdiv
33. The spm_kv run took 2 hours 14 minutes on four cores, 97 minutes of it in
detailed route, and peaked at 8.9 GB. It ran on this tree's RTL of the K/V
bank, while simulations and proofs shared the machine. head_sample ran on
this tree at a core utilization of 20%, with five cores beside simulations
and proofs. Its run was stopped once after clock tree synthesis when the
machine's processes were ended, and resumed from there. The resumed part took
1 hour 50 minutes, most of it in detailed route, and peaked at 12.8 GB. att
ran on this tree at 20% as well, because its exponent table sits in the same
166.6 um macro. Its stages up to clock tree synthesis ran beside the
head_sample route, and from global route it took 1 hour 23 minutes with five
cores and peaked at 13.6 GB. Its check lists two paths from an input port to
an output port, from ``rst_n`` to ``op.ready`` and to ``vdiv.rsp_ready``,
which keep those readies low in reset. They meet the budget of the unit SDC
by 190.7 ps or more. ``make pnr-ports`` leaves ``rst_n`` out, and an OpenSTA
run of its script with ``rst_n`` left in found these two pairs on the
synthesized att, at 162.8 and 137.9 ps against 666 ps. wld, ffn, head, rope,
rnd, nrm and spm have not been laid out.

Port paths
~~~~~~~~~~

``make pnr-ports`` (``UNIT=name`` for one unit) checks the unit boundaries for
combinational paths from an input port to an output port, which the unit SDC
gives no time. It synthesizes the unit with the stock synth step, then
``syn/pnr/ports.tcl`` loads the netlist in OpenSTA with the WC libraries, the
fakeram libraries and the unit SDC. For every input port except ``clk`` and
``rst_n`` it finds the worst path to each output port, with the bits of a bus
folded into one row, and writes the pairs with their delay and the budget the
SDC leaves them, worst first, to ``build/pnr/ports_<unit>.rpt``. The check
fails on a pair that ``syn/pnr/port_paths.txt`` does not list, on one whose
listed budget is not the SDC's, on one with negative slack, and on a unit that
the synth step cannot read.

At the layout sizes every unit passes, and only ``sn_csr`` has pairs. It
answers APB without wait states, so ``prdata`` and ``pslverr`` are decoded
from the access in the same cycle, and STATUS.BUSY reads ``ring.busy`` of
``sn_cmd``. These pairs are listed with the time left between the APB and
unit budgets (888 ps and 444 ps). On this tree the check was run again for
head_sample, nrm, ffn, wld, rope, head, rnd, att and tmx, and none of them
has a pair. Each run took 8 to 15 s on the netlist of the X check below, and
the last six peaked at 0.2 GB. Every other pair found on earlier trees is
now registered:

.. list-table::
   :header-rows: 1

   * - Unit
     - Pairs
     - Change
   * - cmd
     - ``dma_ctl.wr_idle`` to ``op_spm.valid``
     - The write idle is taken through a flop
   * - dma
     - ``ctl.flush`` to the client readies, and nine write requests to other
       clients' readies
     - The readies ignore ``flush``, and the write arbiter works on the
       requests of the previous cycle
   * - spm
     - 70 pairs from a client's ``valid`` and ``region`` to the ``ready`` of
       the same or another client, up to 339 ps
     - Every client ``ready`` comes from one flop, and a request that loses
       its region waits in its port's hold register
   * - nrm
     - ``code_wr.ready`` and ``vec_wr.ready`` to ``vdiv.rsp_ready``
     - The H and code writes leave through two-entry queues
   * - ffn
     - Six pairs from the residual beat to the X read request and back
     - Beats enter through a two-entry input FIFO, which adds a cycle of
       latency per matmul and keeps a beat per cycle
   * - rnd
     - ``req_first`` to ``req_ready`` of the divider
     - The divider derives the first flag from the previous beat's last flag,
       and a bound assertion checks that it matches the client's flag

The scratchpad change keeps requests in handshake order per region, so a
write is still seen by any read taken in a later cycle, and with no
contention a stream still moves a beat per cycle with the same 3-cycle read
latency. ``job_cycles`` of ``syn_stress``, ``ref_lat150``, ``syn_bp_lat150``,
``ref_c32_slide_kv`` and ``cut_t32`` came out exactly as before it. The spill
proof states its client rules on the ports and covers the hold stage (see
"Spill guard").

Netlist X check
~~~~~~~~~~~~~~~

``make pnr-xcheck XCHECK_UNIT=name`` writes a testbench for the unit's
synthesized netlist (``syn/pnr/xcheck.py``), starts it from X in Icarus with
the ASAP7 cell models, holds reset for 8 cycles and then checks for 32 cycles
that every control output (a name ending in valid, ready, last, err, done,
flush and the like) is known. At the layout sizes it passes for every unit
of the table above. On this tree it was run again for the units below, each
with its own synth step on 2 cores. The times include synthesis, and the
peak memory is that of the largest single process.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Control outputs checked
     - Time
     - Peak memory
     - Result
   * - spm
     - 29,357
     - 25
     - 159 s
     - 0.4 GB
     - Pass
   * - spm_kv
     - 20,895
     - 1
     - 155 s
     - 0.3 GB
     - Pass
   * - head_sample
     - 27,519
     - 1
     - 174 s
     - 0.4 GB
     - Pass
   * - nrm
     - 28,068
     - 9
     - 268 s
     - 0.4 GB
     - Pass
   * - ffn
     - 28,964
     - 4
     - 224 s
     - 0.4 GB
     - Pass
   * - wld
     - 35,714
     - 7
     - 88 s
     - 0.4 GB
     - Pass
   * - tmx
     - 36,438
     - 6
     - 126 s
     - 0.4 GB
     - Pass
   * - att
     - 27,438
     - 8
     - 216 s
     - 0.4 GB
     - Pass
   * - head
     - 35,256
     - 8
     - 181 s
     - 0.4 GB
     - Pass
   * - rope
     - 34,738
     - 2
     - 172 s
     - 0.4 GB
     - Pass
   * - rnd
     - 31,121
     - 12
     - 119 s
     - 0.4 GB
     - Pass

The spm netlist contains ``sn_spm_arb``, which now holds the scratchpad's hold
stage and arbiters. csr, cmd and dma passed on the previous tree, and
rnd_vdiv and nrm_scale on the tree before that move.

The att rows above were taken on a fresh synthesis after the last change of
its layout parameters.

On its first runs it failed for att, spm, head, dma, wld, rnd and nrm, and
each finding was fixed in the RTL. In ``sn_att`` the beat count and head
index of the divider requests were loaded only when a request started, so
``vdiv.req_last`` stayed unknown, and they are now reset with ``send_busy``.
The other findings were flags from queues or registers without reset
(``data_last`` and ``data_err`` of the read clients, ``m_axi_wlast``, the
panel and tile last flags, the divider response last flags and
``kv_wr.last``). They were ignored while their valid was low, and they are
now gated with their valid so that no unknown value leaves a unit.

Synthesized units in the top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-test`` runs a top-level test with one unit's synthesized netlist in
place of its RTL, one unit at a time, and the rest of the cut build stays RTL.
``GATE_UNIT`` lists the units to run (csr, cmd, dma and wld by default). For
each unit the target runs the stock synth step with ``SN_SIZE=cut`` if its
netlist is missing or stale, so the netlist is the unit exactly as the cut
build of ``sn_top`` instantiates it. ``dv/gate/wrap.py`` then copies the
netlist with its module renamed to ``sn_<unit>_gates`` and writes a wrapper
named ``sn_<unit>`` with the unit's own parameters and interface ports. The
wrapper connects each flat port of the netlist (``\ring.enable``, for example)
to its interface member, and stops elaboration if ``sn_top`` passes a
parameter value other than the one the netlist was synthesized with. A
parameter that the flow did not set, such as a layout-only size, was
synthesized at its RTL default, and the wrapper leaves it out. The
combinational ASAP7 RVT cell models of the platform are simulated as they
are, and the fakeram instances of the netlist run on the project's own macro
models.

The platform's flop cells are not used. They are sequential UDPs, and
Verilator 5.052 turns each edge row of a UDP into a clocked block with a
blocking assignment, in no fixed order within the edge, so a flop can read
the value that another flop has just taken in the same edge. ``wrap.py``
therefore leaves the platform's sequential cell file out and compiles the flop
models of ``dv/gate/cells`` in its place. They update with nonblocking
assignments like the RTL, and a netlist cell with no model stops the build.
Every netlist in the table below uses DFFHQx4 as its only flop, and none has
a latch, so no other model has been needed.

The bound checkers of the unit and of its submodules are left out of that
build, because the modules they bind to are no longer inside it. The
checkers of every other unit and the testbench's bus checkers stay in.

The test is ``gate_ref_p8`` from ``dv/gate/gate_tests.txt``. It runs the
reference shape (L=5, D=128, F=336, H=4, V=192) on the cut build with a prompt
of 8 tokens, 2 generated tokens, the K/V cache on and the memory model holding
back 20% of address and write-data handshakes (``+bp_pct=20``). The
testbench compares every logit, token and status block against the model's
expected memory, as in the normal top-level tests. A build failure, a
mismatch or the time-out (``GATE_TIMEOUT``, 7,200 s by default) fails the
unit. Like ``make pnr``, the target is outside CI.

``GATE_VFLAGS`` passes extra Verilator flags to the build. By default it sets
the C++ optimization of the model to ``-O0``, because at the default ``-Os``
the compiler took most of a build (651 of 698 s for cmd). The test then runs
several times slower. With the platform's UDP flops the run took longer than
the build for the largest units. The flop models cut the wld run from 404 s to
46 s, and the nrm run, which was stopped after 42 minutes with the UDP flops,
now ends in 61 s. Above about 100,000 cells Verilator's own conversion takes
most of the build (1,014 of 1,155 s for rnd, and 1,404 of 2,165 s for spm on
this tree). ``GATE_VFLAGS`` also passes ``--stats``, so the build folder keeps
Verilator's time for each of its stages (``obj/Vtb_top__stats.txt``).

Every run in the table used the flop models. The csr and spm netlists were
synthesized from this tree, with ``sn_spm_arb`` inside the spm netlist. The
other netlists come from tree 7945591, except for wld and ffn, whose rows come
from an earlier tree with the same wld and ffn RTL. The earlier runs of csr,
cmd, dma and nrm used the platform's UDP flops, and these runs replace them.

The table gives the runs made, on a shared machine with a load of about 14 on
8 cores (about 20 for the spm run of this tree) and other builds beside them,
so the times are only a rough guide. Cells are the standard cells of the
netlist (macros in parentheses), synthesis is the wall time of the stock synth
step with 2 cores, and the build time is Verilator's own wall time for the
whole top. Peak memory is that of the largest single process of the build and
run. All processes of the earlier spm build together peaked at 5.1 GB. A
passing run takes 67,854 cycles, as on the RTL cut build. The whole ``make
gate-test GATE_UNIT=spm JOBS=2`` took 54 minutes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tree
     - Cells (macros)
     - Synthesis
     - Build
     - Peak memory
     - Test run
     - Result
   * - csr
     - this tree
     - 2,342
     - 37 s
     - 104 s
     - 0.5 GB
     - 30 s
     - Pass
   * - cmd
     - 7945591
     - 15,502
     - 85 s
     - 99 s
     - 0.5 GB
     - 31 s
     - Pass
   * - dma
     - 7945591
     - 50,345
     - 135 s
     - 182 s
     - 1.0 GB
     - 56 s
     - Pass
   * - nrm
     - 7945591
     - 87,562 (1)
     - 623 s
     - 347 s
     - 1.8 GB
     - 61 s
     - Pass
   * - rope
     - 7945591
     - 63,953 (2)
     - 437 s
     - 190 s
     - 1.4 GB
     - 53 s
     - Pass
   * - head
     - 7945591
     - 98,386 (3)
     - 495 s
     - 275 s
     - 1.9 GB
     - 46 s
     - Pass
   * - rnd
     - 7945591
     - 166,661
     - 913 s
     - 1,155 s
     - 3.3 GB
     - 54 s
     - Pass
   * - spm
     - this tree
     - 154,975 (46)
     - 931 s
     - 2,165 s
     - 2.9 GB
     - 147 s
     - Pass
   * - att
     - 7945591
     - 615,078 (5)
     - 5,043 s
     - stopped after 17 min
     - 5.8 GB
     -
     - No result
   * - tmx
     - 7945591
     -
     - stopped after 71 min
     -
     -
     -
     - No result
   * - wld
     - earlier
     - 46,794 (8)
     -
     - 192 s
     -
     - 46 s
     - Pass
   * - ffn
     - earlier
     - 96,789 (4)
     -
     - 440 s
     -
     - 70 s
     - Pass

Before the flop models, the wld netlist failed this test (token 8 of slot 0
was 173 where 175 is expected) and the ffn netlist of an earlier tree never
completed its job, while csr, cmd and dma passed. Two options of ``wrap.py``
found the cause. ``--trace`` prints every port of the unit once a cycle, and
``--rtl`` puts the unit's own RTL in the same wrapper for a reference run.
With the platform's UDP flops, the wld trace first parts from the RTL trace
in cycle 117 after reset, at the first beat of the first table load, where
``tbl.index`` is 1 instead of 0. In the generated C++ the block of the
``tbl_index`` flops in ``sn_wld_tbl`` runs after the block of the ``index``
counter flops, so it copies the counter's new value and every table entry
lands one place late. An earlier run with ``--shadow``, where the RTL of the
unit drives the system and the netlist runs beside it on the same inputs,
had shown no such difference, which we put down to the order of the blocks
changing with the build. With the flop models the same wld run passes, and
its trace matches the RTL trace in every cycle, with each data port compared
while its valid is high.

The ffn netlist of this tree with the UDP flops parts from the RTL in cycle
6,120, at its first vector write, whose ``vec_wr.word`` is 2 where the RTL
has 0. That run was stopped there, and with the flop models ffn passes.

To check that a run really goes through the netlist, one cell of a copy of
the csr netlist was changed by hand (the AO21 that drives the flop of
``ring.tail`` bit 0 became an OA21). The test then failed with no interrupt
after 231,988 cycles and a wrong status block.

The att and tmx netlists did not reach a test run. The att synth step spent
about 73 of its 84 minutes in ABC, mapping some 873,000 logic nodes. Its
Verilator build was stopped by hand after 17 minutes for lack of time,
while Verilator was still converting the design with 5.8 GB in use, before
it had written any C++. The tmx synth step was stopped after 71 minutes,
18 of them in ABC on some 303,000 logic nodes, so tmx has no netlist.

On this tree we tried to shorten the att synth step with the flow's ABC area
script (``ABC_AREA=1``), which runs one choice and mapping pass in place of
the speed script's five rounds. Yosys reached ABC after 13.5 minutes, but
after 22.7 minutes in ABC the ABC process held 13.2 GB and the machine had
less than 1 GB left beside other builds, so the run was stopped and the flow
keeps the speed script. If Verilator's conversion grows with the cell count,
the att netlist, at four times the cells of spm, would take about 90 minutes
to convert under the load of the spm run. We tried Verilator's own ``-O0`` on
the spm netlist to see whether the conversion gets shorter without its
optimizations. It got longer. The build was stopped after 1,142 s of CPU,
still converting with 3.8 GB in use, where the default build had finished
converting in 987 s of CPU with 2.8 GB. No other Verilator option has been
tried, and tmx was not run again.
