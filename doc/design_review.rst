Design review
=============

The design, as planned before RTL work, was reviewed against the requirements
and the INT-C16 integer contract v1.1 alone. Each finding below is a failing
case the review could show, with the fix taken and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - Cached prefill with P = 5 at the reference shape while the slave holds
       AWREADY low for about 3,000 cycles. The layer's spill records are still
       in the K/V bank when the FFN phase writes F values over the same
       arrays, so DRAM receives F bits and the next cached decode differs from
       recompute.
     - high
     - A spill counts as done for ordering once its last record has left the
       bank. No F store write, fill or K/V store of the next layer starts
       before every pending spill is done, and no K/V store writes a row
       whose spill is pending. The formal spill proof (``make formal``,
       ``spill``) and ``sn_spm_chk`` check this ownership.
     - Top-level tests ``kv_aw_stall_p5`` and ``kv_aw_stall_p15`` (cached
       generation with the write channel stalled and B delayed by 300 cycles),
       ``kv_slide_c16`` across the slide, all compared with the model's full
       recompute, and ``make unit UNIT=cmd`` for the operation order. These
       two tests slow every channel. The ``kv_spill_ffn`` tests hold only the
       write channel (``+w_bp_pct``, ``+aw_hold``) and leave reads free.
   * - 2
     - D = 512 with a row of 512 residuals at -524288 gives
       u = 2^48 + 4295 under the contract's literal 2 ΣX² + 4295. A 25-bit
       root returns 2^24, while 24-iteration loops return 2^24 - 1 or 65.
       With w = 4, R(-2^23, 2^24) = 0 but R(-2^23, 2^24 - 1) = -1.
     - medium
     - Superseded by row 10. With the RMS sum scaled to the width, u stays
       below 2^47 at every shape, so the contract's 24-iteration root is exact
       and the 25-bit root is gone.
     - ``make unit UNIT=nrm`` (rows of 512 residuals at -524288 and +524287,
       the largest u) and the top-level tests ``norm_rail_low_h16`` and
       ``norm_rail_high_h16``, against the model.
   * - 3
     - H = 16, a final A8 row of all 127 against an E8 row of all 127 gives a
       head dot of 8,258,048, which the contract's s22 wraps. At V = 8192 a
       top-40 entry with an 8-bit ID stores token 4,100 as 4.
     - high
     - Every width is derived at the maximum shape in ``sn_pkg`` (head dot
       s24, token ID u13, top-40 entry 45 bits and the rest).
     - ``make unit UNIT=head``: the head dot at 512·127², and sampled rows at
       V = 8192 with IDs above 255 in the top-40. The top-level tests
       ``sampled_v1000*`` choose tokens above 255.
   * - 4
     - H = 3. The last 64-row panel of the down matrix would read rows 96 to
       127, past the trits, where a negative embedding byte unpacks as code 3.
       A valid model ends with BAD_TRIT, or with DECERR at the edge of mapped
       memory.
     - high
     - The last panel of a matrix is clipped to the rows that exist. Rows not
       fetched are zero, and only fetched trits are checked for code 3.
     - ``make unit UNIT=mm`` at D = 96, and the top-level tests ``syn_h1``,
       ``syn_h3``, ``image_edge_h1`` and ``image_edge_h3``. The last two place
       the image so its last byte sits at the edge of mapped memory, with
       DECERR just past it.
   * - 5
     - Cut build (C = 32, D = 128). The K/V code arrays hold 65,536 bits but a
       16-row FFN block at F = 336 needs 107,520, so the F store runs past the
       bank.
     - high
     - The FFN block size comes from the bank as built (``ffn_block_rows``:
       64 at full size, 9 in the cut build) and ``sn_spm`` checks its mapping
       at elaboration.
     - Top-level tests ``cut_t16`` and ``cut_t32`` on the cut build.
   * - 6
     - Scoring 40 tokens at C = 16 has a window at ids[23:39], starting at
       byte 46. A 4-byte realigner starts at byte 44, so the engine would run
       on ids[22:38]. Generation hits it whenever P - C is odd.
     - high
     - ``sn_cmd`` reads from the 4-byte boundary below the window and drops
       the extra leading token.
     - Top-level tests ``ref_c16_long``, ``ref_c32_slide``, ``gen_c2_odd``
       and ``score_c16_p40`` (its last window starts at token 23).
   * - 7
     - Prefill at T = 256 and the maximum shape. A paired gate and up panel
       yields 2,048 gate values in 1,024 array cycles, but one SIGMOID macro
       gives one lookup a cycle, so the array is busy only about 66% of
       BitLinear cycles.
     - high
     - ``sn_ffn`` holds four SIGMOID copies, so the gate and up drain runs at
       eight values per cycle.
     - ``make perf``, ``prefill_max_t256``: the array is busy in 95.9% of
       BitLinear cycles at the maximum shape.
   * - 8
     - Cached decode at the maximum shape. A head with one burst of room gets
       1.5 bytes per cycle, so a token takes about 2.7M cycles against a budget
       of 1.35M.
     - medium
     - A full-rate client needs 150 beats of room, and ``sn_head`` has a 4 KiB
       E8 landing buffer.
     - ``make perf``: a cached decode token at the maximum shape takes 1.07
       times its byte time at a window of 9 tokens and 1.09 times at a full
       window of 256.
   * - 9
     - T = 255. The last block has 63 rows, so the accumulator row parity
       wraps from an even row to row 0 and a read and a write-back meet in one
       single-port bank. An update is lost or the array stalls.
     - medium
     - The accumulator read-modify-write completes every cycle at every block
       size, odd ones included.
     - ``make unit UNIT=mm`` with blocks of 1, 3, 31 and 63 rows and an
       assertion that no update is dropped.
   * - 10
     - RMSNorm at D other than 128. The contract writes
       u = 2 ΣX² + 4295, where the 2 is 256/D folded for the reference
       shape. A constant row of X = 4096 with w = 16384 gives an output of
       4096 at D = 128 but 2048 at D = 512, while the RMS of a constant row
       does not depend on D, and u reaches 2^48 + 4295.
     - high
     - Fixed. u = R(256 ΣX², D) + 4295 = R(8 ΣX², H) + 4295 at every D,
       exactly the contract at D = 128, so u < 2^47 and r comes from the
       contract's 24-iteration root. ``sn_nrm`` divides by H with a
       reciprocal multiply and correction once per row. The specification
       (section "Arithmetic") states the rule as this block's reading of the
       contract, which the model owners have not confirmed.
     - ``make unit UNIT=nrm`` and the model tests (``test_norm.py``) with
       constant rows at D = 32, 96, 128, 160 and 512, the tie at H = 16 with
       ΣX² odd and an even and an odd quotient, rows at ±full scale, the zero
       row, the placement rows and the largest output. The top-level tests
       ``norm_const_h1``, ``norm_const_h3``, ``norm_const_h4``,
       ``norm_const_h5``, ``norm_const_h16``, ``norm_round_h5``,
       ``norm_tie_even_h16``, ``norm_tie_odd_h16``, ``norm_largest_out_h16``,
       ``norm_zero_h3`` and ``norm_rail_*`` compare every logit with the model.
   * - 11
     - Two jobs queued and the host asleep on ``irq``. The first descriptor
       read returns DECERR. The first design only logged the error and halted
       the ring, with no interrupt, no head advance and no defined restart, so
       the host never wakes. A failed status write is worse, because a retry
       reruns a job whose tokens are already in memory.
     - high
     - A failed descriptor read writes a status block with the AXI code and
       the slot address, raises ``ERROR`` and advances the head. A failed
       status write records the code in the error log with ``RING_ERR`` set,
       raises ``ERROR`` and advances the head. The ring never halts on its own
       and no job runs twice.
     - ``make unit UNIT=cmd`` and the top-level tests ``ring_desc_decerr``
       and ``ring_status_slverr``. The tests ``axi_slverr_weight`` and
       ``axi_decerr_weight`` cover errors on weight reads.
   * - 12
     - A later review of the RMSNorm rule of row 10. Several readings agree at
       D = 128 (a literal 2, a floor in place of R, 4295 added inside R), so a
       wrong reading fails every logit at the synthetic shapes and no
       reference-shape test can tell them apart.
     - high
     - The rule is kept, because it is the only reading under which the
       contract's 47-bit u and 24-iteration root hold at the maximum shape.
       There is no mode switch for other readings. Two cases fix where R and
       4295 sit: X = (6, 1, 1, 0, ...) at H = 5 gives u = 4356 and r = 66, and
       X = (11, 0, ...) at H = 16 gives u = 4355.
     - ``make unit UNIT=nrm`` directed rows and the top-level tests
       ``norm_round_h5`` and ``norm_tie_even_h16``. Each ``norm_`` case was
       also generated once with the model misreading the rule, and the
       verification document lists the misreadings that change its expected
       memory.

