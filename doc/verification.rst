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
     - Shape, mode and bounds for the testbench log
   * - ``results.txt``
     - One line per job with its buffers and the lowest and highest
       ``GENERATED`` and ``SCORED`` the model allows
   * - ``clean.hex``
     - Token and logit buffers as the fault-free run leaves them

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
crossing, stable payloads, nothing valid during reset). APB4 tasks run
``apb.txt``, a cycle watchdog bounds each test, and the scoreboard compares
every byte of ``expect.hex``. ``+reset_at`` resets the engine and the memory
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

The scoreboard also counts, from the write responses, the tokens and rows of
each job that were answered OKAY from the first, and checks the count against
the status block, the model's range and the fault-free run. A status block
issued while a data write of its job is still unanswered is an error, and so
is any write of a job after its status block.

``dv/tests/run_top.py`` builds the testbench once per build (full, cut),
generates the cases and runs ``dv/tests/top_tests.txt`` in parallel. A test
marked ``xfail`` runs and is reported, but its failure is a known issue listed
in the README and does not fail the run. The two ``tb_stub`` entries run the
testbench against a small behavioural stand-in for ``sn_top``
(``dv/tb/tb_stub_engine.sv``). They check the testbench's own memory model,
error injection and reset handling, not the design.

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
       check, faults, aborts, ring access errors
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
     - Random rows, the row at u = 2^48 + 4295, an all-zero row, A8 over A and F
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
     - Every port against a model array, ordering, the F store in place, both
       builds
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
dequantization, residuals saturating both ways, an all-zero A8 row, a root at
2^24, a 4 KiB split, an odd accumulator block, a clipped panel, code 3, spill,
fill, a flush in mid-operation, DECERR and SLVERR.

Verilator 5.052 records no hits on case items inside functions that are
evaluated from continuous assignments, so a few such items in ``sn_wld_tbl``,
``sn_spm`` and ``sn_ffn`` read as missed although they run. They are counted
as missed, not excluded.

Formal
------

``make formal`` proves the vector divider core of ``sn_rnd`` equal to a plain
restoring divider, with the contract's rounding and saturation, at 12-bit
numerator and divisor widths. The core is used as built, with its parameters
narrowed. SymbiYosys proves it by k-induction at depth 12 for two output
widths (20 bits, where S never clamps, and 8 bits, which exercises the
clamp), backed by bounded runs of depth 24 and a cover trace. The proof uses
one lane, because the lanes are identical copies that share only the
per-vector divisor state. The same comparison runs in Verilator over every
12-bit numerator and every divisor from 1 to 4095 on all eight lanes.

Performance
-----------

``make perf`` runs ``dv/tests/perf_tests.txt`` at the maximum shape with a
150-cycle memory and no backpressure, and reads the counters through APB. The
prefill figure is ``CNT_BUSY`` over ``CNT_BITLINEAR`` at T = 256. The cached
decode figure is the difference of two jobs with the same seed and cached
prefill, one of one step and one of two. It is taken twice, after a prompt of
8 tokens and after a prompt of 255, where the second step runs on a full
window of 256 and still reuses the cache.

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults with ``shuf`` across the units,
half in control logic, and picks each fault from a fixed list of operators.
A line counts as control when it lies in the sequencer, bus or register units
or names a handshake, state, counter or flag, and as data otherwise.
The table ``dv/mutants/mutants.tsv`` is committed before any run. A row leaves
it only if it does not build or its line is gone, and later draws only add
rows. ``make mutants`` applies each row whose test is listed in
``dv/mutants/enabled.txt`` to a copy of the tree and runs that test. A
mutant is killed when the test fails, including by its cycle watchdog. A build
error or a wall-clock time-out is not a kill. A row listed in
``dv/mutants/equivalent.txt`` is instead proved equal to the design with eqy,
and that proof runs each time. These are deliberate test bugs, never switches
in the product.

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
   * - all others
     - killed
     - By their unit test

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

``make pnr`` takes each unit of the cut build through the stock flow to
detailed route, from one config (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraints.sdc``). The unit's SystemVerilog interface ports become
flat ports through slang. Ports that reach the chip keep the budgets of the
top-level SDC, and every interface port gets half the cycle on each side.
``syn/pnr/check.tcl`` and ``syn/pnr/check_pnr.py`` fail a unit on an unrouted
net, a router DRC violation, a row without a tap cell or negative setup or
hold slack at the WC or BC corner. ``make pnr-xcheck`` simulates one unit's
synthesized netlist in Icarus from X, holds reset, and checks that every
control output is known afterwards. The README lists which units have passed.

``make pnr-ports`` (``UNIT=name`` for one unit) checks the unit boundaries for
combinational paths from an input port to an output port, which the unit SDC
gives no time. It synthesizes each unit of the cut build with the stock synth
step, then ``syn/pnr/ports.tcl`` loads the netlist in OpenSTA with the WC
libraries, the fakeram libraries and the unit SDC. For every input port except
``clk`` and ``rst_n`` it finds the worst path to each output port, with the
bits of a bus folded into one row, and writes the pairs with their delay and
the budget the SDC leaves them, worst first, to ``build/pnr/ports_<unit>.rpt``.
The check fails on a pair that ``syn/pnr/port_paths.txt`` does not list, on one
whose listed budget is not the SDC's, and on one with negative slack. A listed
pair that is no longer found is only reported. For example, while the write
arbiter of ``sn_dma`` still took the client valids of the same cycle, the dma
report held nine pairs such as ``wr_cmd.req_valid`` to ``wr_head.req_ready``,
and the check failed on them. A unit that the synth step cannot read fails the
check as well. At present the slang frontend stops with an internal error on
``sn_rope`` and ``sn_rnd``.

The check fails for ``sn_spm`` as well. Its report holds 70 pairs from a
client's request (``valid`` and ``region``) to the ``ready`` of the same or
another client, through the arbiters of the shared regions, and none of them
is registered or listed yet. ``sn_att`` and ``sn_tmx`` have not been through the check.
