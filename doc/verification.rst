Verification
============

We check the engine against one transaction-level reference model, a Python
implementation of the INT-C16 integer contract v1.1 generalized to every shape
of the interface specification. The model and the top-level tests were written
from the specification alone, without the RTL. Expected values come from the
model or from an implementation written independently of the design, never
from the design itself.

Reference model
---------------

``dv/model/sn_model`` holds the model. Every rounding uses the contract's R on
Python integers, and numpy int64 is used only where the operand bound is below
2^63 (each such site checks its bound at run time). Like the engine, the model
ignores container bits above the field width, and it follows the contract's
state schedule (the whole prefix K/V of a layer, then each query row in
order). ``jobs.py`` runs greedy, sampled and scoring jobs on the ring and
predicts the status block, including BAD_DESCRIPTOR, BAD_TOKEN and BAD_TRIT.

``make model-test`` checks every R site against a brute-force definition for
every sign and tie, and the corner values: ties with 2r = d and negative
numerators at each divisor, an all-zero vector with m = 1, residuals at
+524287 and -524288, score deltas giving j of 1024 and 1025, and a
dequantization that needs the clamp. It also checks the reference-shape layout
(283,804 bytes at the contract's offsets), the tables, the window rules, and a
second, scalar model that must agree with the vectorized one bit for bit.

RMSNorm
~~~~~~~

The model computes ``u = R(8 ΣX², H) + 4295`` (interface specification,
Arithmetic) and takes ``math.isqrt(u)``, which equals the contract's
24-iteration restoring root because ``u`` stays below 2^47 at every width. The
scalar model works from ``R(256 ΣX², D) + 4295`` with a restoring root of its
own, so the two share only R and S. Both run the rows below, worked out from
the specification on Python integers. The tests also check that both sums
agree on random rows at every width and equal ``2 ΣX² + 4295`` at D = 128, and
that the restoring root matches ``math.isqrt`` on each side of the squares it
meets.

===============================  ==============  =================  =========  ==============================================
Row                              H               ``u``              ``r``      What it checks
===============================  ==============  =================  =========  ==============================================
X = 4096 everywhere, w = 16384   1, 3, 4, 5, 16  2^32 + 4295        65,536     Y = 4096 at every width
All zero                         1, 3, 4, 5, 16  4295               65         The smallest root
X = (6, 1, 1, 0, ...)            5               4356               66         R in place of a floor
X = (11, 0, ...)                 16              4355               65         A tie with an even quotient, and 4295 added
                                                                               after R
X = (19, 5, 1, 0, ...)           16              4489               67         A tie with an odd quotient (193.5 goes to 194)
X = -524288 everywhere           16              2^46 + 4295        2^23       The largest ``u``, where Y = R(-w, 4) and ties
                                                                               of w/4 round both ways
X = 524287 everywhere            16              8,388,592² + 4295  8,388,592  Y = R(w, 4)
X = (±5137, 0, ...), w = -32768  16              13,198,679         3632       The largest output, ∓185,385, above the
                                                                               contract's 131,072
===============================  ==============  =================  =========  ==============================================

Test cases
----------

``dv/model/gen_case.py`` writes one case directory per test at test time, from
random images: ternary codes, E8 codes including negative values, scales, norm
weights, EXP and SIGMOID from the contract's offline definitions, and cos and
sin from the rule of the interface specification, all evaluated with the
decimal module. The ``stress`` profile drives activations to saturation and
score deltas past 1024, and makes every argmax a tie.

=================  ===========================================================================================
File               Content
=================  ===========================================================================================
``memory.hex``     Initial memory: ring, descriptors, tokens, model image, guard bytes
``apb.txt``        Host program: register writes and reads with expected values, waits for ``irq`` and idle
``expect.hex``     Expected memory after the run, with a byte mask: every logit row, every token, every status
                   block and the guard line after each buffer
``meta.txt``       Shape, mode and bounds for the testbench log, the interrupt wait (``cycles_bound``), and
                   the expected ``CNT_BUSY`` when every job ends OK or with BAD_DESCRIPTOR, or its range
``results.txt``    One line per job with its buffers and the lowest and highest ``GENERATED`` and ``SCORED``
                   the model allows
``clean.hex``      Token and logit buffers as the fault-free run leaves them
``kv_expect.hex``  Every line of every K/V buffer with its record (padding masked) or the buffer's fill, and
                   whether it must hold the record (``=``), may also keep the fill (``?``) or must never be
                   written (``-``), with the spills of each step as comments
``free.txt``       Two-ring cases with shared buffers only: the spans whose data the other ring may change
                   (``FREE``) and the jobs whose results follow from such data (``LOOSE``)
=================  ===========================================================================================

The interrupt wait (``cycles_bound``) is a generous bound, not a performance
target. It takes four times the weight stream, array, attention and head, and
adds the waits and vector passes of every layer and step with a 200-cycle
memory round trip per wait, where deep narrow jobs spend most of their time.
In a two-ring case every turn adds a table load, the save and restore of its
window rows, four memory round trips and 1,000 cycles. Among the release 1.0
tests of the list the closest a job came was 0.68 of its wait
(``kv_spill_ffn_decode_h16``, whose ``+aw_hold`` no estimate sees).
``run_top.py`` stops a test at three times the wait plus 100,000 cycles, so a
hung engine fails.

Chosen rows
~~~~~~~~~~~

``--embed-row TOKEN:SCALE:CODES`` gives one token its E8 row and scale,
``--norm-row NORM:WEIGHTS`` gives one norm (0 to 2L, or ``all``) its weights,
and ``--matrix-fill LAYER,MATRIX=TRIT`` puts one trit in every weight of a
matrix. A list is padded with zeros, and a last value ``V*`` fills the row, so
``--embed-row 3:132104:127*`` makes token 3 a constant row. The first norm
sees ``X = S(R(e g, 4096))``, so with e = 127, g = 132104 gives X = 4096 and
g = 165680 gives 5137, while g = 4096 passes e through.

The ``norm_`` tests use these options at L = 1 or 2, F = 48 and V = 68. Every
prompt starts with the chosen token, and in a scoring job the logits of row 0
depend on nothing else. The model's tests rebuild each ``norm_`` image from
its list line and check that the intended row reaches the norm. Each case was
also generated with the rule misread in the model, and the table gives the
misreadings that change its expected memory (one that leaves ``r`` unchanged
cannot show).

========================  ============================================================  ============================================================
Test                      Row and mode                                                  Misreadings it shows
========================  ============================================================  ============================================================
``norm_const_h*``         X = 4096 everywhere at the first norm, w = 16384, greedy, at  A literal 2 at every H except 4, where the rules agree
                          H of 1, 3, 4, 5 and 16
``norm_round_h5``         X = (6, 1, 1, 0, ...), scoring                                A literal 2, a floor in place of R
``norm_tie_even_h16``     X = (11, 0, ...), scoring                                     A literal 2, 4295 added before R, ties rounded up
``norm_tie_odd_h16``      X = (19, 5, 1, 0, ...), scoring                               A literal 2, a floor, 4295 added before R
``norm_largest_out_h16``  X = (±5137, 0, ...), w = -32768, scoring                      A literal 2, an output clamped to 131,072
``norm_zero_h3``          All zero, so every norm of both layers sees zero for rows 0   None in rows 0 and 1. Row 2, a random row, shows a literal 2
                          and 1, scoring
``norm_stress_h16``       ``stress`` residuals at the second norm, about 230 of 512     A literal 2
                          elements on a rail, scoring
``norm_rail_high_h16``    524287 everywhere at the second norm, scoring                 A literal 2
``norm_rail_low_h16``     -524288 everywhere at the second norm, ``u`` = 2^46 + 4295,   A literal 2, a root of 23 bits
                          scoring
========================  ============================================================  ============================================================

The two ``norm_rail`` tests use the stress image of seed 23, where token 3 is
a constant row of e = ±127 at g = 262143 and every weight of o in layer 0 is
+1, so the attention branch saturates the residual on the rail of the
embedding in rows 0 to 2 of the prompt 3, 3, 3, 10.

Rings, placement and hand-written cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``--mode`` and ``--context`` take a comma-separated list, one entry per job.
``--ring-base`` and ``--data-base`` move the ring and the buffers (the
``audit_high_addresses`` tests use the last 256 bytes of the 32-bit space for
the ring and put every buffer above 2 GiB). ``--container-junk`` sets random
bits above the field of every image container (alpha, g, cos, sin, EXP and
SIGMOID). ``--chain`` makes job i take as its prompt the whole sequence that
job i - 1 left in the shared buffers of job 0, and the model runs each job on
the memory the jobs before it wrote. The model's tests replay such a ring from
``memory.hex`` alone and compare the result with ``expect.hex``. It takes only
generation jobs without the cache or faults, and ``meet_chain`` runs it as a
hand-written case without ``results.txt``, whose per-job counts the
overlapping buffers would confuse.

Hand-written cases are kept in ``dv/tests/cases``. A ``model.txt`` there holds
``gen_case.py`` arguments, from which the runner builds the model image and
expected memory at test time, and rows of an optional ``expect_patch.hex``
replace expected rows that the program changes (for example a status write
that the memory model fails).

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` is module-based SystemVerilog on Verilator with assertions
on. It connects ``sn_top`` to an AXI4 memory model, runs ``apb.txt`` through
APB4 tasks under a cycle watchdog and compares every byte of ``expect.hex`` at
the end. ``dv/tests/run_top.py`` builds the testbench for the full, cut and
stub builds and runs ``dv/tests/top_tests.txt`` in parallel as each build is
ready. A line gives the build, the ``gen_case.py`` arguments or a hand-written
case, the plusargs and the expected outcome, and every line must pass. The
stub tests (``tb_stub``, ``tb_stub_reset``, ``tb_stub_commands``) check the
memory model, error injection, reset handling and host commands against a
behavioural stand-in for ``sn_top`` (``dv/tb/tb_stub_engine.sv``).

Memory model
~~~~~~~~~~~~

The memory model checks the AXI rules of the interface specification on every
beat, and ``tb_axi_chk`` fails a test with more than 16 read bursts open
between AR and the last R beat (the log gives ``max_reads_open``). Bus timing
comes from ``+seed`` through a splitmix64 generator of its own, independent of
Verilator's ``--x-initial unique`` and ``--x-assign unique``. An error range
in ``errors.txt`` answers every beat of a burst that touches it with SLVERR or
DECERR, or with ``RBEAT`` only the read beats inside the range. A reset of any
length, one edge included, drops every burst in flight, and the testbench fails
a test if the model still holds a burst or drives ``rvalid`` or ``bvalid`` on the
first edge after reset.

===============================  ====================================================================================
Plusarg                          Effect
===============================  ====================================================================================
``+rd_lat``, ``+lat_jitter``     Read latency and its jitter
``+r_gap_pct``                   Share of cycles without R data, so later beats can come after the latency
``+bp_pct``                      Share of cycles with each ready low
``+w_bp_pct``                    Replaces ``+bp_pct`` for AWREADY and WREADY, so writes are held off while reads flow
``+aw_hold=N``                   AWREADY low until a burst's AWVALID has waited N cycles
``+b_delay``                     Largest delay of a write response
``+random_ids``                  A random ``rid`` and ``bid`` on every beat and response in place of zero, because
                                 the engine must not check them
``+reset_at=N``                  Reset engine and memory model in mid-traffic and run the whole program again,
                                 with an APB access in the first cycle after reset
``+reset_cycles=N``              Length of that reset in cycles, 4 unless given (1 is the shortest legal reset)
``+reset_at_rd_err``             Take that reset on the edge after the first read beat answered with an error, and
                                 fail unless ``rst_n`` is low on exactly the ``+reset_cycles`` edges after it
``+weight_err=SLVERR``           Answer the first weight burst at a 4 KiB boundary of job 0 with SLVERR (or
                                 ``DECERR``), once
``+first_reset_cycles=N``        Length of the power-up reset in cycles, 6 unless given
``+first_access``, ``+pprot``    The access after the testbench's own resets, and the value driven on ``pprot``
``+log_reads``, ``+log_writes``  A trace of every AR or AW
``+min_reads_open=N``            Fail unless N read bursts are open at some point
===============================  ====================================================================================

Host program
~~~~~~~~~~~~

Besides writes, reads with expected values and waits for ``irq`` and idle,
``apb.txt`` can check ``irq`` (``IRQ 0``, ``IRQ 1``) or that a register is
nonzero or differs from a value (``RNZ``, ``RNE``), and wait for a write burst
at an address (``WAIT_AW``), for the count-th burst in a region
(``WAIT_BURST AR|AW first last count limit``) or for quiet cycles
(``WAIT_QUIET``). ``RESET <cycles>`` resets engine and memory model and goes
on in the first cycle after reset, and ``DURING`` and ``ACROSS`` place an APB
access inside the pulse or in its setup phase just before it, where it may not
see PREADY. ``RACE register data address offset`` writes ``IRQ_STATUS`` or
``ERR_CODE`` exactly ``offset`` cycles after the AW handshake of the burst at
``address``. ``OUTCOME address code...`` accepts any of the codes in a status
block and selects the lines written ``?CODE`` that follow.

For two rings, ``WAIT_IDLE`` can name several status registers and waits
until each reads ``BUSY`` and ``PENDING`` at 0, and ``WAIT_TOUCH`` counts the
bursts that touch a region where ``WAIT_BURST`` counts those that start in it.
``WAIT_ABORT limit`` reads the ``STATUS`` of each ring written ``ABORT`` since
the last such wait, back to back, and fails unless it reads ``BUSY`` 0 within
``limit`` cycles of the access cycle of that ``ABORT``. ``WAIT_RNE address data
mask limit`` reads a register until it differs from ``data`` under ``mask``,
for example a ring's ``RING_HEAD`` until it has moved past a slot.

``gen_case.py --abort-after N`` writes ``ABORT`` N cycles after the doorbell,
and ``--abort-on EVENT[:COUNT][:DELAY]`` DELAY cycles after the COUNT-th burst
of job 0 in the ``weight`` region (the trits, or one matrix as in
``weight.1.down`` without the lines it shares with its neighbours),
``kv-spill``, ``kv-fill`` or ``logits``. ``attention.L`` waits for the first q
read of layer L and then DELAY quiet cycles. ``--abort-meets-end`` lets job 0
end with ABORTED or OK, and the program reads the registers of the outcome
that ``OUTCOME`` finds.

Scoreboard
~~~~~~~~~~

The scoreboard compares memory with ``expect.hex`` under its mask. It counts
the tokens and rows of each job answered OKAY from the first and checks the
count against the status block, the model's range in ``results.txt`` and the
fault-free run. A job that ends with OK must equal the fault-free run in
``GENERATED``, ``SCORED`` and logits rows. After a failed status write the
block issued on W is checked instead. A status block issued while a data write
of its job is unanswered is an error, and so is any write of a job after its
status block.

Every write beat is checked against the strobe rule. A beat with any strobe
clear may write only generated tokens, a beat with every strobe set may not
touch a generated token, and no strobe may touch a prompt token, so the
neighbour of a token at an odd index is never written. The check needs
``results.txt``, so it is off in hand-written cases without one.

K/V records
~~~~~~~~~~~

``kv_expect.hex`` follows the spill rules of the microarchitecture document
(Job loop). A job whose last step has n tokens leaves the records of positions
0 to min(n, C - 1) - 1 in every layer (none when P >= C), each written once by
a step whose window starts at token 0, and ``gen_case.py`` takes each record
from a run of that window (``kv_spills`` in ``jobs.py``). At the end a record
line must hold the model's K codes, V codes and maxima (the padding is
masked), and every other line the fill. For example, ``kv_aw_stall_p15``
(P = 15, C = 16, three steps) leaves positions 0 to 14 of its five layers as
records and position 15 at the fill.

After a fault some lines are relaxed. A record may keep the fill (``?``) from
the step of a bus error on and in every line of an aborted job, but a job that
ends OK after an ``ABORT`` that met its end must hold every record. BAD_TOKEN
and BAD_TRIT are found in the first step. After BAD_TOKEN no line may be
written (``-``), because every window row is embedded before layer 0. After
BAD_TRIT in matrix m of layer l, the first step's records of layers 0 to l - 1
are ``?``, and so is layer l unless m is k or v, because a queued spill may be
issued or dropped (interface specification, Faults). Every other line is
``-``. The BAD_TRIT records come from a run with code 3 read as 0, which
cannot change them.

The memory model also checks every K/V write beat as it is taken, error
responses included. A ``-`` line must never be written, and any other line at
most once between resets and with its record, because a second write would
hide the first. A read burst that overlaps a K/V write burst whose response is
still owed fails the test (a write taken on AW in the same cycle counts),
because a slave may answer a read ahead of an earlier write.

The log counts the lines (``kv_lines_records``, ``kv_lines_fill``,
``kv_lines_untouched`` for lines that kept the fill where allowed,
``kv_lines_unknown`` for an empty mask, zero in every generated case, and
``kv_lines_record_as_fill``) and the checked beats and bursts
(``kv_writes_checked``, ``kv_reads_checked``). The 82 tests of release 1.0 that
use ``--kv``, slide, decode or have a bad token or trit passed in the plain
build with 45,554 record lines, 38,648 fill lines, 2,570 lines of aborted or
failed jobs left at the fill and 45,555 K/V write beats (one before the reset
of ``reset_write``). No record line equalled the fill.

Interrupt, counter and abort checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+cycle_check`` the testbench keeps its own copy of ``STATUS``,
``RING_HEAD``, ``IRQ_STATUS`` and ``CNT_CYCLES`` by the cycle rules of the
interface specification, built only from the APB writes, the descriptor
requests on AR and each status write with its code and response. ``ABORT``
only clears ``ENABLE`` in the copy, also when the same write sets bit 0, and
registers are decoded from ``paddr`` bits 11:2. It checks the following:

- every ``STATUS`` and ``RING_HEAD`` read returns the value of its access
  cycle
- ``irq`` equals ``IRQ_STATUS & IRQ_ENABLE`` in every cycle, with ``DONE`` or
  ``ERROR`` set on the job's last ``BUSY`` edge
- the first descriptor ``arvalid`` comes in cycle t + 5 after a doorbell in
  cycle t, and none comes while ``BUSY`` is 0
- ``CNT_CYCLES`` read at the end equals the copy exactly
- bits 31:16 of every counter's high word read zero (also under ``+counters``)

A ``RACE`` test enables only its job's bit and writes around the completion
edge s (b + 2 after the status response in cycle b, b + 4 after an error
response). A write in cycle s or earlier must leave the new bit or error in
place, and one in s + 1 or later must clear it. A cleared bit drops ``irq``
from the next cycle, a cleared log leaves ``irq`` high, and a kept log holds
the code of the status block (``RING_ERR`` after a failed status write). Each
race test must have writes in both s and s + 1.

``+counter_check`` turns on ``+cycle_check`` and adds two checks. ``CNT_BUSY``
must equal ``busy_cycles`` of ``meta.txt``, or with an aborted job lie between
the count of the other jobs (``busy_cycles_min``) and that count plus the
aborted job's fault-free run (``busy_cycles_max``). ``CNT_BITLINEAR`` must lie
between ``CNT_BUSY`` and ``CNT_CYCLES``. ``--axi-error-on status`` answers the
status write of job 0 with the ``--axi-error`` response and keeps code OK.
Then the issued beat is checked, ``CNT_BUSY`` must count both jobs in full,
and the program reads ``IRQ_STATUS``, the error log and ``RING_HEAD`` while
job 1 still runs, where the ``DONE`` of job 1 cannot hide a missing ``DONE``
of job 0.

An ``ABORT`` written while a job runs (a descriptor was requested after the
last status write response) must bring ``BUSY`` to 0 within 2,000 cycles of
its access cycle. With ``ERROR`` enabled and ``irq`` low at the write, ``irq``
must rise in exactly that cycle, and no read burst may be open when the job
raises its status write on AW (a last R beat in the same cycle counts as
done). The log gives ``METRIC abort_cycles``, ``abort_reads_open`` and
``abort_writes_open``, and an ``ABORT`` with no job seen running is not
measured. ``sn_cmd_abort_chk`` also runs the three abort properties of the
formal harness in every top-level test, with ``ring.complete`` due within
1,999 cycles of the write.

Checks shown to fail
~~~~~~~~~~~~~~~~~~~~

Each check failed on a fault planted in an uncommitted copy of the testbench,
model or case, and the same copies without it passed.

=========================  ====================================================================================  ========================================================
Check                      Plant                                                                                 Result
=========================  ====================================================================================  ========================================================
K/V lines at the end       Last K/V burst left at the fill, or a record written at a position never spilled      Fail in every case
K/V lines at the end       ``syn_h1_kv`` with a record bit flipped, a record and a fill swapped, a line or the   Fail in every case, and a pass with every line marked
                           whole ``kv_expect.hex`` left out                                                      ``?``
K/V write as taken         Every beat taken twice, a wrong value ahead, or the status write also writing a K/V   Fail on the second write, the value or the unspilled
                           line                                                                                  line
K/V fault rules            Model copies with no spill before a bad trit, no spill of the faulting layer, a       Fail in each ``kv_bad_trit`` test tried
                           window shifted by one, or a maximum bit flipped
K/V read against writes    Every K/V write counted as unanswered                                                 ``kv_aw_stall_p5`` and ``kv_spill_ffn_decode_h16`` fail
                                                                                                                 on the first fill
``+cycle_check``           Each expectation moved one cycle either way, and ones in bits 31:16 of the high       All 23 runs fail
                           words
Failed status write        Completion three or five cycles after the error response, or counts taken from        Both ``cnt_status`` tests fail
                           memory
``ABORT`` with ``ENABLE``  ``ENABLE`` left set by ``ABORT`` with bit 0                                           ``audit_abort_with_enable`` fails
Abort time and drain       Limit of 300 cycles with the idle cycle one late, or reads held open 100 cycles       Seven abort tests fail on ``irq``, three on the limit,
                                                                                                                 every one tried on the drain
``sn_cmd_abort_chk``       Limit of 60 cycles                                                                    ``abort_layer_bp`` fails
Soak case                  ``soak_s1_012`` with a logit bit, ``busy_cycles`` or a K/V record bit changed         Fail on each
Two-ring checks            A K/V buffer shrunk, a ``SAVE`` span laid over a written buffer, a fake ring 1 job    Fail on each
                           that owns another job's buffers, an abort bound of 5 cycles, a layer-switching job
                           relabelled, or logits rows relabelled as token writes
Ring 1 hand cases          One expected value wrong, in three copies                                             Fail in each
Shared buffers             The reader of ``rings_tokens_r1_to_r0_after`` run by the model on the writer's        Fail on the reader's logits, on a write outside every
                           starting tokens, ring 1's second job of ``rings_overlap_tokens`` moved by one logits  buffer, on ``CNT_BUSY``
                           row in ``results.txt``, a ``CNT_BUSY`` range of ``pair_fault_tokens_r1`` that
                           ends one below its count
Memory model after reset   Read queue of the memory model kept at reset                                          Fail on the first edge after reset
Reset after an error beat  Reset taken one cycle late                                                            Fail on the reset timing check
Clean job after the reset  Weight error left on for every burst                                                  Fail on the error beat after the reset
=========================  ====================================================================================  ========================================================

Tests by feature
----------------

The top-level list holds the 418 tests of release 1.0, 70 tests of two
sessions and 10 of the ring 1 registers, grouped below by the feature they aim
at, although every test also runs the scoreboard, strobe, K/V and bus checks
above. A trailing ``*`` stands for a family of names.

==========================  ================================================================================================================
Feature                     Tests
==========================  ================================================================================================================
Reference shape             ``ref_c16_*``, ``ref_c32_*`` (greedy at C of 16 and 32, with and without the cache, sliding), ``ref_stress``
Synthetic shapes            ``syn_h1``, ``syn_h1_kv``, ``syn_h3``, ``syn_h3_kv``, ``syn_stress`` (F not a multiple of 32, V not a multiple
                            of 64)
Bus timing                  ``ref_bp``, ``ref_lat150``, ``syn_bp_lat150``
Scoring and sampling        ``score_ref``, ``score_syn``, ``sampled_ref``, ``sampled_v1000*`` (IDs above 255 in the top 40),
                            ``score_c16_p40``, ``score_c2``, ``gen_c2_*``, ``score_p65535``
Cut build                   ``cut_t16``, ``cut_t32``, ``cut_bad_h``, ``cut_bad_c``, ``cut_kv_c16``, ``cut_kv_c32``,
                            ``kv_spill_ffn_cut_p20``, ``kv_att_spill_cut``, ``audit_cut_bad_*``
Registers, ring and APB     ``regs``, ``reg_rules_job``, ``ring_two``, ``ring_doorbell_each``, ``ring_wrap``, ``audit_apb_regs``,
                            ``audit_err_*``, ``audit_enable_*``, ``audit_status_write_ok``, ``audit_irq_mask``, ``audit_pprot_*``,
                            ``audit_pstrb_ignored``, ``audit_tail_high_bits``, ``audit_ring_slot_33000``, ``tb_stub_commands``
Descriptor checks           ``bad_mode`` to ``bad_unused_bits`` (nine), ``audit_bad_l0`` to ``audit_bad_rand_align``, each with nothing but
                            the descriptor read and the status write
Descriptor limits accepted  ``audit_min_shape``, ``audit_pn_max``, ``audit_score_p2``, ``audit_score_n_ignored``, and the largest limits in
                            small shapes: ``audit_l12_f1376_kv``, ``audit_v8192_*``, ``audit_c256_*``, ``audit_score_c256``
BAD_TOKEN and BAD_TRIT      ``bad_token``, ``bad_trit``, ``bad_trit_l1_q``, ``bad_trit_last``, ``audit_score_bad_*``,
                            ``audit_score_last_target``, ``audit_gen_unread_token``, ``audit_bad_token_*``, ``audit_bad_trit_*``,
                            ``score_bad_token_write_bp``
EOS before N tokens         ``audit_eos_greedy``, ``audit_eos_greedy_kv``, ``audit_eos_sampled``
Image at a page edge        ``image_edge_h1``, ``image_edge_h3`` (DECERR just above the image)
Bus errors                  ``axi_slverr_*``, ``axi_decerr_*``, ``ring_desc_*``, ``ring_status_slverr``, each followed by a job that must
                            run correctly
Cached decode               ``kv_slide_c16``, ``kv_slide_h8``, ``kv_h1``, ``kv_h3``, ``kv_sampled``, ``audit_score_kv_*``
K/V faults                  ``kv_bad_trit_*``, ``kv_bad_token_*``
Held spills                 ``kv_aw_stall_p5``, ``kv_aw_stall_p15``, ``kv_spill_ffn_*``, ``kv_next_block_spill_*``, ``kv_att_spill_*``
RMSNorm                     ``norm_*`` (Test cases, Chosen rows)
Image and addresses         ``audit_junk_*``, ``audit_high_addresses_*``, ``audit_ring_modes*``, ``audit_random_ids*``
Reset                       ``reset_early``, ``reset_write``, ``reset_mid``, ``reset_mid_score``, ``reset_mid_sampled``,
                            ``reset_att_spill_*``, ``reset_kv_*``, ``audit_reset_*``, ``reset_rd_err_*`` and
                            ``reset_power_one_edge`` (one edge)
Interrupts and counters     ``irq_race_done``, ``irq_race_error``, ``err_log_race``, ``cnt_*``, ``audit_cnt_cycles``, ``axi_reads_16``,
                            ``*_cycles``, ``counter_bad_descriptor``
Aborts                      ``abort_*``, ``audit_abort_*``
Requests that meet          ``meet_*``
Deep narrow jobs            ``soak_s2_026``, ``soak_s2_038``, ``soak_s2_128``, ``soak_s2_198``
Two sessions                ``pair_*`` (mixed modes, faults, aborts and a reset), ``switch_*``, ``meet_pair_*``,
                            ``ring0_save_unmapped``, ``ring0_reserved_junk``, ``rings_r1_first_*`` (ring 1 first),
                            ``rings_overlap_*`` (shared buffers), ``rings_tokens_*`` (reads of the other ring's
                            tokens)
Ring 1 registers            ``ring1_*``, ``rings_doorbell_pair*``, ``tb_stub_rings``
Batched jobs                ``batch_*`` (Batched jobs)
==========================  ================================================================================================================

Faults with the cache
~~~~~~~~~~~~~~~~~~~~~

The seven ``kv_bad_trit_*`` tests place a bad trit where the K/V rules leave
the most freedom: k of layer 0 at the reference shape, q of layer 2 and v of
layer 3 at P = 9, gate of layer 1 under ``+w_bp_pct=97``, the last row and
column of down in layer 4, and o and k of layer 1 with two K/V blocks (L = 3,
H = 2, C = 128, P = 100). The engine wrote every line it may write except in
``kv_bad_trit_l2_q`` (358 of 486). The three ``kv_bad_token_*`` tests place
the bad token last of 9, at 90 of 100 and in the second window of a scoring
job with ``KV_EN``, and must leave every K/V line untouched.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

The three race tests post 12 jobs with one doorbell each and clear on both
sides of every completion. ``irq_race_done`` clears ``DONE`` of greedy jobs
(L = 1, H = 1, F = 16, V = 64, C = 2) 2 to 13 cycles after the status AW, and
``irq_race_error`` clears ``ERROR`` of BAD_DESCRIPTOR jobs, with the log
holding slot 0 at the end. ``err_log_race`` answers the status writes of slots
6 to 11 with SLVERR and clears the log 4 to 9 cycles after the status AW (6 to
11 for slots 6 to 11). Both ``cnt_status`` tests fail the status write of job
0 and check both ``IRQ_STATUS`` bits, the log (OK with ``RING_ERR``, detail 0,
slot 0) and the two idle cycles before job 1. ``axi_reads_16`` must reach 16
open read bursts and never 17. The ``cnt_`` tests compare these counters (seed
1).

===========================  ============================================================================  ==========  ========
Test                         Jobs                                                                          CNT_CYCLES  CNT_BUSY
===========================  ============================================================================  ==========  ========
``cnt_score_ref``            One scoring window of 19 rows at the reference shape                          111,520     9,310
``cnt_greedy_kv_slide``      L=2, H=3, F=80, C=8 with the cache, a prefill of 3 rows, five cached decodes  71,166      1,248
                             and a slid window, 150 cycles of latency
``cnt_ring_modes``           Sampled, scoring and greedy at C of 8, 2 and 6, back to back                  82,410      1,120
``cnt_status_slverr_kv``     Two greedy jobs at L=2, H=1, F=48, C=8 with the cache, status of job 0        26,267      224
                             answered SLVERR
``cnt_status_decerr_score``  Two scoring jobs of four windows at L=1, H=3, F=80, C=6, status of job 0      88,348      1,872
                             answered DECERR
===========================  ============================================================================  ==========  ========

``score_p65535`` scores P = 65,535 at L = 1, H = 1, F = 16, V = 64, C = 4 with
token 9 set to 64 and must end with BAD_TOKEN, detail 9, in the fourth window,
with ``SCORED`` of 8 and the logits of the first three windows.
``+cycle_check`` also runs in ``ring_status_slverr``,
``audit_status_fail_detail``, ``audit_cnt_cycles``, ``audit_apb_regs`` and the
``*_cycles`` tests.

Aborts
~~~~~~

An abort test posts two jobs, aborts job 0, enables the ring again and checks
job 1 in full. The ``abort_on`` tests place the ``ABORT`` on a weight read, a
quiet bus in attention, a spill write, a fill read or a logits write at 150
cycles of read latency, and their ``_bp`` and ``_gaps`` forms lengthen the
drain. ``abort_on_attention`` aborts 3,000 quiet cycles after the first q
read, and an AR trace puts the first o read about 8,500 cycles after it, of
which the q reads and matmul take well under 1,000, so the abort falls in
attention. The sweeps step the ``ABORT`` one cycle at a time across the token
write of step 1 (``abort_token``), the three descriptor beats
(``abort_fetch``), a request or beat taken by ``sn_dma`` in the flush cycle
(``abort_flush``, on the first spill write, fill read, logits write and table
read, the decode spill and two norm weight loads) and attention beside an open
spill (``abort_att_spill``). ``abort_status_slverr`` and
``abort_on_logits_status_decerr`` also fail the status write, so the job ends
four cycles after the response with ABORTED and ``RING_ERR``.
``audit_reset_abort_drain`` resets the engine mid-drain.

``run_top.py -k abort`` selects 211 tests, 189 of release 1.0 and 22 with two
rings. In the 189, with seed 1, the longest time to idle is 536 cycles
(``abort_on_kv_spill_gaps``, 16 reads and 4 writes open), the shortest 18
(``abort_on_attention``), and the sweeps at most 316. 107 of them check
``BUSY`` and ``CNT_CYCLES`` exactly, through ``+counter_check`` or
``+cycle_check``. The aborted job added 684 cycles to ``CNT_BUSY`` in
``abort_layer`` and none in ``abort_early``.

``abort_after_job_end`` writes ``ABORT`` 4 cycles after the B response of job
0's last token write and 10 cycles before its status write, where the
interface specification leaves the outcome free. With OK every token, logit
and K/V record must equal the fault-free run and ``CNT_BUSY`` must count the
whole job, and with ABORTED the abort checks apply (``METRIC outcome_code``).

Spills under write backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFN phase writes its F store over the K/V bank, so it must wait for any
spill still reading out records. A spill stays open only while the four write
bursts (64 beats) and 4 W beats that ``sn_dma`` collects are full and AW or W
is held. The seven ``kv_spill_ffn`` tests therefore hold writes with
``+w_bp_pct=97`` or ``+aw_hold`` and leave reads free, at the reference shape
in both builds and in one-layer jobs at H of 4, 8 and 16. An early F store
write shows as wrong K/V lines and, after a cached step, wrong logits. A
decode spill (``2 D + 8 H`` bytes, 18 beats at the reference shape) is never
held open there, so ``kv_spill_ffn_decode_h16`` runs at H = 16 (72 beats) and
holds each AW for 10,000 cycles, longer than the Q and O weight reads. The log
gives ``kv_write_stretch_max``, the longest run with K/V record data on AW or
W still to be taken, and ``kv_read_gap_max``, the longest such run without a
read that ends in a read outside the K/V buffers (4,082 to 24,932 cycles
here). The two ``kv_aw_stall`` tests also hold AR (``+bp_pct=95``), the window
of ``kv_aw_stall_p15`` slides in its last step, ``kv_next_block_spill`` stores
the next 64-row block beside a held spill at C of 128, 160 and 256, and
``kv_att_spill`` runs attention beside one.

Two sessions
~~~~~~~~~~~~

A two-ring case comes from the same generator. ``--ring1-jobs`` and the other
``--ring1-`` options put jobs on ring 1, each on ring 0's model or on a model
of its own (``--ring1-model``, ``--ring1-shape``), and ``--layer-switch`` sets
``LAYER_SWITCH`` of each ring. Every job gets buffers of its own, and a job
with layer switching also gets a save area. The model runs each job alone, so
the expected memory holds however the engine interleaves the rings. The save
area is private to the engine, and only the guard line after it is compared.
The host program enables both rings, writes ring 1's doorbell some cycles
after ring 0's (``--ring1-doorbell``, negative for ring 1 first) or after a bus
event of ring 0's first job (``--ring1-doorbell-on``), and waits for both rings
with ``WAIT_IDLE``. ``test_sessions.py`` checks these cases in the model, and
``make model-test`` passed 157 tests with it.

The testbench gives a data burst to the ring whose job owns the buffer it
touches: tokens, random words, logits, K/V records, a save area, or an image
that only that ring's jobs read. On top of the checks of release 1.0 it fails
a test on the following:

- a data burst of one ring while the other ring has a data burst open
- a strobed write byte outside the generated tokens, logits rows, K/V records
  and status blocks of every job and the save areas of jobs with layer
  switching
- a burst that touches the span at the ``SAVE`` field of a job without layer
  switching, up to the first mapped byte
- a status block issued while a data write of its own ring is unanswered
  (writes of the other ring do not count)
- a session that goes on past a boundary while the other ring has a job
  waiting (the turn check)

The turn check sees a boundary at the token write of a step, at the write that
ends a scoring window, at a save write and at a status write. For a job with
layer switching it also follows the trit and norm weight reads, so reading a
second layer in one turn while the other ring waits fails. A job counts as
waiting from the last beat of its descriptor read, and a boundary is checked
only if the job had waited 200 cycles or more by then, because the interface
specification lets a job that becomes ready later wait for the next boundary
(Where requests meet, Two rings). Reads of an image that jobs of both rings run
could belong to either session, so they are left out of the ownership and turn
checks.

Every generated two-ring test, the two-ring soak draws and the ring 1
register cases that run zero descriptors only use ``+busy_check`` (Limits of
the checks, Cycle model of ring 0). It compares ``CNT_BUSY`` with the model's
count for the jobs of both rings, keeps the range check of ``CNT_BITLINEAR``,
and compares ``CNT_RD_BYTES`` and ``CNT_WR_BYTES`` with the beats the memory
model took, as every counter read does. An aborted job gives a range as in
release 1.0. A job that ends with a fault adds at most the invocations it
started, so ``meta.txt`` gives the range from the count of the other jobs to
that count plus the faulting job's invocations up to the one that faulted,
with ``busy_range=1`` to make the testbench take the range as it is. A zero
descriptor adds nothing, which the ring 1 register cases give as
``busy_cycles=0``. The log gives ``session_bursts_ring0``,
``session_bursts_ring1`` and ``session_turns``.

The mixed-mode tests run greedy beside sampled generation (also under
backpressure), scoring beside cached decode, two sliding cached jobs, two
models, ring 1 switching at step ends only, a job that starts while the other
is parked, and rings of three jobs. They use the reference shape at C = 16 or
L = 2, H = 1, F = 48, V = 68 and C = 8.

The ``rings_r1_first_`` tests ring ring 1 first and ring 0 while ring 1's job
runs, on ring 1's first read of a weight matrix or 2,500 cycles later, each
once with ``LAYER_SWITCH`` on ring 1 only (``_switch_r1``) and once on ring 0
only (``_switch_r0``). Ring 1 runs greedy or scoring jobs at the small shape
and sampled generation at the reference shape. A negative ``--ring1-doorbell``
puts ring 1's doorbell first, and ``--ring1-doorbell-on`` with an ``r1.``
event then waits for a burst of ring 1's job before ring 0's doorbell.

The ``switch_doorbell_down_*`` tests cover row 25 of the design review. Both
rings run cached decode with layer switching, and ring 1's doorbell comes 0,
500, 900, 915, 930, 945 and 1,000 cycles after ring 0's first read of the down
matrix of layer 1. The finer steps fall where ring 1's job becomes ready around
ring 0's boundary before layer 2, about 930 cycles after that read. A job run
on the other session's prefetched weights would give wrong logits, a deadlock
on the panel buffers would stop at the cycle watchdog, and ``a_swap_empty``
checks the weight path at every swap. For row 26 ring 0 runs without layer
switching beside ring 1 with it. ``ring0_save_unmapped`` points ring 0's
``SAVE`` at unmapped memory that answers DECERR, and ``ring0_reserved_junk``
fills bytes 40 to 47 with junk. A touch of the span fails the ``SAVE`` check,
and in the first test it would also show as a bus error.

Each ``pair_fault_`` test places one fault on the job of one session while the
other is parked or waiting, and then runs the next job of the faulting ring.
The faults are a bad trit in ring 1's own model, a bad descriptor and a bad
token on ring 1, and SLVERR or DECERR on weights, the first table load, a table
reload, tokens, logits, K/V writes, K/V reads, a save write and a restore read.
A fault on image reads needs a model that only the faulting ring runs. The
faulting job's code and detail are exact, and its counts lie in the model's
range where the bus timing decides the step of the fault. Every other job must
equal its run alone.

The ``pair_abort_`` tests abort the running job of each ring, a parked job of
each ring, a job waiting to start, both rings in back-to-back writes, and each
step of a switch. These are the outgoing ring in its save writes
(``pair_abort_in_save``, with ``+b_delay=40``), the incoming ring in its table
reads and in its restore reads (``pair_abort_in_tables``,
``pair_abort_in_restore`` at 150 cycles of read latency) and the parked ring
while the other's tables load (``pair_abort_parked_in_tables``).
``WAIT_ABORT`` checks the 2,000-cycle bound of each aborted ring (``METRIC
abort_ring0_cycles``, ``abort_ring1_cycles``), and the program then enables
the ring again and checks its next job in full. ``pair_reset_mid`` resets the
engine at cycle 12,000 with both rings busy and runs the whole program again,
with a ring 1 read in the first cycle after reset.

``--overlap`` lays a buffer of ring 1's first job over the same buffer of
ring 0's first job: the generated tokens (the two jobs then read one prompt),
the logits rows, the K/V records or the save area, or several of them.
``--reader-ring`` gives the first job of one ring, as its prompt, the whole
sequence of the other ring's first job in the writer's token buffer. The token
slots that the writer will fill hold valid IDs until it writes them, so
whichever bytes the reader sees are tokens below V and it must end OK. With
``--reader-after`` the program rings the reader's doorbell once the writer's
``RING_HEAD`` has moved past its slot, and the model runs the reader on the
writer's tokens. Otherwise the reader is rung after the writer's first token
write, and only its completion is checked.

Such a case lists in ``free.txt`` the shared spans, and the jobs that read
back what the other ring may write there (tokens, K/V records or saved rows),
whose results may then differ from the model. Neither is compared, and the
``GENERATED`` of such a job need only lie between 1 and N, because other data
can end it on EOS at any step. Its ``CNT_BUSY`` range runs from its first step
to all N of them. The code, ``SCORED`` and ``DETAIL`` of every job are still
exact, each slot must get one status block (a write to a finished job's block
fails the test), every strobed byte must land in the buffers or status blocks
of the jobs, the turn check holds, and the second job of each ring, which has
buffers of its own, must equal its run alone. The lines of a shared K/V buffer
are left out of ``kv_expect.hex``.

A burst that touches buffers of jobs on both rings belongs to neither session.
If it is the token, window or save write of the job that holds the turn, it
ends that turn. Once a turn has ended such a burst may come from either
session, so the next burst that belongs to a ring starts a new turn without
the check of the one before. A write to a buffer of a job whose status block
has gone out is allowed where those bytes also belong to a job still running.

The ``rings_overlap_`` tests share each kind of buffer in turn and all four at
once, the last with backpressure and slow write responses, and switch by layer
on both rings so that the turns interleave. The ``rings_tokens_`` tests let
ring 1 read ring 0's sequence and the reverse, rung after the writer's
completion (``_after``, with a scoring reader in one of them) or after its
first token write (``_during``). The writer's ring has a second job that
interleaves with the reader.

The table gives the test that reaches each rule under Two rings in the
interface specification. The ``meet_pair_`` tests were added for the rules
that no top-level test reached before.

=========================================================================  ==============================================================
Requests that meet                                                         Test
=========================================================================  ==============================================================
Doorbells of both rings back to back while the engine is idle              ``rings_doorbell_pair`` (zero descriptors, both orders), every
                                                                           ``pair_`` test (ring 0 first)
Both rings' first jobs ready to start in one cycle                         ``cmd`` unit test
A job ready while the other session is within a turn                       Turn check of every two-ring test, ``switch_doorbell_down_*``,
                                                                           ``rings_r1_first_*`` (ring 1 first)
``ABORT`` of a parked job, or of one checked and not started               ``pair_abort_parked_r0``, ``pair_abort_parked_r1``,
                                                                           ``pair_abort_waiting_r1``
``ABORT`` of the outgoing session before its save writes are answered      ``pair_abort_in_save``
``ABORT`` of the incoming session after the save writes are answered       ``pair_abort_in_tables``, ``pair_abort_in_restore``
``ABORT`` of the incoming session with save writes still out               ``meet_pair_abort_incoming_in_save``
``ABORT`` of both rings in back-to-back writes                             ``pair_abort_both``
Fault while the other ring's descriptor read is open                       ``meet_pair_fault_desc_read``
Fault while the other ring's status write is open                          ``meet_pair_fault_status_write``
Both rings complete in one cycle                                           ``csr`` unit test only, no top-level case reaches it
Error of one ring while the log holds the other's                          ``ring1_irq``
``LAYER_SWITCH`` written while a job of its ring runs                      ``meet_pair_layer_switch_write``, ``cmd`` unit test
Buffers of the two sessions overlap                                        ``rings_overlap_tokens``, ``_logits``, ``_kv``, ``_save``,
                                                                           ``_all``
A job reads bytes that a job of the other ring writes                      ``rings_tokens_*_after`` (results), ``rings_tokens_*_during``
                                                                           (completion)
=========================================================================  ==============================================================

The two fault tests place the fault by bus timing, with 150 cycles of read
latency. The faulting weight read goes out at doorbell + 13,655. In
``meet_pair_fault_desc_read`` ring 1's doorbell follows ring 0's first read
of the down matrix of layer 1, so its descriptor read goes out 7 cycles after
the faulting read and returns behind its SLVERR. In
``meet_pair_fault_status_write`` ring 1 runs a descriptor with ``MODE`` 3,
and its status write goes out at doorbell + 13,783 and is answered at
+ 14,186. We read these cycles from ``+log_reads`` and ``+log_writes`` runs
of the same cases. A change in the engine's timing can move the transfer out
of the fault's drain without failing the test, so the windows must be checked
again after such a change. In both tests ring 1's job must complete as it
would alone. ``a_ring_rd_clear_at_flush`` and ``a_ring_wr_clear_at_flush`` of
``sn_dma_chk`` are checked in these tests as in every other.

``meet_pair_abort_incoming_in_save`` aborts ring 0 two cycles after ring 1
issues its first save write, with write responses delayed by up to 40
cycles. Ring 0's status write goes out among ring 1's save writes, and ring 1
then goes on from its boundary. The generator option ``--layer-switch-write``
writes both ``CTRL`` registers with ``LAYER_SWITCH`` inverted after a bus
event. In ``meet_pair_layer_switch_write`` it does so after ring 0's first
token write, while both jobs run. Ring 0's job, taken without layer
switching, must never touch its ``SAVE`` span, and ring 1's job must still
end its turn at every layer while ring 0 waits. A copy of the case with the
writes moved ahead of the doorbells failed the ``SAVE`` span check, and with
ring 1's write alone it failed the turn check.

Some of these rules are checked only in part at the ports. The testbench does
not check which session takes the first turn, and in the ``pair_`` tests
ring 0's descriptor is read first anyway. No top-level case completes both
rings on one edge (Limits of the checks), and the two-ring host program checks
only ``VALID`` of the log when both rings fail. The data of shared buffers and
the results of the jobs that read them back are left free, as the interface
specification leaves them. The two-session block of the list takes about
213 s of CPU, the four ``meet_pair_`` tests add about 13 s and the 15
``rings_`` tests about 115 s.

Ring 1 registers
~~~~~~~~~~~~~~~~

The ring 1 register cases are hand-written. Most run zero descriptors, which
end with BAD_DESCRIPTOR after the descriptor read, so that the register rules
can be tried while a ring is busy. ``+max_rd_bytes`` and ``+max_wr_bytes``
bound their traffic.

``ring1_regs`` reads the reset values and tries the access rules of ring 1
alone and beside a busy ring 0, with 150 cycles of read latency to keep a zero
descriptor busy. ``ring1_irq`` covers ``ERROR1``, the enable and
write-1-to-clear of each bit, and the ``RING`` bit and slot of the error log
with an error of the other ring already logged. ``rings_doorbell_pair`` writes
the doorbells of both rings back to back, three slots each and then across the
wrap, and its ``_bp`` form adds backpressure and latency. ``ring1_abort_idle``
checks that ``ABORT`` of an idle ring clears only its own ``ENABLE``, also
while the other ring runs, and that ``LAYER_SWITCH`` reads back per ring.
``ring1_reset_mid`` resets the engine while both rings read descriptors and in
mid-job on ring 1, with a ring 1 read in the first cycle after each reset. Its
three other forms reset again with ``+reset_at`` or ``+reset_at_write``, the
last with ring 0's second status write on the bus. ``tb_stub_rings`` checks the
testbench itself against the stub engine with one slot on each ring.

Batched jobs
~~~~~~~~~~~~

A batched case comes from the same generator with ``--mode batch-greedy`` or
``--mode batch-sampled``. Sequence 0 takes the usual options and sequence 1
the ``--seq1-`` ones (prompt, length, N, seed, random words,
``--seq1-same-prompt``, bad tokens and block overrides), and the case places
the sequence block beside the descriptor. ``--seq1-offset`` misaligns
``SEQ1``, ``--seq1-block`` places a block beside an unbatched job, which must
never read it, and ``--axi-error-seq`` and ``--abort-on s1.EVENT`` put an
error or an abort on sequence 1's own traffic. The model
(``sn_model/batch.py``) runs each sequence as a job of mode 0 or 1 alone and
joins the two into one status block with both ``GENERATED`` halves and the
source bits, so each sequence's logits, tokens and K/V records are compared
with its own buffers. ``make model-test`` passed 194 tests with it, and every
earlier case came out byte for byte the same from the new generator.

The testbench checks each ``GENERATED`` half against the token writes of its
sequence, fails a batched job that ends with a fault while a read burst is
still open at its status write, and takes a step of a batched job as ending
at sequence 0's token write only once sequence 1 has stopped, for the turn
check of two rings. ``+min_rd_bytes`` shows that a failed check of a batched
descriptor still read its block. Batched jobs have no cycle model, so their
tests use ``+busy_check``. ``CNT_BUSY`` is exact for jobs that end OK and a
range for jobs cut short by a fault, and ``CNT_BITLINEAR`` is a range.

The 103 ``batch_`` tests of ``dv/tests/top_tests.txt`` cover blocks of two
slot ranges at C = 16, 64 and 128, EOS of either sequence early and in the
first step, windows sliding at different steps so that a cached decode runs
beside a prefill, P > C with odd window starts, C = 2, identical prompts,
``KV_EN`` clear, the sampled words of the acceptance list in each sequence,
the descriptor checks of a batched job (C at half the capacity and one step
above, sequence 1's P and N at their limits and one past, misaligned
``SEQ1`` and block addresses, modes 5 and 255, SLVERR and DECERR on the block
read), faults under traffic with their source bits (code 3, SLVERR and DECERR
on each sequence's tokens, logits, K/V records, random words and E8 rows and
on weights, tables, norm weights and the head's stream, BAD_TOKEN in each
prompt), ABORT in every phase, batched jobs beside a single-sequence job and
on both rings, and reset in mid-job with an access in the first cycle after
it. ``make soak`` draws a fifth of its one-ring tests as batched jobs, and 33
batched draws of seeds 1 to 3 passed.

The unit testbenches of ``sn_head`` and ``sn_head_sample`` run two-row
operations (greedy and sampled pairs, equal rows, the words 0 and 2^32-1,
ties, flushes during a pair and rows of sequence 1 alone), those of ``sn_att``,
``sn_rope`` and the matmul path run rows of sequence 1 at slot bases of C with
junk in sequence 0's slots and two-range blocks with splits of 1 and
``count - 1``, and those of ``sn_spm`` and ``sn_dma`` run spills and fills of
sequence 1 and source tags with errors on tagged bursts. ``make unit
UNIT=cmd`` runs batched jobs against an operation list built from the
interface specification.

The checkers ``sn_cmd_seq_chk``, ``sn_att_chk``, ``sn_spm_spill_chk``,
``sn_tmx_chk`` and ``sn_head_chk`` assert that no operation of one sequence
names the other sequence's rows or bank slots, that a dropped sequence issues
nothing more, that the two head rows take every E8 beat in the same cycle and
that a two-row head makes one pass over the embedding. These properties have
no formal task yet.

The model fixes some outcomes that the interface specification leaves open:
when sequence 1's token write fails, sequence 0's token of that step counts,
because it was written first, when sequence 0's random word read fails,
sequence 1 writes no token, and an E8 row is read in one burst from its first
line, which the DETAIL of an embed error depends on.

Requests that meet
------------------

The table names the test of every rule of the interface specification (Where
requests meet) that a test reaches. The ``meet_`` tests cover the rules that
no other test reaches. Rules that no test reaches are listed under Limits of
the checks, and the rules of two rings under Tests by feature (Two sessions).

=======================================  ==============================================================  ==============================================================
Section of the interface specification   Requests that meet                                              Test
=======================================  ==============================================================  ==============================================================
Registers while a job runs               Doorbell while a job runs                                       ``ring_doorbell_each``, ``cnt_ring_modes``
Registers while a job runs               Doorbell written back over posted slots                         ``meet_tail_withdraw``
Registers while a job runs               Doorbell written to the head while a job runs                   ``meet_tail_at_head``
Register access rules                    Doorbell not below ``RING_SIZE`` while a job runs               ``audit_enable_toggle``, ``reg_rules_job``
Register access rules                    ``RING_BASE`` or ``RING_SIZE`` while enabled or busy            ``reg_rules_job``, ``audit_enable_off_mid_job``
Register map                             Read-only register written while enabled or while a job runs    ``reg_rules_job``, ``meet_tail_withdraw``
Register access rules                    ``ENABLE`` cleared, or cleared and set, while a job runs        ``audit_enable_off_mid_job``, ``audit_enable_toggle``
Register access rules                    Doorbell against the engine's check after a job                 ``cnt_ring_modes``, ``irq_race_done`` (``+cycle_check``)
Counters                                 ``CNT_CLEAR`` while a job runs                                  ``meet_cnt_clear_busy`` (``+cycle_check``)
Completion                               ``STATUS`` or ``RING_HEAD`` read as a job completes             Every ``+cycle_check`` test
Registers while a job runs               Repeated reads, no side effect                                  ``audit_status_write_ok``, ``audit_irq_mask``
Ports                                    Write with a strobe clear, with ``ABORT`` in it                 ``audit_pstrb_ignored``
Completion                               ``IRQ_STATUS`` cleared as the job sets its bit                  ``irq_race_done``, ``irq_race_error``
Completion                               Error log cleared as a new error arrives                        ``err_log_race``
Writes against the engine's own updates  Error while the log is full                                     ``audit_err_log_full_status``, ``audit_err_log_full_desc``
Completion                               ``IRQ_ENABLE`` written as a job completes                       None on that edge, but ``irq`` is compared in every cycle
                                                                                                         under ``+cycle_check``
Writes against the engine's own updates  Two errors in one job                                           ``audit_bad_token_two``, ``audit_status_fail_detail``
ABORT                                    ``ABORT`` while idle                                            ``audit_apb_regs``
ABORT                                    ``ABORT`` and ``ENABLE`` in one write                           ``audit_abort_with_enable``
ABORT                                    ``ABORT`` with ``ENABLE`` at 0 while a job runs                 ``audit_abort_disabled``
ABORT                                    ``ABORT`` with slots pending                                    ``audit_abort_pending``
ABORT                                    ``ABORT`` while the descriptor is read                          ``abort_in_fetch``, ``abort_fetch_*``
ABORT                                    ``ABORT`` twice                                                 ``meet_abort_twice``
ABORT (order free)                       ``ABORT`` against the job's own end before its status write     ``abort_after_job_end``
ABORT                                    ``ABORT`` after the status write is issued                      ``meet_abort_at_end``, rounds 0 to 4
ABORT                                    ``ABORT`` in the first cycle after a job                        ``meet_abort_at_end``, round 5
ABORT                                    ``ABORT`` as the next slot is taken                             ``meet_abort_at_end``, round 6
Reset                                    ``ABORT`` against ``rst_n``                                     ``audit_reset_abort_drain``
Memory shared between requests           Two jobs writing the same logits                                ``meet_chain``, ``meet_chain_fast``
Memory shared between requests           A job reading tokens an earlier job wrote                       ``meet_chain``, ``meet_chain_fast``
Memory shared between requests           K/V record read back in the same job                            Every ``--kv`` test (``kv_reads_checked``)
Reset                                    ``rst_n`` during traffic                                        ``reset_early``, ``reset_write``, ``reset_mid``,
                                                                                                         ``reset_mid_score``, ``reset_mid_sampled``,
                                                                                                         ``audit_reset_regs_mid``
Reset                                    APB access inside or across reset, and just after it            ``audit_reset_access``, ``tb_stub_commands``
Reset                                    ``rst_n`` with a status write in flight                         ``audit_reset_status_write``
Reset                                    ``rst_n`` for one edge, right after a read error beat           ``reset_rd_err_slverr``, ``reset_rd_err_decerr``
Reset                                    ``rst_n`` for one edge at power-up                              ``reset_power_one_edge``
=======================================  ==============================================================  ==============================================================

``meet_abort_at_end`` runs ten rounds, each on its own pair of slots after a
``RESET``. A round posts two jobs and writes ``ABORT`` 0 to 9 cycles after the
status AW of the first. The first job must keep code OK in its status block
and ``IRQ_STATUS``, ``ENABLE`` must read 0, the head 1 or 2, and ``BUSY`` 0
after 2,000 cycles, and the results of the second job are masked in
``expect_patch.hex``. With seed 1 the status response comes 4 cycles after AW,
so rounds 0 to 4 fall on or before the last ``BUSY`` cycle, round 5 in the
idle cycle after it, round 6 as the second job is taken (it ends ABORTED), and
rounds 7 to 9 while it runs. A copy that reads ``STATUS`` 10 cycles after each
``ABORT`` fails in round 6.

Unit testbenches
----------------

The hardest units have testbenches in ``dv/unit``, with expected values from a
Python generator or from testbench functions written from the contract. Random
traffic comes from ``+seed``. ``make unit`` runs the default seed and the
extra seeds in ``seeds.txt`` (picked from a sweep of 100 to 200 seeds per unit
for the paths furthest from the default), and ``make coverage`` runs the
default only. Verilator gives every process that forks or calls
``process::self`` its own generator, which ``$urandom(seed)`` does not reseed,
so ``seed_random`` seeds both.

==========  ==============  ============================================================================================================
Test        Units           Main cases
==========  ==============  ============================================================================================================
``dma``     sn_dma          Random traffic from every client, latency up to 150 cycles, backpressure, errors, flush and reset in
                            mid-traffic, read throughput
``csr``     sn_csr          Reset values, access types, PSLVERR, ring rules, W1C against a same-cycle event, abort, access in the first
                            cycle after reset
``cmd``     sn_cmd          Exact operation sequences for generation and scoring, every descriptor check, faults, aborts, ring access
                            errors. A flush drops every read beat the bus model still owes, and a knob holds read beats apart
``mm``      sn_wld, sn_tmx  Panels and blocks against a model, odd block sizes, clipped last panels, paired gate and up, code 3, table
                            loads
``rnd``     sn_rnd          Every rounding site at every tie and sign, scale and quantize stages at the bounds, the vector divider with
                            both clients
``rope``    sn_rope         Random heads and positions, bypass order
``ffn``     sn_ffn          Residual saturation both ways, SiLU at j of 1023, 1024 and beyond, negative gates, Q pass-through
``nrm``     sn_nrm          Random rows at every H from 1 to 16, a row of 4096 at D = 32, 96, 128, 160 and 512, ties of ``R(8 S, 16)``
                            on even and odd quotients, rows of -524288 and +524287 at D = 512, an all-zero row, the rows of the
                            specification that place R and 4295, the largest output, A8 over A and F, flushes. ``u`` and ``r`` of every
                            row are compared as well as the outputs
``head``    sn_head         Embedding, logits and argmax at V = 192 and 8192, the head dot at its maximum, ties
``sample``  sn_head_sample  Top-40 order with ties, words 0 and 2^32-1, xorshift32 words, targets on a cumulative boundary
``spm``     sn_spm          Every port against a model array, ordering under contention (held requests), the F store in place, both
                            builds
``att``     sn_att          Heads at H = 3, 4 and 16, causal mask, j of 1024 and 1025, the clamp, and every divider vector running from
                            a first to a last beat over four beats
==========  ==============  ============================================================================================================

The ``mm`` watchdog is 5 million cycles (``dv/unit/mm/plusargs.txt``), since
its seeds end near 154,000 cycles and a hang must stop well inside the 900 s
of a mutant run.

The two-session change added cases to five of these tests. The ``csr`` test
checks both rings against a reference model of the register block over 30,000
random accesses, completions of both rings in one cycle included. It passed at
the default seed, seeds 2 and 3 and 12 more seeds. The ``dma`` test runs the
ring clients beside job traffic and checks ring errors mixed with job errors to
the cycle. Under full job traffic with a 150-cycle memory its slowest ring
transfer took 260 cycles for a read and 176 for a write against the limit of
450, and the read stream still gave 0.998 beats per cycle.

The ``spm`` test saves and restores X rows at H of 1, 2, 3, 4 and 16, for one
row, row 0, the last row and runs of 8, 24 and 64 rows. It compares each save
image with a packing written apart from the RTL and restores over rows that
were overwritten. Backpressure, latencies of 3 to 30 cycles, a flush in
mid-save and in mid-restore and a restore that meets a bus error are also run.
Four rows at H = 16 took 330 cycles to save and 338 to restore. The ``mm``
test checks that ``panels_empty`` and ``tile_empty`` agree with the state of
``sn_wld`` and ``sn_tmx`` and are high again after a flush.

The ``cmd`` test covers the ring clients, ring 1 alone in every mode, and a
bad descriptor and a failed fetch on ring 1 while ring 0 runs. Doorbells of
both rings in one cycle, with shared and with different tables, are checked
against the exact operation stream, and layer switching against the exact
sequence of ``OP_SAVE`` and ``OP_RESTORE``. An ``ABORT`` of a parked ring 1
job completed in 886 cycles, and ``LAYER_SWITCH`` is cleared and set in the
first busy cycle of a job without changing how it switches.

Coverage
--------

``make coverage`` builds every testbench with Verilator's line and user
coverage, runs the whole top-level list and every unit test, merges the
results and reports each RTL file under ``rtl/`` (checkers, macro models,
interfaces and the package are left out, and ``dv/coverage/coverage.vlt``
gives testbench files no line counters). A line is covered when a coverage
point spanning it was hit. Every arm counts as a branch: both arms of each if
(an implicit else included), each case item and default, and both arms of each
conditional operator. The check fails below 90% of lines or branches, on an
exclusion without a reason in ``dv/coverage/exclusions.txt``, and on any cover
point of ``dv/coverage/cover_points.txt`` never hit. The cover points are
``cover property`` statements in the bound checkers:

- an argmax tie, j of 1024 and beyond, a clamped dequantization
- residuals saturating both ways, an all-zero A8 row
- ties of the RMS sum at H = 16 on even and odd quotients, the largest root
- a 4 KiB split, an odd accumulator block, a clipped panel, code 3
- spill, fill, a flush in mid-operation, DECERR and SLVERR
- a switch at a step end, a window end, a layer start and before the final
  norm, a parked job resumed when the other ring's job ends, a new job started
  at a swap
- a table reload, a save and a restore of one row and of several rows
- an ABORT in every state of the switch sequence

``make coverage-report``, which CI runs, applies the same merge and checks to
the data of ``make test COVERAGE=1``. In the clean CI run of this tree it
reported 97.8% of 4,205 lines and 96.3% of 2,160 branches, with no exclusions
and 49 of 49 cover points hit.
Verilator 5.052 records no hits on case items in functions evaluated from
continuous assignments, so a few such items in ``sn_wld_tbl``, ``sn_spm`` and
``sn_ffn`` count as missed although they run.

The switch points are in ``sn_cmd_switch_chk``, which is bound to
``sn_cmd_sched`` and reads the scoring flag of each job loop and the fault
code of each collector through ``sn_cmd``. An abort counts in the state the
scheduler is in when the aborted ring's fault rises. Up to the swap we count
an abort of either ring, because the outgoing ring's abort ends the switch and
the incoming ring's abort sends it back (``c_incoming_gone``). After the swap
only the incoming ring counts, since the parked outgoing ring no longer takes
part. The steps of the switch map to the states of ``sn_cmd_sched`` as
follows.

==============  ====================================  ==============================================
Step            States                                Tests with an ABORT in each state
==============  ====================================  ==============================================
Drain           ``SW_DRAIN``                          ``switch_abort_drain``
Save            ``SW_SAVE``, ``SW_SAVE_WAIT``,        ``switch_abort_save``, ``pair_abort_in_save``,
                ``SW_SAVE_END``                       ``switch_abort_save_end``
Swap            ``SW_SWAP``                           ``switch_abort_swap``
Shape           ``SW_SHAPE``, ``SW_SHAPE_WAIT``       ``switch_abort_shape``, ``switch_abort_shape_wait``
Table reload    ``SW_TBL``, ``SW_TBL_WAIT``           ``switch_abort_tables``, ``pair_abort_in_tables``
Restore         ``SW_RESTORE``, ``SW_RESTORE_WAIT``   ``switch_abort_restore``, ``pair_abort_in_restore``
Resume          ``SW_RESUME``                         ``switch_abort_resume``
Back to out     ``SW_BACK``                           ``switch_abort_back``
==============  ====================================  ==============================================

``SW_SAVE``, ``SW_TBL`` and ``SW_RESTORE`` offer one operation until it is
taken, and the ``_WAIT`` state after each waits for its done. ``SW_SAVE_END`` waits until
every save write is answered. ``SW_BACK`` follows when the incoming ring goes
away before the swap, and the outgoing ring then goes on with its rows and
tables on chip. A switch at a step or window end skips the save and the
restore, and one that finds the table tag of the incoming model skips the
reload. Most of these states last one cycle, so each ``switch_abort_`` test
writes ``ABORT`` a fixed delay after a bus event of ring 1 (its first read of
the down matrix of layer 0, or its first save write), found for the default
timing. A change of the switch timing can move an abort out of its state,
and the report then shows that point as never hit. ``switch_window_end``
runs a scoring job of 20 tokens at C = 8 beside a ring 1 job and switches at a
window end. The other switch, save and restore points are hit by the
two-session tests above. The 50 tests that ``run_top.py -k pair_ -k switch_``
selects passed with the coverage flags of ``make coverage`` and hit all 25 of
these points, and the whole list hit all 49 points in the clean CI run.

Formal
------

``make formal`` runs every task of ``dv/formal/*.sby`` and every planted bug of
``dv/formal/planted.tsv`` through ``dv/formal/run.py all``, in one pool of
``FORMAL_JOBS`` jobs with 900 s per job. A task passes only on PASS, and a
planted bug, applied to a copy of ``rtl`` and ``dv``, only if its task ends
FAIL with a counterexample. The divider comparison (``formal-sim``) and the
start check of the job loop proofs (``formal-start``) run in simulation beside
the pool, and ``make formal-prove`` and ``make formal-planted`` run either
half. Every proved property is also an assertion in a bound checker, so every
test that contains the unit checks it too. On the two-session RTL all 51
tasks passed and all 31 planted bugs were caught in one ``make formal-all``
run at two jobs (2,399 s wall, 4,725 s CPU). The eight ``sched`` tasks took
330 s of CPU and their seven planted bugs 210 s. In the clean CI run of this tree the
whole of ``make formal`` passed again, with 51 of 51 tasks, 31 of 31 planted
bugs, ``formal-sim`` and ``formal-start``, in 4,586 s of CPU. The five switch
tasks (``sched`` ``swap`` and ``swap_bmc``, ``sched_cmd`` ``ops``, ``ops_bmc``
and ``ops_cover``) and their two planted bugs came after those runs. They
passed and were caught at two jobs in 214 s of CPU, 133 s of it in
``ops_cover``, and the ``sched`` and ``sched_cmd`` tasks and planted bugs
before them passed again on the changed harnesses. The ``top`` and
``drain`` abort tasks now run four and six steps deeper than in release 1.0,
because an abort before the job
starts ends it without a flush, and the planted bug that keeps the flush in
the collector is only seen with an abort in the first cycles of the job.

The ``abort_loop`` cover tasks run ``opt -keepdc`` and ``wreduce -keepdc``
at the end of their script, because sby optimizes the SMT model only with
``opt -fast``. About a fifth of the registers of the covers from reset drop
out, while every x bit stays a free value, so the covers reach the same steps
in less solver time.

Properties and depths
~~~~~~~~~~~~~~~~~~~~~

Depths are in clock cycles from reset, and induction is k-induction by
``smtbmc``. The divider tasks (a full equivalence check per step) and the job
loop covers from reset are the longest jobs.

=====================  ========================================================================================================  ==================================
Task group             Property                                                                                                  Depth and engine
=====================  ========================================================================================================  ==================================
``fifo``               ``sn_fifo`` (DEPTH 4 and 3, WIDTH 3): the i-th and j-th pops carry the i-th and j-th pushed words in      Induction at 12, bounded 16, cover
                       order, no push is taken when full, ``out_valid`` exactly when a word is held                              16, all bitwuzla
``div_equiv``          The vector divider core equals a restoring divider at 12-bit widths, outputs of 20 and 8 bits             Induction at 12, bounded 24,
                                                                                                                                 cover, all bitwuzla
``spill``              ``sn_spm``: no fill write, F store write or K/V store into the spill's rows while a spill read is         Induction at 3 (bitwuzla), bounded
                       pending, apart from writes taken before the spill, which are granted ahead of its first read, no spill    12 and cover 24 (yices)
                       done before its last read is answered, spill reads only inside the open spill
``cmd_spill``          ``sn_cmd_layer``: no F store or F code writer and no K/V store into the spill's rows offered while a      Induction at 4 and cover 35
                       spill is open, nothing open at the spill's take (``a_spill_take_quiet``)                                  (yices), bounded 35 (abc bmc3)
``dma_rd``             Every R beat reaches the client of its AR in AR order (``a_route``), client beats come only from R beats  Induction at 10 (bitwuzla),
                       and a request ends only on RLAST (``a_beat_from_r``, ``a_last_on_rlast``), at most 16 bursts between AR   bounded 22 (abc bmc3), cover 24
                       and RLAST (``a_outstanding``), no AR beyond the beats a client asked for and exactly those once its slot  (yices)
                       is free (``a_credit``, ``a_credit_spent``), ``err`` raised once per burst, two cycles after its first
                       error beat, and every error beat flagged to its client (``a_err_once``, ``a_err_to_client``), idle only
                       with nothing owed (``a_idle``)
``dma_wr``             An AW only once all LEN+1 beats are taken (``a_aw_buffered``), W only after its AW and LEN+1 beats with   Induction at 12 (bitwuzla), cover
                       WLAST on the last (``a_w_after_aw``, ``a_w_last``), each B reported once in the cycle after it with the   16 (yices)
                       kind of its burst (``a_b_report``, ``a_report_after_b``), idle only once every B has returned and
                       nothing is buffered (``a_idle``)
``abort`` ``top``      An abort while busy, from step 12 on, is followed by ``ring.complete`` by age 19 (``a_abort_in_time``)    Bounded 38 (abc bmc3)
``abort`` ``drain``    At every ``ring.complete`` up to step 35 that ends an abort no read or write burst is open and the        Bounded 36 (abc bmc3)
                       status write was accepted (``a_abort_drained``), and no AW follows the status write
                       (``a_abort_status_last``)
``abort`` ``fetch``    ``a_abort_in_time`` with aborts in the descriptor fetch up to step 12, slave waits 1 and 2, complete by   Bounded 52 (abc bmc3)
                       age 39
``abort`` ``dma``      After a flush up to step 6 both idle flags are high by age 14 (``a_flush_in_time``), and each high means  Bounded 21 (abc bmc3), cover 12
                       no read or write burst is open (``a_read_idle_empty``, ``a_write_idle_empty``), and the cover reaches a   (yices)
                       flush with read and write bursts open in step 6
``abort_loop``         The three abort properties, limit at age 24, with the abort in the first three cycles of a matmul,        30 steps from a simulated start
                       attend, spill, fill or logits row                                                                         (abc bmc3), covers from reset and
                                                                                                                                 from the start (yices)
``abort_quiet``        From reset or a flush until its unit takes an operation, no bus client of ``sn_wld``, ``sn_head`` or      Induction at 2 (bitwuzla), bounded
                       ``sn_spm`` raises a request or a write beat                                                               10 and cover 12 (yices)
``sched``              ``sn_cmd_sched`` with both sessions free: a boundary hands the units over exactly when the other ring     Induction at 8 without
                       waits (``a_turns_alternate``, ``a_no_switch_alone``), the outgoing session takes no turn back while that  ``a_turn_in_time``, bounded 40
                       ring waits and a swap goes to it (``a_next_turn_other``, ``a_swap_to_waiting``), which holds the units    (bitwuzla), cover 24 (yices)
                       within 17 cycles of the boundary (``a_turn_in_time``), a parked context is kept and handed back as it
                       was parked (``a_parked_ctx``, ``a_resume_ctx``), an aborted parked job stops waiting at once and never
                       resumes
``sched`` ``swap``     ``sn_cmd_sched`` with the sessions free as above and a weight path that fills only from an operation      Induction at 8 without
                       offered to the loader or a tile it passes on: the panels and the tile are empty at every swap             ``a_turn_in_time``, bounded 40
                       (``a_swap_empty``)                                                                                        (bitwuzla)
``sched_layer``        ``sn_cmd_layer`` with LAYER_SWITCH, parks and resumes: a boundary asks only with every unit and sink      Induction at 4 (yices), bounded 36
                       empty and every write answered (``a_bnd_idle``), issues nothing while it waits (``a_bnd_quiet``), and     (abc bmc3)
                       layers 1 to L-1 and the final norm start only after a go, a park or a resume (``a_layer_decided``)
``sched_cmd``          ``sn_cmd`` with both rings: turns on the real boundary wiring, a parked session's job loop state,         Bounded 36 (abc bmc3)
                       descriptor and layer context unchanged (``a_parked_stable``), no flush after the abort of a parked job
``sched_cmd`` ``ops``  ``sn_cmd`` with both rings and ``sn_cmd_layer`` as built: from the park to the resume the sequencer       Induction at 4 (yices), bounded 24
                       offers no operation and only the switch's OP_TBL_JOB to wld and OP_SAVE or OP_RESTORE to spm go out       (abc bmc3), cover 100 of the
                       (``a_switch_ops_only``, ``a_switch_wld_kind``, ``a_switch_spm_kind``, ``a_save_restore_in_switch``), and  fastest run (yices)
                       ``a_swap_empty`` on the weight path of these operations
``sched_ring``         Both walkers and collectors with the ring arbiter: an aborted parked job asks for its status write 6      Bounded 50 (abc bmc3), cover 24
                       cycles after the abort (``a_parked_abort_status``), completes within 27 (``a_parked_abort_time``) and     (yices)
                       never flushes (``a_parked_abort_quiet``)
=====================  ========================================================================================================  ==================================

The divider core of ``sn_rnd`` is used as built with narrowed parameters and
one lane, because the lanes share only the per-vector divisor state. The
20-bit output never clamps and the 8-bit one exercises the clamp.
``formal-sim`` runs the same comparison in Verilator over every 12-bit
numerator and every divisor from 1 to 4095 on all eight lanes. The FIFO
harness tracks two words picked by their push index after reset or flush, and
depth 3 makes the pointers wrap below a power of two.

The ``sched`` groups take the two sessions of ``sn_cmd`` apart, so that each
runs in seconds to a few minutes. ``sched`` runs ``sn_cmd_sched`` as built with
each session as a small free model: a walker that asks for the units, a job
that reaches step or layer boundaries, ends, faults or is aborted, and an
owner that frees the units after its drain. Every answer the switch waits for
(the drain flags, the shape, a table load, a save or restore block) comes
within WAIT = 2 cycles, and a parked context holds 1 to 4 rows, so a save or
a restore is one block. The hand-over then takes at most 17 cycles from the
boundary to the cycle in which the waiting ring holds the units: 3 cycles of
drain, 3 until the save block is taken and 3 until its done, 3 settle cycles,
up to 2 more until both bus sides are idle, the swap, and the cycle after it.
With a limit of 16 the bounded task fails. The induction leaves
``a_turn_in_time`` out, because it would need the cycle count of every switch
state, and the bounded task of depth 40 checks it for every boundary up to
step 23 (the first can come in step 3).

``sched`` ``swap`` runs the same harness with a weight path in place of the
free drain flags. The path fills only from an operation offered to the loader
(the switch's table load, or a table load or matmul of the running job) and
from the tiles the loader passes on, and it may keep its content for any
time. The empty flags are registered and low while an operation is offered,
as ``sn_wld`` and ``sn_tmx`` build them. The session model offers operations
only while the switch is idle, so this task takes ``a_switch_ops_only`` as
given and checks the drain.

``sched_layer`` runs ``sn_cmd_layer`` as ``cmd_spill`` does and reuses its
tracker and invariants. LAYER_SWITCH holds still for the proof, the
scheduler answers go or park, and a resume comes only to an idle sequencer
with every unit empty and a context of 1 to 256 rows whose layer lies inside
the job. The bounded task reaches the boundary before the final norm of a
one-layer job by step 34.

``sched_cmd`` runs ``sn_cmd`` at C 4, H 1, F 16 and P_ROPE 4 with
``sn_cmd_layer`` and ``sn_cmd_shape`` cut out. Their outputs are free and held
to what the layer does that matters here: it issues no operation, ends only a
run it took, and stops at a layer boundary only in a prefill of a job with
LAYER_SWITCH. The bus answers every request in the cycle after it, each ring
has two slots at base 0, and descriptors are small (L 1, H 1, F 16, V 64, C 2)
with MODE, P and N free. The first layer park comes in step 20 and the other
ring holds the units from step 27, so 36 steps hold a park, a whole switch
and the start of the other session's turn. An abort in the very cycle in
which the free units go to the parked job counts as an abort of the running
job and flushes, as ``sn_cmd_fault`` intends, so the harness leaves it out.

``sched_cmd`` ``ops`` keeps ``sn_cmd_layer`` as built, so the operations on the
bus are the sequencer's own. The cut job shape gives the one layer of every
descriptor, and each ring has its own image, so a switch misses the table tag
and reloads the tables. The epilogue sinks answer the matmuls they receive, and
the weight path is the model of ``sched`` ``swap``, fed by the op bus of
``sn_cmd``. With the layer as built even the fastest job reaches its layer
boundary only in step 58, so a bounded run with free inputs does not reach a
switch and the properties rest on the induction. Its invariants state that the
switch runs only for a parked session that holds the units, that the layer
sequencer runs only the table load or the run of the owner's job, that a parked
job waits in the state of its boundary kind, that a job loop is busy only while
its walker is in ``R_RUN`` (or ends a token write after a fault) and its
session owns the units or is parked, and that the weight path is empty from the
drain to the swap. They name the state encodings of ``sn_cmd_sched``,
``sn_cmd_layer``, ``sn_cmd_job`` and ``sn_cmd_ring`` and must follow the RTL.
``ops_bmc`` runs 24 steps without the invariants, enough for the first table
load of each ring. ``ops_cover`` fixes every choice to its fastest value (a
greedy job with LAYER_SWITCH on each ring, P 1, N 2, every answer in the next
cycle, and ring 1 aborted once its tables are loaded). Ring 0 parks in step 58,
its save is taken in step 62 and ring 1 takes the units in step 67. Ring 0 then
resumes on the free units with a table reload in step 81 and a restore in step
83.

``sched_ring`` runs both walkers, their collectors and ``sn_cmd_ring_arb``
wired as in ``sn_cmd``. Ownership, start grants, job ends, unit faults and bad
tokens are free inputs held to the scheduler's rules, and every ring transfer,
the idle flags and an open token write answer within WAIT = 2 cycles. An
aborted parked job registers the fault, enters ``R_DRAIN`` and waits out its
settle time, so it asks for the status write 6 cycles after the abort. In the
worst case the other walker has just taken the ring bus for a descriptor
read, which holds it for up to 12 cycles (the request and three beats), and
the status request, its beat and its response take up to 9 more, which gives
the 27 cycles. With a limit of 27 the task fails. The first parked abort can
come in step 10, so depth 50 checks aborts up to step 22.

Each of these properties is also a concurrent assertion of ``sn_cmd_chk``,
checked in every test that contains ``sn_cmd``: ``a_turns_alternate``,
``a_no_switch_alone``, ``a_next_turn_other``, ``a_swap_to_waiting``,
``a_bnd_idle``, ``a_bnd_quiet``, ``a_layer_decided``, ``a_parked_stable``,
``a_parked_abort_quiet`` and ``a_parked_abort_status``. The two cycle limits
rest on the answer times of the harnesses and are checked only there. In
simulation ``sn_cmd_abort_chk`` keeps the 2,000-cycle bound of the interface
specification. ``make unit UNIT=cmd`` and ten ``pair_`` tests (the parked,
waiting and restore aborts, a start while parked, ring 1 switching at step
ends only, sliding cached jobs, rings of three jobs and a save fault) passed
with these assertions.
The switch properties of ``swap`` and ``ops`` (``a_switch_ops_only`` with its
three kind checks and ``a_swap_empty``) are assertions of ``sn_cmd_chk`` as
well.

Spill rules
~~~~~~~~~~~

``spill`` covers finding 1 of the design review: from the take of a spill
until its last bank read is answered, the spill owns the K/V arrays. The
covers ``c_f_store_after_take`` and ``c_kv_store_after_take`` reach a write
taken before the spill that still waits in the hold stage. ``sn_spm`` runs
with the cut parameters (C_CAP = 32, H_CAP = 4, F_CAP = 336) and with
``sn_spm_vec``, ``sn_spm_code`` and ``sn_spm_kv`` cut out, so their data and
``room`` are free. The clients are free inputs that keep these rules of
``sn_cmd``, which ``sn_spm_chk`` checks in every test that contains
``sn_spm``:

- one operation at a time from take to done
- a spill or fill of 1 to C_CAP rows that fit the bank
- a head count from 1 to H_CAP that holds still while an operation is open
- no F store write and no K/V store into the spill's rows offered while the
  spill is open

The rows rule is narrower than the review's wording, because the K/V stores of
the next 64-row block may start while the spill of the block before is
pending, and those rows never overlap.

``cmd_spill`` and ``cmd_spill_bmc`` show that ``sn_cmd_layer`` keeps these
client rules. The F store and F code writers are the gate and up matmuls and
an ``OP_A8`` with ``codes`` set to ``CREG_FCODES``, and a K or V matmul stores
rows ``row`` to ``row + count - 1``. Both rules are checked on ``valid``.
``sn_cmd_layer`` runs as built (runs of up to 256 rows, FFN_ROWS = 64), and
the job and every unit are free inputs held to these rules:

- a run has 1 to 256 rows with its head rows inside them, and the layer count
  (1 to 12) holds still
- a unit or sink raises done only for an operation it took in an earlier
  cycle, after any number of cycles
- a fault (``halt``) flushes every unit and closes the spill, so nothing taken
  before it completes after it
- every ``ready``, the window tokens, the head result and ``wr_idle`` are free

The helper invariants in ``dv/formal/cmd_spill_track.sv`` copy the state
encoding of ``sn_cmd_layer`` and must follow it. The bounded tasks of both
groups leave the invariants out (``NO_INVARIANTS``), so a planted bug shows on
the properties themselves. ``cmd_spill_bmc`` covers a one-row run through its
spill, its done and the nearest F store operation three cycles later
(``c_f_store_after_spill``, ``c_f_store_nearest``, step 34). In every
top-level test ``sn_cmd_layer_chk`` checks the three properties with
``sn_cmd_spill_track_chk``, and ``kv_aw_stall_p15`` hits its cover
``c_f_store_after_long_spill`` (an F store operation after a spill of at least
65 cycles) twice.

DMA read and write paths
~~~~~~~~~~~~~~~~~~~~~~~~

``dma_rd`` and ``dma_wr`` take ``sn_dma_rd`` and ``sn_dma_wr`` as built with
two clients. Clients and slave are free inputs that keep the handshake rules
of the interface specification and the microarchitecture document (Bus
clients): a request holds until taken or flushed and never asks for zero words
or beats, a token write is one beat, and the slave returns R only for a taken
AR and B only after the last W beat. Addresses stay in the low 64 KiB, reads
take at most 128 words and writes at most 40 beats (still three bursts and 4
KiB splits). The queues keep their built depths (16 bursts in flight, 4
collected write bursts, 4 W beats), and data and strobes are free. The harness
tags each request in its top address bits (client, token write), which change
no decision because neither path looks above the 4 KiB page offset. The helper
assertions name internal signals and must follow the RTL, and
``sn_dma_rd_chk`` and ``sn_dma_wr_chk`` carry the properties without the tags.
The covers reach 16 read bursts in flight, a read split over several bursts, a
token write whose B comes after a flush and an AW presented while the next
burst's beats are buffered. The read task of depth 22 reaches 17 bursts for
the planted bug that depth 10 cannot.

Abort proofs
~~~~~~~~~~~~

``dv/formal/abort.sby`` checks that an abort empties the bus and ends the job
with its status block. ``abort_formal.sv`` runs ``sn_cmd`` and ``sn_dma`` as
built at C 4, H 1, F 16 and P_ROPE 4 and drives the ring registers and the
``sn_ring_if`` abort pulse directly. It assumes the following:

- each of the six units is a free model that raises ``done`` or ``fault`` only
  while it holds an operation and is emptied by ``job.flush``, and the two
  epilogue sinks answer ``last_done`` in the same way
- the bus clients of wld, head and spm request freely while their unit holds
  an operation and are quiet from the cycle after the flush, with reads of at
  most 8 words and writes of at most 2 beats
- reads return a small descriptor (L 1, H 1, F 16, V 64, C 2) with MODE,
  KV_EN, P and N partly free, so a token can be bad, and response codes are
  free
- the slave (``abort_slave.sv``) answers in order, always ready and in the
  cycle after a beat is owed, except in ``fetch``, where ``READY_WAIT`` and
  ``RESP_WAIT`` allow 1 and 2 cycles

``abort_dma_formal.sv`` takes ``sn_dma`` alone with its seven job clients free
up to one flush and quiet after it, and the two ring clients held quiet. Ages count from 1 in the cycle after the
``ring.abort`` pulse or the flush, and the last descriptor beat reaches
``sn_cmd`` in step 11 at the earliest. After a fault in the descriptor fetch
the ring waits in ``R_DRAIN`` until both bus directions are idle, so a burst
already on AR is back before the status block is written
(``a_fetch_before_flush`` in ``sn_cmd_ring_chk``). ``R_DRAIN`` waits
``SETTLE`` = 4 cycles from the flush before it looks at ``rd_idle`` and
``wr_idle``, so the status block comes in the fourth cycle after the flush at
the earliest.

``abort_quiet`` runs ``sn_wld``, ``sn_head`` and ``sn_spm`` as built at the
product capacities, with every input free and the RAMs as cut points, and
proves that their clients keep the quiet window (``a_wld_quiet``,
``a_head_quiet``, ``a_spm_quiet``). ``sn_cmd_layer`` offers no operation from
a fault until the next job, so the window covers the whole drain. The helper
assertions name the registers that the flush clears and must follow the RTL.
The cover reaches a request of each of the five clients by step 6.

In ``abort_loop`` (``LOOP_PHASE``) each task takes the abort only while its
phase is open (a matmul held by tmx, an attend by att, a spill or fill by spm,
a logits row by head), in a greedy job at L 1, H 1, F 16, V 64, C 2, P 1 and N
1 (2 for the fill), with KV_EN only for the spill and fill and token 0 in
every read after the descriptor. Until the phase opens the job runs in its
fastest form (OKAY responses, no faults, an immediate slave, every unit and
sink done in the cycle after its take with its client quiet). From then on the
inputs are free as in ``abort``, except that a unit is done at most 4 cycles
after its take or previous done (``DONE_WAIT``), the spm client only reads in
a fill and writes in a spill, and bit 12 of every unit write address is high,
so that no unit write is taken for the status block.

Each proof starts three steps before its phase opens and runs 30 steps. Yosys
simulates the first ``START`` cycles after ``dffunmap`` (so that an x enable
or reset is not taken as a hold), with the inputs of
``dv/formal/abort_start.sv`` fixed and every other input at x, and ``sim -w``
makes the result the initial state once the phase is checked not open and no
abort open. The Yosys log reports the assumptions on open inputs as failed
during that simulation, because x does not meet them. Bit 0 of the head result
is held at 1, since an EOS token would turn the job state x, and the nine
registers that hold the token are then freed. ``make formal-start``
(``dv/formal/abort_start_tokens.py``) simulates the fill start 13 times, each
with one token bit held to a value that EOS does not have, and fails when two
start states differ outside the freed registers. The ``*_start_cover`` tasks
reach the abort and the completion in the same steps as the ``*_cover`` tasks
from reset, and sby fails a cover task with a cover unreached. Steps count
from reset, so sby's step 27 of the fill proof is step 147.

==========  ===================  ===========  =======================  =======================
Task        Phase opens in step  Proof steps  Aborts checked in steps  Covers reached in steps
==========  ===================  ===========  =======================  =======================
``matmul``  65                   62 to 91     65 to 67                 65 and 81
``attend``  74                   71 to 100    74 to 76                 74 and 90
``spill``   68                   65 to 94     68 to 70                 68 and 84
``fill``    123                  120 to 149   123 to 125               123 and 139
``logits``  94                   91 to 120    94 to 96                 94 and 110
==========  ===================  ===========  =======================  =======================

Planted bugs
~~~~~~~~~~~~

Each row of ``dv/formal/planted.tsv`` is a deliberate test bug applied to a
copy of the tree, never a switch in the product, and must make its task fail
with the property and step below.

=================  =========================  =============================================  =====================================
Row                Task                       Bug                                            Fails on
=================  =========================  =============================================  =====================================
``fifo-1``         ``fifo`` ``prove_d4``      Push taken when full                           ``a_no_push_full``, step 6
``fifo-2``         ``fifo`` ``bmc_d3``        Pointers wrap at a power of two                ``a_first_pop``, step 6
``spill-1``        ``spill`` ``bmc``          Spill done at its last issue, reads in flight  ``a_done_after_reads``, step 10
``spill-2``        ``spill`` ``bmc``          Fill writes also during a spill                ``a_fill_excluded``, step 3
``spill-3``        ``spill`` ``bmc``          Spill read overtakes a held F store write      ``a_f_store_before_reads``, step 6
``spill-4``        ``spill`` ``bmc``          Spill read overtakes a held K/V store          ``a_kv_store_before_reads``, step 6
``cmd_spill-1``    ``cmd_spill_bmc``          The FFN norm does not wait for the spills      ``a_f_store_outside_spill``, step 34
``cmd_spill-2``    ``cmd_spill_bmc``          The K/V phase repeats after its last block     ``a_kv_store_outside_spill``, step 22
``dma_rd-1``       ``dma_rd`` ``bmc``         Beats follow the grant, not the burst record   ``a_route``
``dma_rd-2``       ``dma_rd`` ``bmc``         Request end on every beat of its last burst    ``a_last_on_rlast``
``dma_rd-3``       ``dma_rd`` ``bmc``         One burst too many after an exact fill         ``a_slot``
``dma_rd-4``       ``dma_rd`` ``bmc``         Burst queue one deeper than the limit          ``a_queue_ptr``
``dma_rd-5``       ``dma_rd`` ``bmc``         Errors on drained beats dropped                ``a_err_once``
``dma_wr-1``       ``dma_wr`` ``prove``       Burst queued one beat early                    ``a_buffer``
``dma_wr-2``       ``dma_wr`` ``prove``       WLAST one beat early                           ``a_w_open``
``dma_wr-3``       ``dma_wr`` ``prove``       W released before the AW handshake             ``a_w_open``
``dma_wr-4``       ``dma_wr`` ``prove``       Token write responses not reported             ``a_b_report``
``dma_wr-5``       ``dma_wr`` ``prove``       Idle with B responses outstanding              ``a_idle``
``abort-1``        ``abort`` ``top``          The flush is never issued                      Step 34
``abort-2``        ``abort`` ``dma``          ``wr_idle`` ignores the write path             Step 7
``abort-3``        ``abort`` ``drain``        Completion without the status response         Step 18
``abort-4``        ``abort_loop`` ``fill``    Collector disarmed once the job starts         ``a_abort_in_time``, step 147
``abort-5``        ``abort_loop`` ``fill``    Drained read bursts never leave the queue      ``a_abort_in_time``, step 147
``abort_quiet-1``  ``abort_quiet`` ``bmc``    Head fetch requests survive the flush          ``a_head_quiet``, step 5
``sched-1``        ``sched`` ``bmc``          A parked job of the other ring is not waiting  ``a_turns_alternate``, step 9
``sched-2``        ``sched`` ``bmc``          A step-end switch turns back after the drain   ``a_next_turn_other``, step 7
``sched-3``        ``sched_layer`` ``bmc``    No boundary before the final norm              ``a_layer_decided``, step 34
``sched-4``        ``sched_layer`` ``bmc``    Boundary asked before the layer is idle        ``a_bnd_idle``, step 34
``sched-5``        ``sched_cmd`` ``bmc``      Every job loop sees the shared run end         ``a_parked_stable``, step 30
``sched-6``        ``sched_ring`` ``bmc``     A walker without the units ignores its abort   ``a_parked_abort_status``, step 17
``sched-7``        ``sched`` ``bmc``          Resume context read by the incoming ring       ``a_resume_ctx``, step 8
``sched-8``        ``sched_cmd`` ``ops_bmc``  A started job also runs the resume steps       ``a_switch_ops_only``, step 12
``sched-9``        ``sched`` ``swap_bmc``     The drain waits for the bus alone              ``a_swap_empty``, step 7
=================  =========================  =============================================  =====================================

In simulation, ``cmd_spill-1`` with ``a_ffn_after_spill`` removed stops every
``kv_spill_ffn`` test on ``a_f_store_outside_spill``, while the
``kv_aw_stall`` tests and ``ref_c16_slide_kv`` pass, because they hold reads
back as much as writes. ``cmd_spill-2`` stops ``kv_aw_stall_p15`` on
``a_kv_store_outside_spill``. A next K/V block that starts one row early is
not a planted bug, because it overlaps only in runs of more than 64 rows,
beyond the bounded depth, and the broken helper invariant ``a_spill_behind``
gives UNKNOWN rather than a trace.

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults with ``shuf`` from a fixed list
of operators, half in control logic (the sequencer, bus and register units, or
a line that names a handshake, state, counter or flag). The table
``dv/mutants/mutants.tsv`` is committed before any run. A row leaves it only
if it does not build or its line is gone, and new draws only add rows.

Rows 33 to 42 were drawn over the two-session RTL alone, with
``draw.py --since`` and the release 1.0 commit, which keeps only the lines that
``git diff -U0`` shows as added or changed since that commit. Without
``--since`` the pool and the draw are as before. ``--count 8 --seed 3`` gave
rows 33 to 40. Each new row runs a unit test, and the eight rows that stayed
took about 2,750 s of CPU in ``dv/mutants/run.py``, the runner of
``make mutants``, with the coverage flags of CI but without its compiler
cache. Almost all of it went to the builds.

``make mutants`` applies each row whose test is listed in
``dv/mutants/enabled.txt`` to a copy of the tree and runs that test through
``make unit`` or ``run_top.py``. A mutant is killed when the test fails,
including by its cycle watchdog. The build of a row has an hour and the
simulation 900 s from the start of its first seed. A build error, a build or
simulation past its limit and a failed case generation are runner errors,
never kills, and each fails ``make mutants``. A row in
``dv/mutants/equivalent.txt`` is proved equal to the design with eqy on every
run instead, and a waiver covers a surviving row only. The table has 39 rows:
36 killed, 1 proved equivalent and 2 waived, as the clean CI run of this tree
gave them. Rows 1 to 32 keep their release 1.0 outcomes.

==========  ==============  ====================================================================================================
Row         Outcome         Note
==========  ==============  ====================================================================================================
2           Killed          By the ``att`` unit test, which checks that each divider vector runs from a first beat to a last
                            beat over four beats
7           Killed          The mutant never frees an accumulator, so the ``mm`` test hangs and its cycle watchdog of 5 million
                            cycles stops it
13          Left the table  Its line appears twice in ``sn_dma_wr``. Row 31 was drawn in its place with
                            ``draw.py --count 1 --seed 2``
28          Equivalent      ``(a > n) ? n : a`` and ``(a >= n) ? n : a`` agree when a equals n, proved by eqy
31          Waived          The reset value of ``complete_ring_err`` in ``sn_cmd_ring`` is never read. ``sn_csr`` samples it
                            only in ``R_COMPLETE``, which is entered only after the status write's response, and the flop
                            is written in the cycle of that response. The mutated module differs at its own output right after reset, so eqy on the module
                            cannot prove it, and a proof over ``sn_top`` was not run
32          Killed          Planted by hand, not drawn. ``sn_cmd_layer`` counts a spill as done in the cycle ``sn_spm`` takes
                            it, so the FFN norm and the gate matmul no longer wait for the spill. ``a_ffn_after_spill`` trusts
                            the same count and stays quiet, and ``kv_spill_ffn_aw_hold_l1`` stops on ``a_f_store_outside_spill``
34 and 35   Left the table  The ``(!`` operator of ``draw.py`` wrote ``((``, which leaves a parenthesis open, so neither
                            built. It now writes ``(``, and rows 41 and 42 were drawn in their place with
                            ``draw.py --since`` and ``--count 1`` at seeds 4 and 5
39          Waived          The reset value of ``panels_empty`` in ``sn_wld`` is never read. The mutant differs from the
                            design only while ``rst_n`` is low and in the first cycle after it. ``sn_cmd_sched`` reads the
                            flag only in ``SW_DRAIN``, and the same reset holds its switch in ``SW_IDLE`` through that cycle.
                            eqy on ``sn_wld`` stopped at the 900 s limit. Its sat strategy passed the flag's partition,
                            but a plain ``sat -seq`` run on the same miter shows the two flops apart after one cycle of
                            reset, so we do not count that as a proof. A proof over ``sn_top`` was not run
All others  Killed          By their unit test
==========  ==============  ====================================================================================================

Performance and acceptance
--------------------------

``make perf`` runs ``dv/tests/perf_tests.txt`` at the maximum shape with a
150-cycle memory and no backpressure, and reads the counters through APB.
``dv/tests/perf_report.py`` then prints every figure against its target, and
it fails a figure that misses its target or lacks a passing job or a metric.
The prefill figure is ``CNT_BUSY`` over ``CNT_BITLINEAR`` at T = 256. The
decode figure is the difference between a job of one step and one of two with
the same seed and cached prefill, so it holds the second step alone. It is
taken after a prompt of 8 tokens or of 255 (a full window of 256 that still
reuses the cache). These seven jobs ran on the two-session RTL with ring 1 idle
and gave the same counters as on release 1.0, cycle for cycle.

The two-session jobs run one model on both rings under ``+busy_check``. A
switch figure compares an interleaved case with its ``_serial`` twin, in which
``--ring1-doorbell-on idle`` holds ring 1's doorbell until ring 0 is idle. The
twin therefore runs the same two jobs one after the other, with the same
prompts, buffers and ``LAYER_SWITCH``. Cycles are ``CNT_CYCLES``, bytes are
``CNT_RD_BYTES`` plus ``CNT_WR_BYTES``, and the switches of a run are its
``session_turns`` less one.

- Decode switch. Both rings run cached decode with layer switching after an
  8-token prompt, at N = 2 and at N = 3. We take the extra cycles of each
  interleaved run over its twin, and divide their difference between N = 3 and
  N = 2 by the difference in switches (26), so the prefills and job starts
  cancel. All but the two switches at step ends save and restore row T-1.
  The ``decode_step_switch_`` jobs repeat this without layer switching, where
  the sessions switch at step ends only and nothing is saved.
- Prefill switch. Ring 0 runs a T = 256 prefill with layer switching, and ring
  1's doorbell comes with ring 0's first read of the q matrix of layer 5. Ring
  0 is parked before layer 6 while ring 1 runs an 8-token job without layer
  switching, and is then restored. The cost is the ``CNT_CYCLES`` of
  ``prefill_switch_t256`` less those of its twin. The save and restore bytes
  are 256 rows of 80 H bytes each way (327,680), taken from the case, and the
  byte counters of the two runs differ by exactly that. Note that the twin
  fetches and checks ring 1's descriptor while ``BUSY`` is high, where the
  interleaved run does it during ring 0's turn. This credits the switch with
  about 204 cycles, the ``BUSY`` cycles before ring 1's first table read in a
  bus trace of the two cases (``+log_reads +log_writes``). Without that credit
  the switch would take about 42,020 cycles, 60 above its limit. The trace
  puts about 300 cycles above the byte time into the save, 660 into the
  restore (a memory latency at the start of each of its four 64-row blocks)
  and 100 into the hand-overs.
- Decode pair. The cycles of ``decode_switch_gen3`` less those of
  ``decode_switch_gen2``, over their bytes at 16 per cycle. The difference
  holds one cached token of each session with its 26 switches and their save
  and restore bytes.
- Prefill pair. Two T = 256 prefills run with layer switching on both rings, so
  each is parked at every layer start while the other runs a layer.

=======================================================  ==========================  ===================================================
Figure                                                   Target                      Measured
=======================================================  ==========================  ===================================================
Array busy in BitLinear cycles, prefill at T = 256       At least 70%                95.9%, 4,743,168 of 4,944,768 cycles
                                                                                     (``prefill_max_t256``)
Cycles of a cached decode token over its bytes at 16     At most 1.25                1.09, 1,185,017 cycles for 17,460,016 bytes
per cycle, full window of 256                                                        (``decode_max_w256_gen2_kv`` less
                                                                                     ``decode_max_w256_gen1_kv``)
The same at a window of 9                                At most 1.25                1.07, 941,064 cycles for 14,059,312 bytes
                                                                                     (``decode_max_gen2_kv`` less
                                                                                     ``decode_max_gen1_kv``)
Switch between two cached decode sessions with layer     At most 1,000 cycles        370 cycles, 9,610 cycles for 26 switches
switching                                                                            (``decode_switch_gen3`` and ``decode_switch_gen2``
                                                                                     against their ``_serial`` twins)
The same without layer switching                         At most 1,000 cycles        41 cycles, 82 cycles for 2 switches
                                                                                     (``decode_step_switch_`` jobs)
One switch at a layer start of a T = 256 prefill         Save and restore bytes/16   41,816 cycles against 41,960
                                                         plus 1,000 cycles           (``prefill_switch_t256`` less
                                                                                     ``prefill_switch_t256_serial``)
Cycles of a pair of cached decode tokens, one per        At most 1.25                1.07, 1,893,634 cycles for 28,207,712 bytes
session, over their bytes at 16 per cycle                                            (``decode_switch_gen3`` less
                                                                                     ``decode_switch_gen2``)
Array busy in BitLinear cycles, two interleaved          At least 70%                95.9%, 9,486,336 of 9,889,536 cycles
prefills at T = 256                                                                  (``prefill_pair_t256_busy``)
=======================================================  ==========================  ===================================================

At the full window the decode step runs about 30,000 cycles further above its
byte time than at a window of 9, close to twelve attentions over 256 positions
that do not overlap the weight stream (inferred from the counters). Two more
figures come from unit tests. The read stream at 150 cycles of latency without
backpressure gives 0.998 beats per cycle against 16 bytes per cycle
(``make unit UNIT=dma``), and one row of attention at position 255 with H = 16
takes 2,236 cycles against about 2,200 (``make unit UNIT=att``).

Acceptance
~~~~~~~~~~

``make accept`` runs ``dv/tests/accept_tests.txt`` on the full build, outside
CI, with random images and every logit row, token and status block compared
with the model (``JOBS`` sets the workers). Every shape gets four jobs, with P
and N (P and C for scoring) as below.

=======================  ==  ==  ====  ====  ===  ======  ========  ========  ========================  =======
Shape                    L   H   F     V     C    P_ROPE  Greedy    Cached    Scoring                   Sampled
=======================  ==  ==  ====  ====  ===  ======  ========  ========  ========================  =======
Reference (``acc_ref``)  5   4   336   192   32   32      28, 12    28, 12    81, 32                    9, 8
Middle (``acc_h7``)      3   7   688   2000  64   64      58, 12    58, 12    129, 64                   12, 6
Large (``acc_l6``)       6   12  1024  5000  128  128     125, 5    124, 7    193, 128                  10, 4
Maximum (``acc_max``)    12  16  1376  8192  256  256     256, 2    255, 3    257, 256, also 81, 64     8, 3
                                                                              and 33, 16
=======================  ==  ==  ====  ====  ===  ======  ========  ========  ========================  =======

Greedy and cached jobs start just below C and run past C - P steps, so the
window slides, and with ``--kv`` the steps before the slide are cached
decodes. Scoring prompts are longer than C, so the second window steps by C/2.
Sampled generation runs a ring of four jobs, one per word source: xorshift32
from 260500 plus the prompt index (state updated before each word, as in the
contract), all zero, all ones, and a word whose target lands exactly on a
cumulative sum of the top-40 weights. The maximum shape is cut down (Limits of
the checks). Its sampled jobs run as three parallel tests, and its extra
scoring jobs give the maximum image a smaller C, with windows ending at 64 and
80 (C = 64) and at 16, 24 and 32 (C = 16).

``make accept JOBS=3`` passed all 21 tests on this tree in 3 hours 14
minutes, on a machine shared with the full synthesis and other jobs. The 20
jobs of one ring gave the same cycles as on release 1.0, and the table gives
those cycles with the minutes of the release 1.0 run on an idle machine
(``make accept JOBS=2``, 2 hours 42 minutes in all). ``acc_h7_pair`` puts a
greedy job past the slide on ring 0 and a cached decode past the slide on ring
1, each ring with its own model and ``LAYER_SWITCH`` set, so the sessions
switch at layer starts and reload the tables at every switch. It ran 3,479,610
cycles with 64 turns and took 6 minutes.

============================  ==========  =======  =======================  ==========  =======
Test                          Cycles      Minutes  Test                     Cycles      Minutes
============================  ==========  =======  =======================  ==========  =======
``acc_max_kv_slide``          26,844,172  37       ``acc_l6_greedy_slide``  9,932,757   12
``acc_max_greedy_slide``      25,745,239  28       ``acc_l6_kv_slide``      7,360,136   9
``acc_max_score_c256``        82,491,598  98       ``acc_l6_score``         27,112,150  32
``acc_max_score_c64``         26,963,167  38       ``acc_l6_sampled``       1,481,336   8
``acc_max_score_c16``         11,413,184  14       ``acc_h7_greedy_slide``  3,355,755   4
``acc_max_sampled_extreme``   3,068,104   10       ``acc_h7_kv_slide``      2,143,194   3
``acc_max_sampled_xorshift``  3,068,105   6        ``acc_h7_score``         4,575,486   5
``acc_max_sampled_boundary``  3,068,110   5        ``acc_h7_sampled``       589,674     3
``acc_ref_greedy_slide``      1,454,664   2        ``acc_ref_score``        640,490     1
``acc_ref_kv_slide``          1,090,064   1        ``acc_ref_sampled``      428,708     2
============================  ==========  =======  =======================  ==========  =======

Soak
----

``make soak`` runs random jobs outside CI. ``dv/tests/soak.py`` draws
``SOAK_COUNT`` tests (default 20) from ``SOAK_SEED`` (default 1, also the
``+seed`` of every simulation), and ``run_top.py`` runs them under
``+counter_check`` against the model (``JOBS`` sets the workers). Every draw
must pass the descriptor checks of its build (``soak.py`` stops otherwise),
and a rough estimate rejects draws above 5M cycles. One test in five runs on
the cut build. Shapes span H of 1 to 16, L of 1 to 12, F in multiples of 16 up
to 1376, V in multiples of 4 up to 8192 (mostly odd multiples) and even C from
2 to 256, with P_ROPE equal to C in half the draws and up to 2C otherwise.
Wide heads come only with one or two layers and long contexts only with one or
two heads. The jobs cover every mode and word source, cached decode and rings
of two or three jobs, half of the prompts slide the window (some from far
beyond C). Bus plusargs (backpressure on every ready or on writes alone, R
gaps, read latency of 1 to 150 cycles with jitter, B delays, AW holds, random
IDs), resets in mid-traffic (one test in twelve), moved buffers, junk bits and
the ``stress`` profile are drawn per test.

About one draw in four puts jobs on both rings instead, a share that
``SOAK_RINGS`` sets (``SOAK_RINGS=1`` draws two-ring tests only). These draws
come from a generator of their own, so the one-ring draws that remain keep the arguments
they had under the same seed. Each ring gets one or two jobs in any mode, ring
1 runs ring 0's model or, in 40% of the draws, a model of its own with a shape
drawn apart, and each ring's ``LAYER_SWITCH`` is drawn. Ring 1's doorbell comes
with ring 0's, before it, after a delay or on a bus event of ring 0's first
job, and a ring 0 without layer switching sometimes gets junk or an unmapped
``SAVE``. The two-ring draws run under ``+busy_check``, because
``+counter_check`` models the cycles of ring 0 alone. The two-ring draws of
seeds 1 to 4, 30 tests in all, passed on the two-session RTL.

Seeds 8, 24 and 26 then drew 40, 100 and 40 tests, of which 17, 30 and 14
put jobs on both rings. All 61 two-ring draws passed, run by ``make soak`` or,
where it did not report a verdict, by ``run_top.py`` on the same list and
seed. They held 149 jobs (53 greedy, 35 sampled and 61 scoring). 17 ran on
the cut build and 24 gave ring 1 a model of its own. 45 set ``LAYER_SWITCH``
on at least one ring and 14 on both, 24 wrote ring 1's doorbell on a bus
event of ring 0 and 8 wrote it first, 13 gave ring 0 junk or an unmapped
``SAVE``, 27 set ``KV_EN`` and 3 reset the engine. The busiest test took 25
turns. The runner stopped reporting partway through seeds 24 and 26, so of
the 119 one-ring draws 44 passed with its verdict, 51 have only the verdict
of their logs (``TEST PASSED`` and no error), and 24 of seed 24 were not run
to the end. No long soak of the two-session RTL has been run.

The results below ran on the release 1.0 RTL, before the two-ring draws. Seeds
1, 2 and 3 ran 100, 250 and 200 tests with ``JOBS=2``, and all 550 passed. They
held 648 jobs, every one ending OK in the model, and covered every H and L, F
from 16 to 1376, V from 68 to 8136 and C from 2 to 256, with P_ROPE above C in
256 tests and P up to 62,536. 113 ran on the cut build, 216 set ``KV_EN``, 66
were rings, 277 slid the window, 42 reset the engine and 360 had backpressure.
Seeds 1 and 3 ran with an interrupt wait shorter than the present one, and seed
2 with the present wait, reaching 0.52 of it at most. Four seed 2 tests are
deep narrow jobs (10 to 12 layers, one or two heads) that spend their time
mostly in the per-layer terms of the wait, and they are in the top-level list
as ``soak_s2_026``, ``soak_s2_038``, ``soak_s2_128`` and ``soak_s2_198``. Seeds
11, 12 and 13 ran 450, 450 and 300 tests with ``JOBS=2``, and all 1,200 passed.
They ran on RTL that differs from the release 1.0 RTL only in the layout-only
parameters of ffn, nrm, rnd and head and in the move of the head
post-processing into ``sn_head_post`` (Reduced sizes). They held 1,430 jobs,
every one ending OK in the model, and covered every H and L with P up to
63,203. 255 ran on the cut build, 415 set ``KV_EN``, 150 were rings and 73
reset the engine, and the slowest reached 0.50 of its interrupt wait.

Continuous integration
----------------------

``.ci/run`` installs what is missing and runs every check once, in four stages
side by side. numpy and pytest come from pip, or from ``python3-numpy`` and
``python3-pytest`` where pip refuses an externally managed environment. A
failed stage leaves the others running, and CI fails when any stage fails.

==========  ============================================================  ========================================================
Stage       Commands                                                      Parallel work
==========  ============================================================  ========================================================
``tests``   ``make test COVERAGE=1``, then ``make coverage-report`` and   ``nproc / 2`` unit builds of two compile jobs each,
            ``make mutants``                                              ``nproc`` top-level workers, ``nproc / 2`` mutant
                                                                          workers of two compile jobs each
``formal``  ``make formal``                                               ``nproc / 2`` tasks
``elab``    ``make elab``                                                 One read per 8 GB of available memory once 8 GB is set
                                                                          aside, at least one and at most four
``lint``    ``make lint``                                                 One tool at a time
==========  ============================================================  ========================================================

An elaboration read peaks near 7 GB and the compile jobs of the other stages
can take about 8 GB, so on a 24 GB machine the reads run one at a time. The
mutants run after the tests so that their builds do not compile beside the
test builds, and every Verilator build goes through ccache (``build/ccache``).
``make test COVERAGE=1`` passes or fails exactly as ``make test`` does, and
``make coverage-report`` fails when a unit, or a top-level test expected to
pass, left no data, so a partial or stale run cannot pass. Only the default
unit seeds are merged. Each stage writes ``build/ci/<stage>.log``, and the
whole log of a failed stage is printed at the end. A stand-in ``make`` that
failed ``make lint``, ``make formal`` or ``make coverage-report`` made the run
exit with 1 and name that stage, while the other stages ran to their end.

Most of the CPU time goes to the formal tasks, the top-level simulations and
the C++ compiles of the Verilator models, so we keep the compiles cheap. The
top-level model compiles at ``-O1`` (``-O2`` simulated no faster), and so do
the unit testbenches, except those in ``UNIT_O0`` of the Makefile. Those
compile at ``-O0`` because at ``-O1`` their compile costs more CPU than their
runs gain, and ``spm`` and ``cmd`` start first. Their coverage files and run
logs were the same at both levels. The figures below are CPU seconds of
``make unit UNIT=<name> COVERAGE=1``, one unit at a time on a loaded machine
with an empty cache.

=====  =====  =====
Unit   -O1    -O0
=====  =====  =====
cmd    288    124
csr    118    60
ffn    42     32
spm    815    415
=====  =====  =====

``run_top.py`` generates each case in a process forked from a server that has
already imported the model, which saves the interpreter start and the numpy
import of every case, and the case files are the same byte for byte. It names
the sources relative to the tree, so that a top-level mutant copy can take
from ccache the objects that its mutation leaves unchanged.

The clean run of release 1.0 took 15 minutes and 100 CPU minutes (user plus
system) on an idle machine with 8 cores and 22 GB available, from a fresh clone
with an empty HOME and only Debian's ``python3`` (3.13) on the PATH, inside the
targets of 30 minutes and 160 CPU minutes. Every stage passed: lint in under a
minute, formal in 8, elaboration in 10 with one read at a time, and the tests
in 15 (145 model tests, 12 unit testbenches, 418 of 418 top-level tests, the
coverage figures and the 31 mutant rows). A run on two cores was not measured
to its end, and its formal stage runs one task at a time.

A later clean run of the release 1.0 tree, with a cold compiler cache and only
Debian's ``python3`` on the PATH, took 26.8 minutes and 184 CPU minutes.

The release 1.1 tree was run the same way, from a fresh copy with an empty
HOME, an empty compiler cache and only Debian's ``python3`` on the PATH, on 8
cores with 21 GB available. It passed in 31.9 minutes of wall time and 198.6
CPU minutes (11,505 s user and 412 s system). Every stage passed: lint in 1
minute, formal in 19 (51 of 51 tasks, 31 of 31 planted bugs, 4,586 CPU
seconds), elaboration in 20 with one read at a time, and the tests in 32 (159
model tests, 12 unit testbenches, 483 of 483 top-level tests, the coverage
figures and the 39 mutant rows). A gate-level build and test ran beside it for its
first 27 minutes and a layout for its last 5, so the wall time is above that of
an idle machine. The CPU figure is above the target of 160 minutes.

The tree with batched jobs and the one-edge reset tests was run from a fresh
clone with an empty HOME and an empty compiler cache, on 8 cores with 23 GB
available, no other job on the machine and the machine's default ``python3``
(3.11). It passed in 18.0 minutes of wall time and 121 CPU minutes (6,995 s
user and 270 s system), inside both targets. Every stage passed: lint in under
a minute, elaboration in 10, formal in 10 (56 of 56 tasks, 33 of 33 planted
bugs, 2,525 CPU seconds), and the tests in 18 (194 model tests, 12 unit
testbenches, 604 of 604 top-level tests, 98.1% of 4,587 lines and 96.8% of
2,438 branches, 49 of 49 cover points and the 39 mutant rows). An earlier clean
run of the batched tree without those three tests, on an idle machine of the
same kind, took 33.7 minutes and 227 CPU minutes, so the margin depends on the
machine that runs it.

Synthesis
---------

``make synth`` runs the stock OpenROAD-flow-scripts synthesis on ASAP7 with
the slang frontend and ``syn/constraints.sdc``, one clock of 2,220 ps with
separate minimum and maximum delays on every port. ``syn/synth_keep.tcl``
keeps every unit and its large blocks as modules so that abc maps them one at
a time, because abc did not finish the flat netlist within an hour.
``syn/timing.tcl`` times the whole netlist at the WC corner and reports the
worst slack, the cells and flops of each unit, the largest flop arrays and the
worst paths with their RTL files, and ``syn/check_report.py`` fails on a
missing or unparsed section.

The RAM wrapper maps an array to a fakeram macro when its size in the full
build (``FULL_WIDTH`` and ``FULL_DEPTH``, defaulting to ``WIDTH`` and
``DEPTH``) is above 4,096 bits, so the scratchpad banks, attention score
buffer and norm weights stay on macros in the cut build. ``memory_collect``
counts 19,584 flop bits in the wrapper and 171 macros in the full build, and
15,572 and 89 in the cut build.

``make synth`` of the full build ran on the two-session RTL of this tree (its
later changes touch checker files only). It met 2,220 ps at the WC corner with
a worst setup slack of +200.6 ps and no failing endpoint, at 2,762,305 cells
and 171 macros, with no latch and no problem from the Yosys check. The worst
path still runs from the scratchpad's read word select to the address pins of
its bank macros, and the worst ``rst_n`` path has +160.7 ps. The run took 3
hours 5 minutes beside other jobs and peaked at 12.3 GB. Release 1.0 gave
+192.3 ps at 2,727,484 cells.

=====  =========  ======  ======  =====  =======  ======  ======
Unit   Cells      Flops   Macros  Unit   Cells    Flops   Macros
=====  =========  ======  ======  =====  =======  ======  ======
att    1,197,889  35,095  5       head   129,884  12,495  3
tmx    435,846    19,162  20      ffn    129,036  11,619  4
rnd    226,373    19,513  0       rope   97,756   6,339   4
spm    216,381    25,127  126     cmd    67,761   9,767   0
nrm    151,035    9,176   1       dma    54,552   9,434   0
wld    51,785     5,561   8       csr    4,007    453     0
=====  =========  ======  ======  =====  =======  ======  ======

cmd grows by 30,223 cells and 4,545 flops with the second ring walker, fault
collector and job loop, the scheduler and the session contexts, and spm by
14,353 cells and 1,898 flops with the save and restore path.

Elaboration checks
~~~~~~~~~~~~~~~~~~

``make elab`` reads both builds through slang, once flattened and once with
the flags of the synthesis flow (``--keep-hierarchy`` among them), so a
frontend failure of the synthesis read shows in CI, and runs ``syn/elab.ys``
after each read. The script converts processes without ``opt_expr`` or
``opt_clean``, so the checks see every cell that slang produced. A latch fails
the read, and ``check -assert`` fails on a combinational loop, a net with two
drivers or a net used but never driven. Note that slang turns an
``always_comb`` block that misses an assignment into a loop, not a latch.
``check`` costs the square of a cell's width, so muxes wider than 64 bits (the
tile buffers of ``sn_tmx`` give 8,192) and demuxes are first cut into slices
that keep every path and driver (``syn/elab_slice.v``). It does not follow a
path through an instance, so the reads that keep the hierarchy also check the
flattened flop-free paths between each module's ports and its instances.

Every read failed on copies of the tree with a latch (``sn_csr`` without the
default of its read mux, reported as loops through ``read_data``), a loop in a
module (``pslverr`` ORed into ``write_error``), a loop across modules
(``sn_ffn`` feeding the quotient of each ``u_round64`` back into its input,
576 loops seen only by the second ``check`` of a read that keeps the
hierarchy), an undriven net and a net with two continuous assignments. A read
stops at its first failed ``check``, so the reads that keep the hierarchy ran
each fault in its own copy.

Equivalence of the later RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make accept`` and ``make synth`` ran before ffn, nrm, rnd and head gained
their layout-only parameters and before the head post-processing moved into
``sn_head_post``. Yosys equivalence runs (``equiv_make``, ``equiv_simple`` and
``equiv_induct`` after flattening, with the RAMs as black boxes) compared each
of these units at its product parameters before and after. They proved every
compared signal equal for ``sn_ffn`` (19,423) and ``sn_nrm`` (17,529), and for
``sn_head_dot`` (2,132, Reduced sizes). For ``sn_rnd``, whose alpha RAM had to
be modelled as flops because its instance moved into a generate branch, 18,832
signals were proved and 314 were left unproven, and the run on the whole of
``sn_head`` did not end within the time it was given. These runs are not part
of ``make formal``. ``make perf`` ran again on the release 1.0 RTL and gave
the same counters as before in all seven jobs. On the two-session tree
``make accept`` and ``make synth`` ran on the present RTL of these units, so
their figures no longer rest on these runs.

Unit layout
-----------

``make pnr`` takes each unit through the stock flow to detailed route, from
one config (``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraints.sdc``),
with the unit's interface ports flattened through slang. Ports that reach the
chip keep the budgets of the top-level SDC, and every interface port gets half
the cycle on each side. ``syn/pnr/check.tcl`` and ``syn/pnr/check_pnr.py``
fail a unit on an unrouted net, a router DRC violation, a row without a tap
cell or negative setup or hold slack at the WC or BC corner. The flow does not
list the config as a stage input, so ``syn/pnr/stamp.py`` runs before every
``pnr`` and ``gate-test`` target and removes a unit's results when the config,
the SDC, a source or include file or a flow variable that the config sets has
changed. Any edit of the config or of ``rtl/sn_top.f``, even a comment,
therefore makes every unit synthesize again.

Reduced sizes
~~~~~~~~~~~~~

A unit past about 20,000 cells in the cut build is laid out with fewer lanes,
rows, heads or entries, so that a detailed route peaks well under the memory
of the machine. With ``SN_SIZE=layout``, the default of ``make pnr``,
``make pnr-ports`` and ``make pnr-xcheck``, the flow adds the parameters under
"Layout-only sizes" in ``syn/pnr/config.mk`` to those of the cut build, and
``SN_SIZE=cut`` leaves them out. Each parameter defaults to the product. The
lanes that are not built drive zero on the unit's outputs and ignore their
inputs, so synthesis removes their logic, while the ports keep their full width
and each built lane keeps every pipeline stage and adder width of the product.
Six blocks are laid out alone and left out of their parent: the sampler of
``sn_head`` (``head_sample``, ``SAMPLER 0``), the row post-processing of the
head dot (``head_post``, ``DOT_POST 0``), the K/V bank of ``sn_spm`` with the F
slot maxima (``spm_kv``, ``KV_BANK 0``), the vector divider of ``sn_rnd``
(``rnd_vdiv``, ``DIVIDER 0``), the quantize stage of ``sn_rnd``
(``rnd_quant``, ``QUANT 0``) and the RMS scale of ``sn_nrm`` (``nrm_scale``,
``SCALE 0``). In their place ``spm`` ties the K/V read data and maxima to zero
and holds the bank's room high, ``sn_rnd`` drives zero on the divider and
quantize ports, ``sn_nrm`` passes its row sum to the root as it is, and the
head dot passes its row dot a, sign-extended, to its logit register, so that
the MAC pipeline in front of it stays. Inside their parents the inputs
``in_sum`` and ``in_valid`` of ``nrm_scale`` and ``a_row``, ``a_g``,
``a_valid`` and ``m`` of ``head_post`` come straight from flops, so the unit
SDC gives them the delay of a flop output instead of half the cycle.

The move of the row post-processing from ``sn_head_dot`` into its own module
``sn_head_post`` changed no logic. A Yosys equivalence run (``equiv_make``,
``equiv_simple`` and ``equiv_induct`` after flattening, with the RAMs as
matched black boxes) proved all 2,132 compared signals of ``sn_head_dot``
before and after the move equal at the product parameters. The run is not part
of ``make formal``.

The sizes below are the flow's synthesis statistics at the layout sizes, on
the release 1.0 RTL.

===========  ============================================================  ======  =====  ======
Unit         Layout parameters                                             Cells   Flops  Macros
===========  ============================================================  ======  =====  ======
csr          None                                                          2,342   370    0
cmd          None                                                          15,570  2,297  0
dma          ``BUILT_WORDS 2``                                             30,795  5,261  0
wld          ``BUILT_SLOTS 2 BUILT_BANKS 1 TBL_DEPTH 8``                   19,055  2,705  2
tmx          ``BUILT_ROWS 1``                                              24,621  3,705  4
att          ``BUILT_HEADS 1 BUILT_LANES 4``                               27,438  2,041  2
ffn          ``COPIES 1 LOW_LANES 0``                                      17,444  2,488  1
head         ``H_CAP 2 DOT_MACS 4 EMB_LANES 1 SAMPLER 0 DOT_POST 0``       15,972  2,566  2
             ``SCALE_DEPTH 8``
head_sample  None                                                          27,519  3,265  1
head_post    None                                                          10,973  522    0
rope         ``BUILT_LANES 2``                                             20,403  2,581  2
rnd          ``BUILT_LANES 1 ALPHA_DEPTH 32 DIVIDER 0 QUANT 0``            15,657  1,864  0
rnd_vdiv     ``BUILT_LANES 1``                                             13,250  1,708  0
rnd_quant    ``BUILT_LANES 2``                                             15,946  2,903  0
nrm          ``BUILT_LANES 2 DIVIDE_LANES 1 SCALE 0 DIV_DEPTH 1``          16,516  2,449  1
             ``TAG_DEPTH 2 CTX_DEPTH 1 OUT_DEPTH 1``
nrm_scale    None                                                          14,187  718    0
spm          ``C_CAP 16 KV_LANES 32 VEC_LANES 1 SLICE_BANKS 1 KV_BANK 0``  23,107  3,675  7
             ``AMAX_SLOTS 16``
spm_kv       ``C_CAP 16 LINE_LANES 32``                                    20,895  2,051  9
===========  ============================================================  ======  =====  ======

In ``sn_dma`` the parameter keeps two of the four 32-bit words of the R
register, the realigner and the write buffer. ``sn_wld`` fills two of the
eight word slots of each panel line in one of its four line banks (tile rows 0,
4, ... 60), so the other banks' RAMs and tile rows fold away, and its table
landing queue holds 8 beats instead of 16, so table reads go out one chunk at a
time. ``sn_tmx`` builds one of its 64 tile rows, a dot row of 32 columns with
its whole adder tree and one accumulator row, with the accumulator RAM word
padded past the 4,096-bit line so that the accumulators stay on macros. Its
shared part alone is about 18,700 cells, and two rows came to 30,165.

``sn_ffn`` keeps lane 4 alone on one SIGMOID copy. Lane 4 reads the table in
stage 3 and forms its weight straight from the macro output, with both
multipliers, every rounding and saturation and all its queues. The stage 2 read
of lane 0 (macro to ``entry_q4``) is a shorter path from the same macro output
and is not laid out, and lanes 0 and 4 together came to 28,964 cells.
``sn_head`` keeps 4 of the 16 MACs of a beat, so one first-level adder still
adds four different products, and a scale queue of 8 beats, one request chunk.
With 8 MACs it came to 20,055 cells. ``sn_rope`` keeps lanes 0 and 1 of the
eight lanes of a beat, each with its table read, both products, the add or
subtract and the round and clamp, and its cos and sin macros are still written
eight entries wide.

``sn_rnd`` keeps one scale lane and 32 of its 84 alpha entries. Entries past
them ignore writes and read as zero, and the whole read address is still
compared, so its adder keeps every bit. ``rnd_quant`` keeps lanes 0 and 1, so
one compare of the head maximum's first level stays. ``sn_nrm`` scans lanes 0
and 1, so its sum of squares keeps a real adder and the scan maximum a real
compare, but divides in lane 0 only, and its queues hold one entry (two read
tags). Two dividing lanes with the product queues came to 28,068 cells.
``sn_spm`` keeps 16 rows, one of the eight vector lanes, 32 of the 128 codes of
a K/V line, one of the four banks of a code slice and the maxima of 16 of the 64
code slots (a block has at most as many rows as the context). ``sn_att`` keeps
one head with 4 of its 32 lanes, the fewest with which each of the eight
first-level adders of the score sum still adds four different products (lane 5
takes the product of lane 1). Two heads of two lanes came to 29,846 cells, and
one head of nine lanes, the fewest that keep eight different second-level sums,
to 54,635 cells.

Layout results
~~~~~~~~~~~~~~

Slack is in ps after detailed route at the 2,220 ps clock, and DRC counts the
router's violations. Every piece of the table passes, with every net routed and
a tap in every row. The csr, cmd and dma runs were made on earlier commits
whose RTL of those units is the same as in release 1.0, and the others on the
release 1.0 RTL of the unit. Peak memory is the largest resident size of the
run (``/usr/bin/time``), and the runs used three route threads but head_post,
which used two. Each run shared the machine with other checks, and the last
eight ran two or three at a time. head_sample and att run at a core utilization
of 20%, because their exponent table is a 2,048 by 39 macro, 166.6 um tall,
which does not fit the 133 um core that 40% gives.

===========  ============================================  ======  ========  =======  ========  =======  ===  ============  ============
Unit         Size laid out                                 Cells   WC setup  WC hold  BC setup  BC hold  DRC  Wall time     Peak memory
===========  ============================================  ======  ========  =======  ========  =======  ===  ============  ============
csr          Cut build                                     2,462   +123.2    +22.5    +296.5    +17.5    0    Not recorded  Not recorded
cmd          Cut build                                     16,107  +214.0    +27.5    +687.9    +40.0    0    Not recorded  Not recorded
dma          2 of 4 data words                             31,791  +265.4    +56.9    +560.7    +42.1    0    2 h 25 min    11 GB
nrm_scale    RMS scale of nrm                              14,043  +399.4    +39.0    +959.4    +23.4    0    28 min        Not recorded
rnd_vdiv     Divider of rnd, 1 of 8 lanes                  13,171  +241.3    +24.0    +709.5    +25.5    0    33 min        Not recorded
att          1 of 4 heads, 4 of 32 lanes                   30,914  +115.7    +58.8    +442.9    +6.5     0    1 h 23 min    13.6 GB
head_sample  Sampler of head                               27,598  +69.6     +25.5    +652.0    +40.6    0    1 h 50 min    12.8 GB
spm_kv       K/V bank of spm, C 16, 32 of 128 codes        23,764  +51.1     +102.3   +444.9    +31.4    0    2 h 14 min    8.9 GB
wld          2 of 8 slots, 1 of 4 banks                    23,022  +191.7    +62.0    +621.0    +16.8    0    1 h 43 min    9.0 GB
rope         2 of 8 lanes                                  22,189  +216.3    +63.3    +653.3    +14.2    0    1 h 14 min    8.7 GB
spm          C 16, 1 of 8 vector lanes, no K/V bank        27,674  +109.9    +63.3    +608.9    +21.4    0    1 h 8 min     11.7 GB
ffn          Lane 4 of 8                                   17,261  +155.3    +12.3    +636.9    +16.9    0    40 min        7.0 GB
nrm          Scan lanes 0 and 1, divide lane 0             17,420  +473.9    +45.8    +850.8    +8.8     0    26 min        7.1 GB
head         4 of 16 MACs, no sampler, no post-processing  18,690  +79.6     +61.0    +644.0    +2.3     0    33 min        8.0 GB
head_post    Row post-processing of head                   10,629  +700.9    +45.4    +932.8    +15.7    0    16 min        3.6 GB
rnd          1 of 8 scale lanes, 32 alpha entries          15,464  +235.9    +31.9    +684.2    +20.0    0    20 min        5.3 GB
rnd_quant    Quantize stage of rnd, 2 of 8 lanes           15,506  +146.4    +28.1    +618.3    +25.1    0    19 min        6.3 GB
tmx          1 of 64 tile rows                             27,101  +134.2    +49.8    +626.2    +13.7    0    37 min        9.6 GB
===========  ============================================  ======  ========  =======  ========  =======  ===  ============  ============

Later layouts are in the table below. csr and cmd ran on the two-session
RTL, and their cmd row is not that of the batched RTL. tmx and wld ran on the
two-session RTL: wld's batched RTL differs from it only in a constant source
tag, while tmx has since gained the two-range tags of batched blocks, which
have no layout. spm ran on the batched RTL of this tree.

=====  ==========================  ======  ========  =======  ========  =======  ===  ============  ============
Unit   Size laid out               Cells   WC setup  WC hold  BC setup  BC hold  DRC  Wall time     Peak memory
=====  ==========================  ======  ========  =======  ========  =======  ===  ============  ============
csr    Cut build                   3,353   +95.9     +23.8    +284.6    +22.2    0    13 min        1.9 GB
cmd    Cut build                   28,340  +158.4    +31.8    +631.5    +43.8    0    See below     9.8 GB
tmx    1 of 64 tile rows           29,083  +86.8     +99.7    +596.0    +20.2    0    1 h 33 min    11.3 GB
wld    2 of 8 slots, 1 of 4 banks  23,066  +217.0    +68.2    +661.8    +16.0    0    1 h 11 min    9.3 GB
spm    C 16, 1 of 8 vector lanes   32,010  +70.7     +70.3    +548.3    +21.2    0    1 h 47 min    12.6 GB
=====  ==========================  ======  ========  =======  ========  =======  ===  ============  ============

csr ran on two route threads, tmx and wld on four and spm on three. tmx ran
alone, and wld and spm ran side by side with each other and with simulation
builds. The first cmd run, at 26,852 cells after
synthesis (16,107 after routing in release 1.0), reached the second iteration
of detailed route at 40% after 2 hours 4 minutes, with 5,118 violations left,
and was then killed for memory at a peak of 9.5 GB while the full synthesis ran
beside it. The second run took up the first one's global route and ran
detailed route alone in 35 minutes on five threads. ``make pnr-ports`` and
``make pnr-xcheck`` of tmx passed on its laid-out RTL. dma has no layout on
its two-session or batched RTL, and its row above is that of release 1.0, as
are the rows of head, att and rope, whose RTL also changed for batched jobs.

The att time runs from global route and the head_sample time from clock tree
synthesis, where a stopped run was resumed, and spm_kv ran on four cores. Cells
count the standard cells after routing, with the hold buffers that repair
added.

rope and spm are repaired with a hold margin of 30 ps (``HOLD_SLACK_MARGIN``
in ``syn/pnr/config.mk``). The fakeram libraries give the same 50 ps hold time
at BC as at WC, and without the margin the first rope run met every check but
BC hold, where 120 paths from the cos and sin collect flops into the table
macros ended at -14.6 ps. In spm the clock reaches the flops 275 ps (BC) to
372 ps (WC) after the clock port, so after clock tree synthesis about 1,230
paths from input ports, whose SDC delay is taken from the port clock, failed
hold by up to 232 ps. The first spm run, with the margin in clock tree
synthesis as well, stopped there when repair reached its cap of new buffers
(20% of the instances). The second run repairs without a margin in clock tree
synthesis and with 30 ps from global route on, with a cap of 40%
(``syn/pnr/repair_cts.tcl`` and ``syn/pnr/repair.tcl``). Clock tree synthesis
then added 4,679 hold buffers and global route two. The SDC and the check are
the same for every unit.

tmx passed on its third run. The two earlier runs, at three tile rows and at
one, were killed for memory in detailed route (at 14.4 GB and 8.7 GB) while
other large jobs filled the machine, and the third, at one tile row, ran beside
one smaller layout and a netlist build. The att check lists two paths from
``rst_n`` to ``op.ready`` and to ``vdiv.rsp_ready``, which hold those readies
low in reset, and they meet the budget of the unit SDC by 190.7 ps or more.
``make pnr-ports`` leaves ``rst_n`` out, so it does not list them.

Netlist checks
--------------

Port paths
~~~~~~~~~~

``make pnr-ports`` (``UNIT=name`` for one unit) looks for combinational paths
from an input port to an output port of a unit, which the unit SDC gives no
time. It synthesizes the unit with the stock synth step and reports in OpenSTA,
with the WC and fakeram libraries and the unit SDC, the worst path from every
input but ``clk`` and ``rst_n`` to each output (``syn/pnr/ports.tcl``). It
fails on a pair that ``syn/pnr/port_paths.txt`` does not list, on a listed
budget that is not the SDC's, on negative slack, and on a unit that the synth
step cannot read. At the layout sizes only ``sn_csr`` has pairs, because it
answers APB without wait states, so ``prdata`` and ``pslverr`` are decoded from
the access in the same cycle, and STATUS.BUSY reads ``ring.busy`` of
``sn_cmd``. These pairs are listed with the time left between the APB and unit
budgets (888 ps and 444 ps). Every other unit boundary is registered. On the
release 1.0 RTL the check passed for every unit of the table below, with no
pair, each at its present size. On the two-session RTL it passed for csr with
14 pairs, among them ``ring1.busy`` to ``prdata`` and ``pslverr`` at the 444 ps
budget, and for cmd and spm with no pair. dma, wld and tmx were not checked
again.

Netlist X check
~~~~~~~~~~~~~~~

``make pnr-xcheck XCHECK_UNIT=name`` simulates the unit's synthesized netlist
from X in Icarus with the ASAP7 cell models (``syn/pnr/xcheck.py``), holds
reset for 8 cycles and then checks for 32 cycles that every control output (a
name ending in valid, ready, last, err, done, flush and the like) is known. The
RTL gates flags from queues or registers without reset with their valid, so
that no unknown value leaves a unit. The runs on the release 1.0 RTL used the
unit's own synth step on 2 cores, and the times include synthesis except for
head_post, whose synthesis was already there. csr, cmd, dma, rnd_vdiv and
nrm_scale passed on earlier commits and were not run again on the release 1.0
RTL.

===========  ======  ===============  =====  ======
Unit         Cells   Outputs checked  Time   Result
===========  ======  ===============  =====  ======
spm          23,107  25               --     Pass
spm_kv       20,895  1                155 s  Pass
head_sample  27,519  1                174 s  Pass
nrm          16,516  9                61 s   Pass
ffn          17,444  4                50 s   Pass
rnd          15,657  12               49 s   Pass
rnd_quant    15,946  4                39 s   Pass
head         15,972  8                43 s   Pass
head_post    10,973  1                8 s    Pass
wld          19,055  7                --     Pass
tmx          24,621  6                --     Pass
att          27,438  8                216 s  Pass
rope         20,403  2                --     Pass
===========  ======  ===============  =====  ======

Every run peaked at 0.4 GB or less. The spm, wld, tmx and rope runs ran beside
the layouts, and their times were not recorded. The table gives the release 1.0
runs. On the two-session RTL the check passed for csr (3,149 cells, 7 control
outputs, ``ring1.enable`` and ``ring1.abort`` among them), cmd (26,852 cells, 23
outputs, the busy, complete and ring error flags of both rings among them) and
spm (27,284 cells, 25 outputs). dma, wld and tmx were not checked again.

Synthesized units in the top-level test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-test`` runs ``gate_ref_p8`` of ``dv/gate/gate_tests.txt`` with one
unit's synthesized netlist in place of its RTL and the rest of the cut build in
RTL, one unit at a time (``GATE_UNIT``, csr, cmd, dma and wld by default),
outside CI. The test runs the reference shape on the cut build with a prompt of
8 tokens, 2 generated tokens, the K/V cache on and ``+bp_pct=20``, and is
compared with the model like every top-level test. A passing run reports a job of
67,859 cycles (67,963 in all), as on the RTL cut build. A build failure, a mismatch or the time-out
(``GATE_TIMEOUT``, 7,200 s by default) fails the unit.

The netlist comes from the stock synth step with ``SN_SIZE=cut``, so it is the
unit exactly as the cut build instantiates it. ``dv/gate/wrap.py`` wraps it in
a module with the unit's name, parameters and interface ports, and stops
elaboration if ``sn_top`` passes a parameter value other than the one the
netlist was synthesized with (a parameter the flow did not set, such as a
layout-only size, is left out). The ASAP7 RVT combinational cells and the
project's fakeram models run as they are. Verilator 5.052 turns the platform's
sequential UDP flops into clocked blocks with blocking assignments in no fixed
order, where a flop can read the value another has just taken, so ``wrap.py``
compiles the flop models of ``dv/gate/cells`` in their place and a cell with no
model stops the build. Every netlist run so far uses DFFHQx4 as its only flop
and has no latch. The unit's own bound checkers are left out and every other
checker stays in. ``--trace`` prints every port of the unit once a cycle, and
``--rtl`` puts the unit's RTL in the same wrapper for a reference run. With the
AO21 that drives the flop of ``ring.tail`` bit 0 changed by hand to an OA21 in
a copy of the csr netlist, the test failed with no interrupt and a wrong status
block.

The netlists of att and tmx keep the modules listed under ``SN_GATE_KEEP`` in
``syn/pnr/config.mk`` (the att head, weight buffer and divide-by-127 lane, and
the tmx dot array and accumulators). slang gives every instance a module of its
own, so the synth hook ``dv/gate/keep.tcl`` first merges copies that are
identical apart from Yosys's numbered names (``dv/gate/dedup.py``). For att,
Verilator then builds each kept module once as a hierarchical block in its own
process. Nothing is optimized across a kept boundary, so the att netlist counts
687,126 cells over all its instances against 615,078 flat. tmx keeps its
modules for synthesis only, which then peaks at 5.1 GB where a flat synthesis
was killed at 5.9 GB. Neither module is repeated, so its netlist is built in
one Verilator run (``GATE_ONE_RUN`` in ``syn/pnr.mk``), which peaks at 7.2 GB.
As hierarchical blocks, the dot array's own run was killed for memory at 3.8 GB
while the first run still held 3.4 GB.

The csr, spm, att and tmx netlists were synthesized from the release 1.0 RTL of
the unit, the spm netlist with ``sn_spm_arb`` inside it. The cmd, dma, nrm,
rope, rnd, wld and ffn netlists come from earlier commits whose RTL of that
unit is the same as in release 1.0, except that ``sn_wld``, ``sn_ffn``,
``sn_nrm`` and ``sn_rnd`` have since gained layout-only parameters whose
defaults leave their logic as it was. Times are wall times on a loaded machine.
Synthesis is the stock synth step with 2 cores, and the build, compiled at
``-O0`` (``GATE_VFLAGS``), is Verilator's own time for the whole top, most of
it in Verilator's own conversion above about 100,000 cells. Cells are standard
cells, with macros in parentheses, and the att build time is an upper figure
because two of its block builds ran twice at once under ``make -j 2``. head has
no result on the release 1.0 RTL (Limits of the checks, Netlist checks per
unit).

====  ============  ============  =======  ============  ========  ======
Unit  Cells         Synthesis     Build    Peak memory   Test run  Result
====  ============  ============  =======  ============  ========  ======
csr   2,342         37 s          104 s    0.5 GB        30 s      Pass
cmd   15,502        85 s          99 s     0.5 GB        31 s      Pass
dma   50,345        135 s         182 s    1.0 GB        56 s      Pass
nrm   87,562 (1)    623 s         347 s    1.8 GB        61 s      Pass
rope  63,953 (2)    437 s         190 s    1.4 GB        53 s      Pass
rnd   166,661       913 s         1,155 s  3.3 GB        54 s      Pass
spm   154,975 (46)  931 s         2,165 s  2.9 GB        147 s     Pass
wld   46,794 (8)    Not recorded  192 s    Not recorded  46 s      Pass
ffn   96,789 (4)    Not recorded  440 s    Not recorded  70 s      Pass
att   687,126 (5)   1,321 s       2,206 s  3.0 GB        775 s     Pass
tmx   350,064 (20)  1,475 s       1,726 s  7.2 GB        60 s      Pass
====  ============  ============  =======  ============  ========  ======

The table gives the release 1.0 runs. On the two-session RTL the cmd netlist
(26,852 cells) passed in 212 s in all, with a build of 175 s, a peak of 0.7 GB
and a test run of 36 s, and reported the same job of 67,859 cycles. The test
has jobs on ring 0 alone, so the second ring of the netlist only idles.
The spm netlist (165,491 cells and 46 macros, with ``sn_spm_save`` inside it)
passed in 1,566 s in all, with a build of 1,219 s, a peak of 3.1 GB and a test
run of 346 s, and reported the same job.

Limits of the checks
--------------------

Each subsection gives a limit of the checks above and what covers it instead.

Clock after layout
~~~~~~~~~~~~~~~~~~

The 450 MHz figure of the whole engine held after synthesis of the release 1.0
RTL, with +192.3 ps at the WC corner (Synthesis). After layout every unit is
timed, but each alone at its layout size with half the cycle at its interface
ports, or the delay of a flop output where a split block's input comes straight
from a flop. No layout of the whole engine was run, so paths across unit
boundaries and the clock tree of the whole engine are timed only after
synthesis.

Place and route
~~~~~~~~~~~~~~~

``make pnr`` passed for all 18 pieces of the unit list on the release 1.0 RTL.
The six blocks laid out apart from their parents and the reduced sizes leave
paths that no layout holds (Layout sizes). A layout of about 20,000 to 28,000
cells peaks at 7 to 12 GB with three route threads, so two run side by side
only when nothing else large runs.

Layout sizes
~~~~~~~~~~~~

The layout builds are not the product in every path (Unit layout, Reduced
sizes). Where lanes meet in a tree, the stages stay but the nodes fed only by
removed lanes fold away: the sum of squares and maxima of ``sn_nrm`` (its H
maximum keeps no compare), the head maximum of ``sn_rnd_quant`` past its first
level and the second adder level of the head dot with 4 of its 16 MACs. The
second adder level of the ``sn_att`` score sum folds into a shift, because its
eight inputs are equal. The wide selects shrink with the lanes or entries,
namely the 64:1 drain mux of ``sn_tmx``, the 16:1 select in front of the
divider numerator of ``sn_att``, the word shift of the ``sn_dma`` realigner,
the 84:1 alpha read of ``sn_rnd`` (32:1) and the queue reads of ``sn_nrm``,
which fold away at one entry. The ffn layout has no stage 2 table read. In the
nrm layout the root takes the unscaled row sum, so it keeps its stages and
widths but not its data, and in the head layout the logit register takes the
row dot. The six blocks laid out apart from their parents leave no layout that
holds a whole path across such a cut.

No make target simulates a layout parameter below its product value, and the
bound checkers are written for the product sizes (``sn_wld_tbl_chk`` takes the
table queue as 16 beats deep), so they would not hold at every layout size. By
hand, the ffn unit testbench, which takes ``COPIES`` and ``LOW_LANES`` as
parameters and expects zero on the lanes left out, passed at the layout size,
and a copy of the nrm unit testbench passed with the layout queue depths and
all eight lanes. The flag that selects the built maxima in the ``AMAX_SLOTS``
branch of ``sn_spm_code`` has no reset, like the RAM data it qualifies, and so
has the flag that selects the built alpha entries of ``sn_rnd_scale``.

Cut build not synthesized again
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cut build has not been synthesized since the RAM wrapper started to map
each array by its size in the full build, so its per-unit cells, flops and
slack are not recorded on this tree. The layouts and gate tests use the cut
parameters through the unit flow instead.

Netlist checks per unit
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-ports`` and ``make pnr-xcheck`` see each unit alone, so a path or an
unknown value that crosses two units is not seen, and ``make gate-test``
reaches only the paths of ``gate_ref_p8``. head has no gate-test result on the
release 1.0 RTL, because its last run used RTL that differs in the reset of the
best token index. The wrapper's shadow mode, which compares the netlist's
outputs with the RTL's, misses a flop ordering fault and skips an output that
never agreed at the start, so ``--trace`` with ``--rtl`` is used instead. The
stamp does not cover a new release of the flow, its tools or the platform, or a
flow variable that the config does not set, so after such a change the unit's
folders under ``build/pnr`` must be removed by hand.

RMSNorm at D other than 128
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule ``u = R(8 ΣX², H) + 4295`` is settled in the interface specification
and built in the model and in ``sn_nrm`` (the design review, rows 10 and 12).
It is this block's reading of the contract, which the model owners have not
confirmed, and the ``norm_`` tests check the engine against that reading, not
the reading against the contract.

Acceptance at the maximum shape
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every logits row streams the whole 4 MiB embedding at 16 bytes a cycle, about
262,000 cycles, so the maximum-shape jobs of ``make accept`` are cut short.
Greedy generation and cached decode slide only once, the sampled jobs run
three steps from an 8-token prompt, and scoring at C = 256 runs one window of
256 rows (``acc_max_score_c256``, 98 minutes).

Abort proof windows
~~~~~~~~~~~~~~~~~~~

The abort proofs are bounded and small (Formal), and inside the job loop they
take only aborts in the windows of the ``abort_loop`` tasks. Aborts after
those windows or in the other steps of the loop (table load, embeds, norms,
token reads and writes), other shapes and other memory latencies rest on
``sn_cmd_abort_chk`` in simulation for the 2,000-cycle figure.

The loop proofs rest on the Yosys simulation of their start being
conservative. On small designs ``sim`` gave x wherever an x input could change
the result for ``$add``, ``$sub``, ``$shl``, ``$mux``, ``$bmux``, ``$demux``,
``$eq``, ``$ne``, ``$ge`` and ``$reduce_or``, and the other cell kinds
(``$pmux``, ``$bwmux``, the other compares, reductions and logic cells) were
not tested on their own. The first token is odd there, and
``make formal-start`` covers every other token but EOS for the fill, the only
phase after a token. The logits cover from reset took 798 s on a heavily
loaded machine, close to the 900 s limit.

``SETTLE`` is a local parameter of ``sn_cmd_ring`` and is not derived from
anything. A drain without it still passes every abort task, because no real
client requests after the flush cycle (``abort_quiet``). With harness clients
that may request up to K cycles after the flush, the ring passed the ``spill``
task for K of 1 to 3 and failed on ``a_abort_status_last`` for K = 4, where
the late write loses the ``sn_dma_wr`` arbiter to the status write. The settle
time therefore covers requests up to three cycles after the flush. Whether a
job that ends without a fault needs it was not examined.

Requests without a test
~~~~~~~~~~~~~~~~~~~~~~~

A counter read in mid-count has no test, because ``+cycle_check`` keeps the
expected count only for ``CNT_CYCLES`` and compares it only at the end.
``RACE`` checks only the bit of the job it races, so the other bit is never
cleared on the completion edge. No test writes ``IRQ_ENABLE`` on the
completion edge or ``ABORT`` between the take of a slot and its descriptor
request. The model cannot give a job whose outputs overlap its inputs, and the
testbench cannot write memory during a run, so a descriptor changed in mid-job
or a token read back is not shown. Two jobs of one ring never share a K/V
buffer.
``meet_abort_at_end`` enables ``DONE`` rather than ``ERROR``, so the ``irq``
rule of the abort check does not apply to it, and ``meet_chain`` runs without
the checks that need ``results.txt``. Within one ring no test runs a job whose
buffers overlap another's, since the model's memory refuses overlapping
regions, and across the rings only the first jobs share buffers
(``rings_overlap_``).

Counter checks
~~~~~~~~~~~~~~

The high words of the counters are only read at zero, since no test comes near
2^32 cycles or bytes. ``CNT_BITLINEAR`` and the ``CNT_BUSY`` of an aborted job
are only checked against ranges. The 80 sweeps of ``abort_flush``,
``abort_fetch`` and ``abort_att_spill`` and the two ``meet_abort`` tests do
not check ``BUSY`` and the counters to the cycle. A failed status write on a
job that otherwise ends OK is tested only on job 0 of two, never on the last
job of a ring or on a faulting job with the counters checked. In one ring,
only a BAD_DESCRIPTOR job among the failed jobs has its ``CNT_BUSY`` checked
(``counter_bad_descriptor``, which adds nothing), and the model gives no
``CNT_BUSY`` bound for a job ending with BAD_TOKEN, BAD_TRIT or a bus error.
With two rings such a job is held to at most the invocations it started (Two
sessions). ``score_p65535`` reaches neither the last window nor a row index
above 7, because scoring all 65,534 rows would take millions of cycles.

With two rings the interface specification fixes ``CNT_BUSY`` of every job
that ends OK or with BAD_DESCRIPTOR, and the byte counters as 16 bytes per
beat taken at the ports, which the testbench compares with its memory. It
leaves the following open, so the two-ring tests check them only as stated:

- ``CNT_BITLINEAR``, which lies between ``CNT_BUSY`` and ``CNT_CYCLES`` (range)
- ``CNT_BUSY`` of a job that ends ABORTED or with a fault, at most the
  invocations it started (range)
- ``CNT_BUSY`` of a job whose tokens, K/V records or saved rows the other ring
  may change, since different data can end it on EOS at any step (range)
- the bytes a two-ring job reads and writes, because table reloads, saves and
  restores depend on where the switches fall (counters against the beats
  taken, with a maximum only in the ring 1 register cases)

``CNT_CYCLES``, which the Counters section fixes for each ring, is not checked
with two rings, because the testbench's cycle model follows ring 0 alone.

Spill proof and ``sn_cmd``
~~~~~~~~~~~~~~~~~~~~~~~~~~

Which operations write the F store and the K/V bank was read from ``sn_ffn``,
``sn_nrm`` and ``sn_rnd``, not proved, and the sequencer proof assumes that
the flush of a fault empties every unit before the fault clears. Overlap
between two K/V blocks needs runs of more than 64 rows and rests on the
induction alone, with no planted bug that gives a trace there.

CI runs the coverage builds only
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CI does not run a plain ``make test``, so the plain builds have not run the
whole top-level list on this tree. The first 50 tests of the list ran the same
cycles with the same verdicts in the plain and coverage builds, on an earlier
commit of the testbench. ``make coverage-report`` was not compared with a full
``make coverage`` run on this tree, although both merge the data of the same
build commands and seeds.

Mutant run time
~~~~~~~~~~~~~~~

A mutant in ``sn_cmd`` or a top-level row recompiles nearly every object, so
those rows take the longest. The eqy proof of row 28 runs about 2,200 yosys
jobs within its 900 s beside the compile jobs of the row, and a heavily loaded
machine can run it out of time, which fails ``make mutants``.

Table load time
~~~~~~~~~~~~~~~

The tables of a job load one entry per cycle through a 16-beat queue (the
microarchitecture document, Table loader). This takes about 28,000 cycles per
job at 150 cycles of read latency and is part of every cycle count above.

K/V record checks
~~~~~~~~~~~~~~~~~

The expected K/V lines follow the spill rules of this engine. The interface
specification fixes reuse, the write-once rule and what a BAD_TOKEN or
BAD_TRIT job may leave, but not which rows a step spills, so an engine that
met it with other spills would fail these checks. An engine that dropped every
queued spill at BAD_TRIT would still pass. The write-once rule is kept by
address and would misfire if two jobs shared a K/V buffer, so the lines of the
buffer that ``rings_overlap_kv`` and ``rings_overlap_all`` share are not
checked at all.
The padding after the maxima is never checked. No test checks that a K/V write
never overlaps a read still in flight, because the specification gives no rule
for it.

Model rules stricter than the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beyond the K/V spill rules above, the model fixes two outcomes that the
interface specification leaves open. After a BAD_TOKEN in scoring window 2 or
later, it counts every row of the earlier windows in SCORED, where the Faults
section lets a write still queued at the fault be dropped.
``score_bad_token_write_bp`` runs that case with slow write responses, and this
engine keeps the exact count. Among several trit code 3 rows the model reports
the first in fetch order (k, v, q, o, gate, up, down), and it reports BAD_TOKEN
before BAD_TRIT, where the specification says only "first detected". Every
test plants a single fault, so the second rule decides no result today.
``tb_axi_chk`` accepts write data in the same cycle as an ``awvalid`` that has
not yet been accepted, so it does not check the rule of AXI4 behaviour in the
interface specification that the first W beat of a burst comes in a cycle
after its AW handshake.

Spill and F store at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``kv_spill_ffn`` tests catch a missing or much shortened wait for the
spill, not one a few cycles short, which rests on the sequencer proof and on
``a_f_store_outside_spill``. The ports cannot tell the FFN phase waiting from
other pauses. A decode spill below D = 512 fits in the write bursts that
``sn_dma`` collects, so the cut build never holds one open.

ABORT that meets the end of a job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No test fixes which outcome the engine gives in the window that the interface
specification leaves free (``abort_after_job_end`` accepts either).
``--abort-after`` places the ``ABORT`` by a cycle count from the doorbell, so
a change in the timing of the job can move it out of the window without
failing the test. The outcome of each run is in its log.

Cycle model of ring 0
~~~~~~~~~~~~~~~~~~~~~

``+cycle_check`` and ``+counter_check`` keep their copy of the registers for
ring 0 alone, and once ring 1 is in use the abort check of the testbench counts
only ring 0's reads and drops its ``irq`` rule. The two-ring tests use
``+busy_check`` instead, so ``STATUS1``, ``RING1_HEAD``, ``CNT_CYCLES`` and
``irq`` are not checked to the cycle while both rings run. The ``csr`` unit
test checks the register rules of both rings against its reference model.

Both rings completing in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Completions of both rings on the same edge, where both heads advance and the
log takes ring 0's error, are reached only in the ``csr`` unit test. No
top-level case can reach them, because the engine issues a ring's status
write only once the other ring's status write has had its response, six
cycles or more before, while an error response delays a completion by only
two cycles more than OKAY (``+log_writes`` runs of two zero descriptors at
every doorbell spacing up to 7 cycles, and of a zero descriptor timed against
the status write of a real job).

ABORT of both rings
~~~~~~~~~~~~~~~~~~~

Each ring has its own ``CTRL``, so an ``ABORT`` of both rings is two
back-to-back APB writes, as in ``pair_abort_both``, and the two abort pulses
never come in one cycle. While the other ring is busy, ``sn_cmd_abort_chk``
checks that the aborted ring completes in time with its status write but not
that the bus is empty, because the other session's traffic shares it.

Turn check
~~~~~~~~~~

With a model that both rings run, the turn check sees a session go on past
its boundary only at the next burst to that session's own buffers, because it
cannot place the weight and table reads. A job counts as waiting only once 200
cycles have passed since the last beat of its descriptor read, so the ports
check nothing for a job that becomes ready closer to a boundary, where the
interface specification leaves the choice free. With shared buffers a burst
that touches buffers of both rings belongs to neither session, so a turn of
which no burst can be placed is not seen, and after such a burst the next turn
starts without the check of the one before (Two sessions). The
``rings_overlap_`` and ``rings_tokens_`` tests therefore check fewer
boundaries than the other two-ring tests. ``a_turns_alternate`` checks the
decision at every boundary inside ``sn_cmd``.

Session properties of ``sn_cmd``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``a_turns_alternate``, ``a_switch_ops_only`` with its checks of the operation
kinds, ``a_swap_empty`` and ``a_parked_stable`` in ``sn_cmd_chk`` are
concurrent assertions checked in every simulation that contains ``sn_cmd``.
The ``sched`` tasks prove the turn rules on ``sn_cmd_sched`` alone by
induction, and ``sched_cmd`` checks ``a_parked_stable`` on the whole of
``sn_cmd`` to a depth of 36 only, with a bus that answers in one cycle and
restricted descriptors (Formal, Properties and depths). ``sched_cmd`` ``ops``
proves ``a_switch_ops_only`` and ``a_swap_empty`` on the whole of ``sn_cmd`` by
induction, with the same bus and descriptors, one layer, units that never
fault and a model of the weight path flags, whose match with ``sn_wld`` and
``sn_tmx`` rests on ``sn_wld_chk`` and ``sn_tmx_chk`` in simulation. No bounded
run with free inputs reaches a switch there, so the only planted bug that its
bounded task can show runs the switch at the start of a job, and a drain that
ignores the weight path shows only in ``sched`` ``swap_bmc``, on
``sn_cmd_sched`` alone. The cycle limits of the hand-over and of the parked
abort are proved only for the answer times of their harnesses, and in
simulation the abort rests on the 2,000-cycle check of ``sn_cmd_abort_chk``.

Prefill switch margin
~~~~~~~~~~~~~~~~~~~~~

The prefill switch meets its limit by 144 cycles, and only because the serial
twin spends about 204 ``BUSY`` cycles on ring 1's descriptor that the
interleaved run hides (Performance and acceptance). Counted without that
credit it would miss by about 60 cycles. Most of the excess is in the restore,
which waits for each 64-row block to finish before it reads the next, so the
read stream pays one memory latency per block. Reading the next block ahead
would recover about 450 cycles, and has not been done.

Faults across a reset under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fault in ``errors.txt`` with a count answers only that many bursts over the
whole run, and the reset of ``+reset_at`` does not restore it, so the program
run after the reset meets no fault and fails its expected status. The byte
limits ``+max_rd_bytes`` and ``+max_wr_bytes`` also count both runs. No test
in the list combines ``+reset_at`` with either, except that the
``reset_rd_err_*`` tests rely on their one error not coming back. A line
that resets after such a fault needs an error file of its own
(``+err_file``) that answers the fault again after the reset, and limits that
cover both runs.

Sign-off runs not repeated
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make accept``, ``make synth``, ``make gate-test`` for cmd and spm, and
``make pnr-ports`` and ``make pnr-xcheck`` for csr, cmd and spm ran on this
tree. ``make pnr`` ran again for csr and cmd only (Layout results), so the layouts
of dma, spm, wld and tmx, the port and X checks of dma, wld and tmx, the
gate tests of the other units and the equivalence runs are those of the release
1.0 RTL. Soak seeds 1, 2, 3, 11, 12 and 13 were not run again on the
two-session RTL.