Later architecture changes
--------------------------

Each later change to the microarchitecture was reviewed in the same way,
from the requirements, the microarchitecture and the interface specification
without the RTL. We worked the cases of each row through the documents, cycle
by cycle where they give cycles, and then ran them as top-level tests. Row 13
is the one failing case found. The other rows record a change that held, the
cases tried on it and the tests that keep them. The ``abort_flush`` and
``abort_fetch`` tests sweep the ABORT write one cycle at a time, so that the
flush meets each request or beat in the cycle ``sn_dma`` takes it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 13
     - Greedy job at L=1, H=1, C=8 with 150 cycles of read latency. ABORT
       is written 4 cycles after the B response of the last token write,
       while ``BUSY`` reads 1 and 10 cycles before the status write is
       issued. The specification ends a running job with ABORTED, but the
       job completes with OK, ``GENERATED`` = 2 and ``DONE``. An ABORT one
       cycle earlier gives ABORTED. Every ABORT up to the last ``BUSY``
       cycle gives OK, with ``ENABLE`` cleared and no hang.
     - low
     - Fixed in the specification. The interface specification (Where
       requests meet, ABORT) leaves the order free from the issue of the
       last data write to the issue of the status write, and fixes the
       job's own code once its status write is on AW.
     - ``abort_after_job_end`` (``--abort-meets-end``), which accepts
       ABORTED or OK there and checks the outcome it finds in full
   * - 14
     - None found. The fill waits on ``wr_idle`` through a flop in
       ``sn_cmd_layer``. Cases: the last spill beat taken in cycle t, the
       done in t+1 and the flop loaded in t+1 or t+2, a spill taken while
       the flop still shows idle, cached decode at L = 2 and 5 with write
       responses 300 cycles late.
     - none
     - No fix. ``wr_idle`` is low from t+1 until the report of the last
       response, and the flop's own spill count covers the cycle of the
       take. Each step also ends with a wait for every write response, so
       a fill only reads records answered in an earlier step and a wrong
       flop would not show at the ports.
     - ``kv_aw_stall_p5``, ``kv_aw_stall_p15``,
       ``kv_spill_ffn_decode_h16``, ``make formal`` (``dma``)
   * - 15
     - None found. ``flush`` is kept off the client readies of ``sn_dma``.
       Cases: ABORT swept across the first spill write of a prefill, the
       spill of a cached decode, the first fill read, the start of a logits
       row, the first table read of a job and two norm weight loads. Reset
       at the first spill write and the first fill read.
     - none
     - No fix. The request taken in the flush cycle is dropped on both
       sides. The next job matched the model in every run, and no write
       followed a status block.
     - ``abort_flush_*``, ``reset_kv_*``, ``abort_token_*``,
       ``abort_on_kv_spill``, ``abort_on_kv_fill``
   * - 16
     - None found. Writes are arbitrated on the requests of the previous
       cycle. Cases: a request raised on an idle write path, a request
       taken in the flush cycle, the last token write followed by the
       status write, ABORT swept by hand over both.
     - none
     - No fix. A client holds its request until it is taken or flushed.
       The job loop raises one write client at a time, so two waiting
       clients meet only in the unit test.
     - ``make unit UNIT=dma``, ``abort_flush_*``, ``abort_token_*``
   * - 17
     - None found. One ``epi_beat_t`` on every epilogue link. Cases: paired
       gate and up beats, clipped panels at H = 1 and 3, ``last`` through
       the input FIFO of ``sn_ffn``.
     - none
     - No fix. Each stage carries the beat whole and rewrites only
       ``value``.
     - ``syn_h1``, ``syn_h3``, ``syn_stress``, ``make unit UNIT=mm``
   * - 18
     - None found. ``sn_wld`` takes an operation a cycle after its offer,
       uses job copies a cycle late and sends table requests from
       registers. Cases: the first operation of a job, ``OP_TBL_NORM`` for
       sets 0 and 1 back to back, ABORT swept across a table request.
     - none
     - No fix. Every take comes a cycle after its offer, and the loader
       waits out the first cycle of each load. All jobs of a test share one
       image, so a copy left from the job before could not show.
     - every top-level test, ``abort_flush_table_*``,
       ``abort_flush_norm_load_*``, ``make unit UNIT=mm``
   * - 19
     - None found. Beats enter ``sn_ffn`` through a two-entry FIFO. Cases:
       the array draining a beat every cycle, O and down read-modify-writes
       of X back to back.
     - none
     - No fix. Two entries behind a registered ready keep one beat per
       cycle, and a matmul writes each word of X once.
     - ``make perf`` (``prefill_max_t256``, 95.9%), ``make unit UNIT=ffn``
   * - 20
     - None found. ``sn_nrm`` writes back through two-entry queues and the
       divider derives its first flag. Cases: the A8 pass re-reading an H
       row of four words whose last write is still queued, the divider
       passing from nrm to att, a flush inside a vector.
     - none
     - No fix. The queue and the re-read share the one scratchpad ready,
       so the queue holds at most two writes while the re-read starts at
       word 0. The job loop never gives the divider to both clients.
     - ``syn_h1``, ``norm_*``, ``make unit UNIT=nrm``,
       ``make unit UNIT=rnd``
   * - 21
     - None found. Scratchpad readies come from one flop, with a hold
       register per port. Cases: attention reading the K/V bank beside an
       open spill at 60 to 90% write backpressure, ABORT and reset in that
       attention, the F store of the cut build under write backpressure.
     - none
     - No fix. Nothing new is taken while a request is held, so no client
       read passes a held write. The spill proof covers the spill's reads.
     - ``kv_att_spill_*``, ``abort_att_spill_*``, ``reset_att_spill_*``,
       ``make formal``
       (``spill``), ``make unit UNIT=spm``
   * - 22
     - None found. The K/V store of the next block runs beside a pending
       spill. Cases: a prefill of 100 rows with writes 97% held, so the
       spill of rows 0 to 63 is open for about 29,000 cycles while rows 64
       to 99 are stored, 150 rows at L = 2 with each AW held 400 cycles,
       250 rows at C = 256, and 65 and 129 rows, one past a block.
     - none
     - No fix. Blocks of a layer share no row, and the FFN phase, the fill
       and the next layer still wait for every spill. Every K/V record and
       logit matched the model.
     - ``kv_next_block_spill_*``, ``audit_c256_kv``, ``make formal``
       (``cmd_spill``)
   * - 23
     - None found. The ring waits in ``R_DRAIN`` after a fault in the
       descriptor fetch. Cases: ABORT swept from the doorbell past the
       descriptor AR and across its three beats, the same with AR held and
       gaps in R, SLVERR on the second beat and DECERR with the cycle check.
     - none
     - No fix. The next job ran correctly each time, no abort took more
       than 171 cycles, and ``BUSY`` fell in the cycle the specification
       gives.
     - ``abort_fetch_*``, ``abort_fetch_bp_*``, ``abort_in_fetch``,
       ``ring_desc_*_cycles``
   * - 24
     - None found. ``GENERATED`` and ``SCORED`` follow the write responses.
       Cases: SLVERR on a burst before the last of row 5 with rows 6 and 7
       answered OKAY, a failed token write, bursts dropped at a flush,
       responses 3,000 cycles late, with the cycle check.
     - none
     - No fix. With one write ID the responses come back in issue order,
       and ``wr_idle`` stays low until the last report.
     - ``axi_slverr_score_row5``, ``axi_*_cycles``, ``abort_token_*``,
       ``axi_decerr_token_step4_b_delay``

Three changes cannot be fully seen at the ports. Every fill reads records
that the wait at the end of an earlier step has already seen answered, so the
fill's flop on ``wr_idle`` (row 14) guards no read that a test can check. A
stale job copy in ``sn_wld`` (row 18) would need two jobs with different
images in one case, which ``gen_case.py`` does not build. The arbitration
between two waiting write clients (row 16) is reached only in the ``dma`` unit
test. The ABORT sweep across the last token write and the status write
(``--abort-after`` from 15,762 to 15,796 with ``--abort-meets-end``, row 13's
case) passed at seed 1. ABORT writes up to cycle 15,804 gave ABORTED and later
ones OK, with the token write's AW in cycle 15,797 and the status write's AW
in 15,815. Only row 13's own case is in the list.

Two interleaved sessions
------------------------

The two-session plan was reviewed the same way before any design work on it,
from the requirements and the plan alone. Rows 25 to 28 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 25
     - Two cached-decode sessions of one model. During A's down matrix of
       layer 3 the weight loader prefetches A's layer-4 K panels into both
       panel buffers, then A reaches a boundary and B is switched in. B's
       first panel either finds A's layer-4 weights and runs on them (wrong
       logits, no fault) or waits for a buffer that only A's next turn frees
       (deadlock). Holding the prefetch once a switch is pending does not
       close it, because B can pass its descriptor checks after the prefetch
       was issued.
     - high
     - The turn is decided before the first operation of the next layer is
       issued, prefetch included, and a job that becomes ready after that
       point waits for the next boundary. The panel buffers and the array
       tile are empty at a switch, which the scheduler waits for and
       ``sn_cmd_sched_chk`` asserts.
     - ``switch_doorbell_down_*`` (ring 1's doorbell at seven delays from 0 to
       1,000 cycles after ring 0's first down-matrix read of layer 1, across
       the layer boundary, both sessions in cached decode with layer
       switching, under the testbench's cycle watchdog), the other
       ``pair_*`` tests, and ``a_swap_empty`` and ``a_turns_alternate`` in
       ``sn_cmd_chk``
   * - 26
     - A 1.0 driver on ring 0 leaves the reserved descriptor bytes at zero,
       and a new driver posts on ring 1 during ring 0's 200-row prefill. At
       the next layer start 256,000 bytes of X rows are written from address
       0, or a DECERR ends a job that runs correctly alone.
     - medium
     - Each ring has a ``LAYER_SWITCH`` bit, reset 0 and sampled when a slot
       is taken. Only a job taken with the bit set is parked at layer starts
       and has ``SAVE`` read. Every job can still be switched at its step and
       window ends, where nothing is saved.
     - ``ring0_save_unmapped`` (ring 0's ``SAVE`` in unmapped memory that
       answers DECERR) and ``ring0_reserved_junk`` (bytes 40 to 47 at junk), each
       beside ring 1 with layer switching and with the testbench failing any
       write outside a job's own buffers
   * - 27
     - The 1,000-cycle switch target measured over whole jobs includes the
       prompt prefills, whose switches move P rows each. At P = N = 128 the
       average is about 1,026 cycles and at P = 64 about 930, so the verdict
       depends on a prompt length that the plan does not fix, and read per
       switch it fails for any P of 2 or more.
     - medium
     - The 1,000-cycle figure applies to switches between two sessions in
       cached decode, measured by differencing over step counts so that the
       prefills cancel. A prefill switch is bounded by its save and restore
       bytes/16 plus 1,000 cycles.
     - ``decode_switch_gen2`` and ``decode_switch_gen3`` of ``make perf``
       against their ``_serial`` twins (370 cycles per switch), and
       ``prefill_switch_t256`` against its twin (41,816 cycles against 41,960)
   * - 28
     - VERSION becomes 0x0001_0001, so the 1.0 register test that reads it
       fails, against the claim that every 1.0 test stands.
     - low
     - The VERSION read is the one intended change to a 1.0 test.
     - ``regs``, ``audit_apb_regs``, ``audit_reset_abort_drain`` and
       ``meet_chain`` read 0x00010001, and ``make unit UNIT=csr``

Two sequences batched on one weight stream
------------------------------------------

The batching plan was reviewed the same way before any design work on it, from
the requirements and the plan alone. No finding was high. Rows 29 to 33 are
its findings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 29
     - Two batched jobs of one model on both rings with ``LAYER_SWITCH`` set,
       all four sequences in cached decode at the maximum shape. Each switch
       saves and restores two rows, 160 more beats on serial paths, so a
       switch estimated at about 880 cycles for one row each way comes to
       about 1,040, over the 1,000-cycle decode switch target.
     - medium
     - The decode switch target stays at 1,000 cycles for single-sequence
       sessions. With batched sessions it is 1,000 cycles plus the bytes/16
       of the rows beyond one each way.
     - The batched decode switch of ``make perf`` (not run yet)
   * - 30
     - A batched greedy job whose two sequences choose the same token. Each
       new token still needs its own embedding row and scale, and the second
       sequence's fills add 1,755,648 bytes at C = T = 128, so "as many
       weight and embedding bytes as an unbatched step" is false, and the
       engine counts only total bytes, so the check cannot run.
     - medium
     - The check is stated on the read byte counter: a batched decode step
       reads exactly the unbatched step's bytes plus the second sequence's
       K/V fill, embedding row and scale, and random word, computed from the
       shape.
     - The batched decode measurement of ``make perf`` with the expected read
       bytes from the model (not run yet)
   * - 31
     - A batched job with N near the 16-bit limit. ``GENERATED`` carries each
       sequence's count in 16 bits, and a count past 65,535 would wrap into
       the other half.
     - low
     - No change. The 1.0 rule P + N at most 65,535 applies to each
       sequence, so each count fits its half.
     - ``batch_seq1_pn_max`` (P + N = 65,535 passes) and ``batch_bad_seq1_pn``
       (one past fails), with ``batch_seq1_p1``, ``batch_seq1_n1``,
       ``batch_bad_seq1_p0`` and ``batch_bad_seq1_n0``
   * - 32
     - A batched job gets DECERR on a gate and up panel, an E8 beat, a norm
       weight or a table read. That traffic serves both sequences, so "the
       status says which sequence" has no defined answer and no test can be
       written.
     - low
     - The status code carries a source in bits 9:8: sequence 0, sequence 1
       or shared traffic. Every bus request carries its source through
       ``sn_dma``.
     - ``batch_slverr_*`` and ``batch_decerr_*`` on each sequence's tokens,
       logits, K/V records, random words and E8 rows (source 1 or 2) and on
       weights, tables, norm weights and the head's stream (source 0), each
       checking the status code's source bits
   * - 33
     - Scoring at the maximum shape with C = 256. The head streams the
       embedding once per scored row, about 80% of a later window's time, so
       the plan's reason for no batched scoring ("a prefill is paced by the
       array") was wrong.
     - low
     - The reason is corrected: scoring has no throughput target, and its
       windows already give each weight tile many rows. No batched scoring
       mode is added.
     - None needed. ``batch_bad_mode5`` and ``batch_bad_mode255`` fail the
       check, and ``batch_unbatched_score`` runs scoring unbatched with a
       sequence block that is never read
