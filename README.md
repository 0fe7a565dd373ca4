# Sarria-NPU

Sarria-NPU is an integer inference engine for ternary-weight transformer
language models, bit-exact to the INT-C16 integer contract v1.1 at every shape
its descriptor allows (up to 12 layers, width 512, FFN 1,376, 16 heads of 32, a
vocabulary of 8,192 and a context of 256). The host posts job descriptors in a
ring over APB4, and the engine reads weights and tokens and writes logits,
tokens and completions over a 128-bit AXI4 master. Everything runs on one
clock, targeted at 450 MHz on ASAP7.

The contract writes the RMSNorm sum for its reference width only. At every
other width the engine scales the sum of squares to the width, as
`doc/interface.rst` (section Arithmetic) states. That is this block's reading
of the contract, and the model owners have not confirmed it.

```
              APB4                                      AXI4 master
               |                                             |
          +---------+  ring  +---------+   bus clients  +---------+
  irq <---| sn_csr  |<------>| sn_cmd  |<-------------->| sn_dma  |
          +---------+        +---------+                +---------+
                                  | operations   weights, tables, E8 rows,
                                  v              tokens, logits, K/V records
  +---------+ tiles +---------+ sums +---------+   +---------+   +---------+
  | sn_wld  |------>| sn_tmx  |----->| sn_rnd  |-->| sn_rope |-->| sn_rnd  |
  +---------+       +---------+      | scale   |   +---------+   | quantize|
   | tables              ^ codes     +---------+                 +---------+
   v                     |                           K/V codes |      | Q, O,
  EXP, SIGMOID, cos,     |                                     v      v gate, up,
  sin, alpha, norms +---------------------------------------------+ +---------+
                    | sn_spm: X prefix, H, A, F store, codes, K/V |<| sn_ffn  |
                    +---------------------------------------------+ +---------+
                       ^  vector ports       ^            ^
                  +---------+          +---------+   +---------+
                  | sn_nrm  |<-divider>| sn_att  |   | sn_head |
                  +---------+  (rnd)   +---------+   +---------+
```

## Features

- Greedy generation, sampled generation (exact top-40 and cumulative choice
  on host-supplied random words) and scoring, from a ring of 64-byte
  descriptors. A 16-byte status block is written back after every data write
  of the job has its response, then the ring head advances and `irq` rises.
- Any shape inside the limits of `doc/interface.rst`, with the model image laid
  out as the contract's blob generalized to the shape. The reference shape
  (L=5, D=128, F=336, H=4, V=192) runs unchanged.
- A 64x32 ternary array on 8-bit codes, weight-stationary over blocks of up to
  64 rows, fed by double-buffered weight panels that prefetch across matmuls.
- Exact rounding everywhere: constant divisors by reciprocal multiply and
  variable divisors by one reciprocal per vector with quotient and remainder
  correction. The corrected divider is proved equal to a restoring divider at
  12-bit widths.
- RMSNorm at every width: u = R(8·ΣX², H) + 4295, divided by the head count
  once per row with a reciprocal multiply and correction, and the contract's
  24-iteration root.
- Formal proofs at small sizes of FIFO ordering, the spill guard of the K/V
  arrays and the sequencer's spill rules, the ordering and counting rules of
  both DMA paths, and abort progress (bounded), each also a concurrent
  assertion in simulation.
- Faults end the job with a coded completion after the bus drains: bad
  descriptor, bad token, trit code 3, SLVERR, DECERR and abort. The ring never
  halts on its own.
- Cached decode: with the K/V cache enabled, each layer's K/V records spill
  to memory and are filled back, so a new token costs one row until the
  window slides.
- About 670 KiB of scratchpad in SRAM macros behind one wrapper, and a cut
  build (context 32, 4 heads, FFN 336) for layout.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | SystemVerilog RTL, one folder per unit. File lists `sn_top.f` (the design), `sn_chk.f` (bound assertion checkers) and `sn_models.f` (simulation models of the SRAM macros) |
| `dv/model/` | Python integer model of the contract and the test-case generator |
| `dv/tb/` | Top-level testbench: AXI4 memory model, APB4 program runner, scoreboard |
| `dv/unit/` | Unit testbenches of the hardest units |
| `dv/formal/` | SymbiYosys proofs and their harnesses, the deliberate test bug table, the runner, and the divider's simulation twin |
| `dv/coverage/` | Coverage report script, cover points and exclusions |
| `dv/tests/` | Top-level, performance and acceptance test lists, runner, `cases/` for inputs written here |
| `dv/gate/` | Wrapper generator, flop cell models and test list for the top-level test on a unit netlist |
| `dv/mutants/` | Mutant table, its draw script and runner |
| `doc/` | Interface specification, microarchitecture, verification and design review |
| `include/` | Register header for software |
| `syn/` | Elaboration script, synthesis configuration, clock and port constraints, timing report script, and the unit place-and-route flow in `syn/pnr/` |

## Running

The test command is:

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and cut builds, and the Verible format check |
| `make test` | The model's own tests, every unit testbench (`make unit UNIT=name` runs one) and the top-level list (`python3 dv/tests/run_top.py -k name` runs some) |
| `make elab` | Yosys reads both builds through slang, flattened and with the hierarchy kept as synthesis reads them, and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test COVERAGE=1` | The same tests with the same pass and fail rules, every build instrumented for line and user coverage under `build/cov`, and the data kept there |
| `make coverage` | Every test built with line and user coverage, merged, checked against 90% of lines and branches and the cover points in `dv/coverage/cover_points.txt` (unit tests at their default seed only) |
| `make coverage-report` | The merge and checks of `make coverage` on the data that `make test COVERAGE=1` left, with no build or run of its own. It fails when a unit or a listed top-level test expected to pass left no data |
| `make formal` | Every task of every `dv/formal/*.sby` (the divider, `sn_fifo`, the spill guard of `sn_spm`, the spill rules of the `sn_cmd` sequencer, both `sn_dma` paths, abort progress, and the bus clients of wld, head and spm kept quiet after a flush) must pass, every deliberate test bug in `dv/formal/planted.tsv` must make its task fail, the divider comparison runs in simulation over every 12-bit operand pair, and the start state of the fill abort proof must not depend on the first token |
| `make mutants` | The mutant table, each row applied to a copy of the tree and run against its test |
| `make soak` | Random top-level tests drawn by `dv/tests/soak.py` from `SOAK_SEED` (`SOAK_COUNT` of them, 20 by default), each compared with the model and the counters (outside CI; `JOBS` sets the workers) |
| `make perf` | The performance measurements at the maximum shape (long, outside CI) |
| `make accept` | The acceptance jobs of `dv/tests/accept_tests.txt` at the reference shape and three synthetic shapes up to the maximum (long, outside CI; `JOBS` sets the workers) |
| `make synth` | ASAP7 synthesis of the full build through OpenROAD-flow-scripts, with each unit mapped on its own, and post-synthesis timing at the slow corner (`SYN_BUILD=cut` for the cut build; outside CI, see Known issues) |
| `make pnr` | The stock OpenROAD flow unit by unit at the layout sizes (the cut build, with fewer lanes, rows or heads for the units past 40,000 cells, and with four blocks laid out as units of their own), from one config and one SDC in `syn/pnr`, to detailed route, then a check of routing, router DRC, taps and setup and hold slack at the WC and BC corners (`UNIT=name` runs one; outside CI) |
| `make pnr-ports` | The synthesized unit (`UNIT=name`) timed in OpenSTA for paths from an input port to an output port, failing on any path missing from `syn/pnr/port_paths.txt` or slower than its budget (outside CI) |
| `make pnr-xcheck` | The synthesized netlist of one unit (`XCHECK_UNIT`, csr by default) started from X in Icarus, checking every control output is known after reset (outside CI) |
| `make gate-test` | The short reference-shape top-level test of `dv/gate/gate_tests.txt` on the cut build, with one unit's synthesized netlist in place of its RTL, for each unit of `GATE_UNIT` in turn (csr, cmd, dma and wld by default; outside CI) |

`.ci/run` installs what is missing (ccache among it), then runs four stages
side by side, each with its log in `build/ci`: `make lint`, `make formal`,
`make elab`, and `make test COVERAGE=1` followed by `make coverage-report` and
`make mutants`. Every test runs once and its coverage comes from that run. The
stages are sized from `nproc`, and the elaboration reads from the available
memory. CI fails when any stage fails, and the end of its output shows the
whole log of each failed stage. Verilator's C++ goes through ccache with its
cache in `build/ccache`, which the mutant copies share.
`doc/verification.rst` (Continuous integration) gives the time of each stage.
Test inputs that the project writes are in
`dv/tests/cases/`. Large images are generated at test time under `build/`.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Logits and tokens equal to the model | every one | every one in the top-level list of 412 tests that CI ran on this tree's RTL, except `abort_after_job_end`, which is expected to fail (see Known issues), with write strobes, every K/V line and every K/V write as it is taken, `STATUS`, `irq` and `CNT_CYCLES` to the cycle also checked. The list now also holds four `soak_s2_*` draws, expected to fail on the testbench's interrupt wait, which ran and failed as expected outside that run. The list ran in the coverage builds that CI uses. The plain builds of `make test` did not run the whole list on this tree, and they draw the same bus timing as the coverage builds (see Known issues) | `make test COVERAGE=1` |
| Acceptance at the reference shape and three synthetic shapes up to the maximum | every logit and token | 20 of 20 tests at the four shapes passed on this tree's RTL, among them `acc_max_score_c256` (256 logits rows at the maximum shape, 82,491,598 cycles). The whole run took 2 hours 42 minutes with two workers on the shared machine | `make accept` |
| Array busy in BitLinear cycles, prefill at T=256 and the maximum shape | at least 70% | 95.9% (4,743,168 of 4,944,768 cycles) | `make perf` (`prefill_max_t256`) |
| Cycles of a cached decode token over its bytes at 16 per cycle, maximum shape, 150-cycle memory, full window of 256 | at most 1.25 | 1.09 (1,185,017 cycles for 17,460,016 bytes) | `make perf` (`decode_max_w256_gen2_kv` less `decode_max_w256_gen1_kv`) |
| The same at a window of 9 | at most 1.25 | 1.07 (941,064 cycles for 14,059,312 bytes) | `make perf` (`decode_max_gen2_kv` less `decode_max_gen1_kv`) |
| Abort to idle with the status written | 2,000 cycles | 536 cycles at most (`abort_on_kv_spill_gaps`), measured at the ports by the testbench over the 187 measured aborts of the 189 tests that `run_top.py -k abort` selects (`audit_reset_abort_drain` resets the engine first, and the ABORT of `abort_after_job_end` ends its job with OK), with every abort also checked by `sn_cmd_abort_chk` | `make test COVERAGE=1` (`abort_*`, `abort_on_*`) |
| Read stream, 150-cycle latency, no backpressure | 16 bytes per cycle | 0.998 beats per cycle | `make unit UNIT=dma` |
| Attention of one row at position 255, H=16 | about 2,200 cycles | 2,236 cycles | `make unit UNIT=att` |
| RTL lines covered by the top-level list and unit tests | 90% | 97.9% of 3,792, no exclusions | `make test COVERAGE=1`, then `make coverage-report` |
| RTL branches covered | 90% | 96.5% of 1,851, no exclusions | `make test COVERAGE=1`, then `make coverage-report` |
| Cover points of the test plan | every one | 24 of 24 | `make test COVERAGE=1`, then `make coverage-report` |
| Formal proofs at small sizes (ordering, ownership, nothing lost or duplicated, bounded progress) | every task passes and every deliberate test bug fails its task | 43 of 43 tasks pass in nine groups (divider, FIFO, spill guard, sequencer spill rules, DMA read path, DMA write path, abort progress, aborts in the job loop, bus clients quiet after a flush), 24 of 24 deliberate test bugs fail their task, and the divider simulation and the start check pass. In the CI run of this tree, with 4 jobs beside the other stages, `make formal` took 17 minutes | `make formal` |
| Mutants | every row killed, proved equivalent or waived with a reason (at most two) | 31 rows: 29 killed (row 32 by the top-level test `kv_spill_ffn_aw_hold_l1`), 1 proved equivalent by eqy, 1 waived | `make mutants` |
| Clean `.ci/run` with an empty HOME | at most 30 minutes of wall time on eight cores and 160 minutes of user plus system CPU | 51 minutes 55 s and 188 minutes (11,296 s) on eight cores with 24 GB, with the detailed route of a layout and two acceptance simulations sharing the machine (see Known issues) | `.ci/run` |
| Worst setup slack after synthesis, full build, WC corner, 2,220 ps clock (450 MHz) | at least 0 | +192.3 ps, no failing endpoint (2,727,484 cells, 171 macros), on a tree whose product RTL is this one's | `make synth` |
| The same for the cut build | at least 0 | +464 ps, no failing endpoint (3.06 million cells, 49 macros), from an earlier tree, before the RAM wrapper's mapping by full-build size. Not run again | `make synth SYN_BUILD=cut` |
| Unit place and route at the layout sizes, WC and BC corners | every unit routed with no DRC and no negative slack | csr, cmd, dma, nrm_scale, rnd_vdiv, spm_kv, head_sample and att pass; tmx met setup and hold after global route, but its detailed route ran out of memory (table under Place and route); the other seven pieces were not laid out | `make pnr UNIT=name` |

The `make perf` figures come from one run of all seven jobs on this tree's RTL (35 minutes with two workers beside a layout), which gave the same figures as the run on the previous tree.

The decode figure is the difference between a job of one step and a job of two
steps with the same cached prefill, so it holds the second step alone. At the
full window the step runs about 30,000 cycles further above its byte time than
at a window of 9. That is close to twelve attentions over 256 positions, which
do not overlap the weight stream, but the split is inferred from the counters
and was not measured on its own.

## Place and route

`make pnr UNIT=name` lays each unit out alone on ASAP7 at 2,220 ps, through
the stock OpenROAD flow to detailed route. A unit past about 40,000 cells is
laid out at the reduced size that `syn/pnr/config.mk` gives it (fewer lanes,
rows or heads, the same depth per lane), as `doc/verification.rst` (Unit
layout) describes. Slack is in ps after detailed route, and DRC counts the
router's violations.

| Unit | Size laid out | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| csr | cut build | 2,462 | +123.2 | +22.5 | +296.5 | +17.5 | 0 | `make pnr UNIT=csr` |
| cmd | cut build (C 32, H 4, F 336, P_ROPE 32) | 16,107 | +214.0 | +27.5 | +687.9 | +40.0 | 0 | `make pnr UNIT=cmd` |
| dma | 2 of 4 data words | 31,791 | +265.4 | +56.9 | +560.7 | +42.1 | 0 | `make pnr UNIT=dma` |
| nrm_scale | the RMS scale of nrm, whole | 14,043 | +399.4 | +39.0 | +959.4 | +23.4 | 0 | `make pnr UNIT=nrm_scale` |
| rnd_vdiv | the vector divider of rnd, 1 of 8 lanes | 13,171 | +241.3 | +24.0 | +709.5 | +25.5 | 0 | `make pnr UNIT=rnd_vdiv` |
| att | one head of four lanes, at 20% core utilization | 30,914 | +115.7 | +58.8 | +442.9 | +6.5 | 0 | `make pnr UNIT=att` |
| head_sample | the sampler of head, whole, at 20% core utilization | 27,598 | +69.6 | +25.5 | +652.0 | +40.6 | 0 | `make pnr UNIT=head_sample` |
| spm_kv | the K/V bank of spm, C 16, 32 of 128 codes of a line | 23,764 | +51.1 | +102.3 | +444.9 | +31.4 | 0 | `make pnr UNIT=spm_kv` |
| tmx | 3 of 64 tile rows | 36,438 (synthesis) | +37.0 after global route | no violation after global route | not reached | not reached | not finished | `make pnr UNIT=tmx` |

The csr, cmd, dma, nrm_scale, rnd_vdiv, tmx and spm_kv runs were made on
earlier commits whose RTL of those units is the same as this tree's, and the
head_sample and att runs on this tree.
The spm_kv run took 2 hours 14 minutes with four cores and peaked at 8.9 GB.
The dma detailed route took 105 minutes and peaked at 11 GB on the shared
machine. The tmx detailed route was stopped by the machine's out-of-memory
kill at 14.4 GB in its second iteration, with 1,125 router violations left,
while other checks ran beside it. That was its first attempt. The first
head_sample run stopped in floorplan, because the sampler's exponent table (a
2,048 by 39 macro, 166.6 um tall) did not fit the 133 um core that 40%
utilization gives. `syn/pnr/config.mk` gives head_sample, and att, whose
exponent tables sit in the same macro, a core utilization of 20%. The
head_sample run at 20% was stopped once after clock tree synthesis and resumed
from there. The resumed part took 1 hour 50 minutes with five cores and peaked
at 12.8 GB. The att run took 1 hour 23 minutes from global route, after its
earlier stages had run beside the head_sample route, and peaked at 13.6 GB. Its
check reports two paths from an input port to an output port, from `rst_n` to
`op.ready` and to `vdiv.rsp_ready`, which hold the readies low in reset. They
have +190.7 ps or more against the budget of the unit SDC, and `make pnr-ports`
leaves `rst_n` out, so it does not list them. wld, ffn, head, rope, rnd, nrm
and spm have not been laid out (see Known issues).

## Known issues

| Item | Reason |
| --- | --- |
| Clock after layout | The 450 MHz figure of the whole engine is after synthesis only. The full build meets it with +192.3 ps on this tree's product RTL, and the cut build's figure comes from an earlier tree (see Measured results). After layout, csr, cmd, dma, nrm_scale, rnd_vdiv, spm_kv, head_sample and att meet 2,220 ps at WC and BC as single units (see Place and route), and the other units have no timing after layout |
| Place and route | `make pnr` passes for csr, cmd, dma, nrm_scale, rnd_vdiv, spm_kv, head_sample and att. The first tmx run met setup (+37 ps at WC) and hold after global route, but its detailed route was killed at 14.4 GB when the machine ran out of memory. wld, ffn, head, rope, rnd, nrm and spm have their layout sizes and pass the port and X checks, but have not been laid out. A layout of about 30,000 cells took up to two and a half hours on the shared machine and peaked near 13 GB, and only one runs at a time. att keeps one head of four lanes (27,438 cells). Two heads of two lanes came to 29,846 cells on this tree (41,773 on an earlier one), but gave each first-level adder of a score only two different products |
| Layout sizes are not the product in every path | The layout-only parameters keep every pipeline stage and adder width of a built lane, but where lanes meet in a tree (the nrm sum of squares and maxima, the rnd head maximum, the second adder level of the head dot) the nodes fed only by removed lanes fold away, and wide selects shrink with the lanes (the 64:1 drain mux of tmx, the select in front of the att divider numerator, the dma realigner shift). In att the eight first-level sums of a score are equal, so synthesis folds its second adder level into a shift. The scratchpad, rnd and nrm are split for layout: the K/V bank (`spm_kv`), the rnd vector divider (`rnd_vdiv`) and the nrm RMS scale (`nrm_scale`) are laid out alone. No layout holds a whole path across such a cut, since each side gets half the cycle at its ports (the `nrm_scale` sum and valid inputs get the delay of a flop output, as in the product), and in the nrm layout the root takes the unscaled sum. No simulation runs with a layout parameter below its product value (`doc/verification.rst`, Unit layout) |
| Cut build not synthesized again | The cut build counted more cells than the full one (3.06 million against 2.69 million) because the RAM wrapper built its shrunken arrays from flops. The wrapper maps by the array's size in the full build, which takes the wrapper's flop bits of the cut build from 99,540 to 15,572 and its macros from 49 to 89, counted from the elaborated arrays. `make synth` of the full build ran on this tree's product RTL, and its per-unit cells and flops are in `doc/verification.rst` (Synthesis and layout). The cut build was not synthesized again, so its per-unit figures are not recorded |
| Netlist checks | On this tree `make pnr-xcheck` and `make pnr-ports` passed for wld, tmx, att, head, rope, rnd, head_sample, nrm and ffn at their layout sizes, with no port pair, and `make pnr-xcheck` also for spm and spm_kv. csr, cmd and dma passed `make pnr-xcheck` on the previous tree, and rnd_vdiv and nrm_scale on the tree before the scratchpad's hold stage and arbiters moved into `sn_spm_arb`. Before its first flow call each layout target stamps the unit's flow variables and the content of its config, SDC and RTL, and when the stamp changes it removes that unit's results of that size, so every stage runs again. A new release of the flow, its tools or the platform, and a flow variable that the config does not set, are not in the stamp, so after such a change the unit's `build/pnr` folders must still be removed by hand. `make gate-test` runs one reference-shape test (`gate_ref_p8`) with one unit's cut netlist in place of its RTL, with the project's flop models in place of the library's sequential UDPs, which Verilator 5.052 updates with blocking assignments and which had made the wld, ffn, rope and rnd runs fail. csr and spm pass on this tree, the spm netlist with `sn_spm_arb` inside it, and the spm run took 54 minutes on a loaded machine. cmd, dma, nrm, rope, head and rnd pass on netlists of tree 7945591, whose RTL differs from this one in the reset of the head's best token index and in `sn_spm_arb`, and wld and ffn pass on an earlier tree with the same wld and ffn RTL. att and tmx have no result. att (615,078 cells) synthesized in 84 minutes, but its Verilator build was stopped after 17 minutes still converting. A synthesis with the ABC area script was stopped on this tree after 36 minutes, because ABC had grown to 13.2 GB. The tmx synthesis was stopped after 71 minutes and was not run again. The wrapper's shadow mode, which compares the netlist's outputs with the RTL's, did not show the flop ordering fault, and it skips an output that never agreed with the RTL at the start |
| RMSNorm at D other than 128 | The rule u = R(8·ΣX², H) + 4295 is settled in the specification and built in the model and in `sn_nrm` (`doc/design_review.rst`, rows 10 and 12). It is this block's reading of the contract, and the model owners have not confirmed it |
| Acceptance at the maximum shape | Each logits row streams the 4 MiB embedding, so the maximum-shape jobs of `make accept` are cut short. Greedy generation and cached decode slide once and the sampled jobs run 3 steps from an 8-token prompt. Scoring at C = 256 (`acc_max_score_c256`, 256 rows from one window) took 98 minutes in the run of this tree |
| Abort proof windows | The abort proofs of `make formal` are bounded and small: C 4, H 1, a slave that answers at once (or within 1 and 2 cycles for aborts in the descriptor fetch), aborts after the descriptor only in steps 12 and 13, aborts in the fetch up to step 12, and flushes of `sn_dma` up to step 6. Inside the job loop they take only aborts in the first three cycles of the first matmul, attend, spill, fill or logits row of a one-layer job, which runs in its fastest form up to that cycle with OKAY responses and no unit faults. Later aborts in the loop, aborts in its other steps (table load, embeds, norms, token reads and writes), and other shapes and memory latencies rest on the simulation checker `sn_cmd_abort_chk` for the 2,000-cycle figure. A drain with no settle time in `R_DRAIN` still passes every abort task. `dv/formal/abort_quiet.sby` proves that the real bus clients of wld, head and spm, like the harness units, never request after the flush cycle, and `sn_dma` keeps both idle flags low while it drains, so the harness misses no late request. The settle time of 4 cycles is not derived from anything, and a scratch run showed that it covers requests raised up to 3 cycles after the flush. Whether a job that ends without a fault needs it was not examined. Each loop proof starts three steps before its phase from the state that Yosys simulates for the steps before, with the free inputs at x, so it rests on that simulation being conservative, which was tried on small designs for only some of the cell kinds. There the head's first token is held odd, and the start state frees the five registers that hold it. `make formal-start` checks that every other token but EOS gives the same start for the fill, the only phase that comes after a token. In the loop tasks the spm client reads only during a fill and writes only during a spill, as `sn_spm_spill` does. The covers from reset still run the whole job, and on a heavily loaded machine the logits cover took 798 s of wall time, close to the 900 s limit of `make formal` |
| Coverage of case items in functions | Verilator 5.052 records no hits on case items inside functions evaluated from continuous assignments, so a few such items in `sn_wld_tbl`, `sn_spm` and `sn_ffn` count as missed although they run. They are counted as missed, not excluded |
| Requests that meet | `doc/interface.rst` (Where requests meet) gives the outcome, or that the order is free, for each meeting point it lists, and `doc/verification.rst` (Requests that meet) maps each to its test. These have no test: an exact counter read while it counts, a clear of one `IRQ_STATUS` bit on the edge that sets the other, an `IRQ_ENABLE` write on the completion edge, an ABORT in the free-order window before the status write, a generated token read back by a later job mid-run and the single descriptor read (the testbench has no mid-run memory write), outputs overlapping a job's own inputs and a host writing a running job's buffers (the model cannot give the values), and two jobs sharing a K/V buffer. `meet_abort_at_end` accepts either outcome in every round of its ABORT sweep, and which one each round had is read from its log. The testbench's abort check expects `irq` through ERROR, so the sweep enables DONE, and `meet_chain` runs without the token, row and strobe checks of `results.txt` |
| Interrupt wait of deep narrow jobs | The host program of a generated case waits for `irq` for the cycles that `gen_case.py` estimates. In `make soak` with seed 2, four jobs of 10 to 12 layers and one or two heads ran 12% to 21% past that estimate and failed on the wait, although each passed every check of the model when rerun with longer waits on a copy. They are in the top-level list as `soak_s2_*` with expect `fail`. Three other soak tests reached over 90% of the estimate (`doc/verification.rst`, Soak) |
| Counter checks | The counters' high words are only ever read at zero, since no test comes near 2^32 cycles or bytes. `CNT_BITLINEAR` cannot be seen at the ports and is only checked to lie between `CNT_BUSY` and `CNT_CYCLES`. 106 of the 189 abort tests check `BUSY` and `CNT_CYCLES` exactly (`+counter_check` or `+cycle_check`). The 81 ABORT sweeps added with the review of the later architecture changes, `abort_after_job_end` and the two `meet_abort_*` tests do not. An aborted job's `CNT_BUSY` is only checked to lie between zero and the count of its fault-free run, because the specification bounds it and no more. No test writes `ABORT` between the take of a slot and its descriptor request. A failed status write on a job that otherwise ends OK is tested only on job 0 of two (`cnt_status_*`), never on the last job of a ring or on a job that faults with the counters checked. `score_p65535` scores with P = 65,535 but reaches only its fourth window |
| Spill proof and `sn_cmd` | `dv/formal/cmd_spill.sby` proves that `sn_cmd_layer` offers no F store writer and no K/V store into the spill's rows while a spill is open, with the units free (`doc/verification.rst`, Sequencer spill rules). Which operations write the F store and the K/V bank was read from `sn_ffn`, `sn_nrm` and `sn_rnd`, not proved, and the proof assumes that a fault's flush empties every unit before the fault clears. Overlap between two K/V blocks needs runs of more than 64 rows and rests on the induction alone, with no planted bug that gives a trace there. In simulation the F store rule fires on a sequencer that starts the FFN phase during a spill the bus holds open (every `kv_spill_ffn` test, and mutant row 32 in `kv_spill_ffn_aw_hold_l1`), but an F store only a few cycles early is left to the proof |
| CI time | The clean `.ci/run` of this tree took 51 minutes 55 s and 188 minutes of CPU, above the targets of 30 and 160 minutes. It ran beside the five threads of a detailed route and two acceptance simulations. The same run on an earlier tree with 293 tests took 22 minutes 29 s and 142 minutes beside a synthesis on one core. The 119 tests added since then and the counter checks of 106 abort tests took the top-level CPU from 2,274 to 3,445 s, and the run was not repeated on an idle machine. A run on two cores was not measured to its end. At 188 minutes of CPU it cannot take less than 94 minutes there, and the formal stage then runs one task at a time |
| CI runs the coverage builds only | CI does not run a plain `make test`. The memory model draws its bus timing from a splitmix64 generator of its own, and all of the first 50 top-level tests ran the same cycles, with the same verdicts, in the plain and the coverage builds. That generator gave every test with random bus timing new stimulus. In the CI run of this tree 411 of its 412 tests passed with it in the coverage builds and `abort_after_job_end` failed as expected, and on an earlier tree the first 50 passed in the plain builds. `make coverage-report` was not compared with a full `make coverage` run on this tree (`doc/verification.rst`, Continuous integration) |
| Mutant run time | A mutant row's build has an hour and its simulation 900 s. The eqy proof of row 28 runs about 2,200 yosys jobs within 900 s of wall time, and under a load near 24 it ran out of time with one job. It runs with two, but a heavily loaded machine can still fail `make mutants` there. The 31 rows took 1,026 s of CPU in the CI run of this tree. In the runs of `doc/verification.rst` (Mutants) the two `cmd` rows took 6.6 minutes and the top-level row 3.9, because a mutant in `sn_cmd` or a top-level build recompiles nearly every object (`doc/verification.rst`, Mutants) |
| Table load time | The job's tables load one entry per cycle through a 16-beat queue, about 28,000 cycles at 150 cycles of latency per job |
| K/V record checks | The K/V lines that a job must leave follow the spill rules of the job loop in `doc/architecture.rst`. The interface specification says that a cached step may reuse records, that each line is written at most once per job with its final record, and which records a BAD_TOKEN or BAD_TRIT job may leave, but not which rows a step spills, so an engine that met it with other spills would fail these checks. The memory model checks every K/V write as it is taken. Every record of an aborted job may keep its fill, since the model cannot tell which steps completed. After a bus error only the records of the step that stopped and of later steps may. After BAD_TRIT the records of the layers before the faulting matrix may keep their fill, because a write queued inside the engine at the fault may be dropped, so an engine that dropped every queued spill there would still pass. The write-once rule is kept by address, so it would misfire if two jobs shared a K/V buffer, which no test does. The padding after the maxima is never checked, because the specification gives it no value. No test checks that a K/V write never overlaps a K/V read still in flight, because the specification states no such rule |
| Spill and F store at the ports | The `kv_spill_ffn_*` tests hold the write channel off so that the FFN phase waits on a spill, but the ports cannot show how close the first F store write comes to the spill's done. They catch a missing or much shortened wait, not one a few cycles short, which rests on the sequencer proof and on `a_f_store_outside_spill`. A decode spill below D = 512 fits in the write bursts that `sn_dma` collects and cannot be held open from the bus, so the cut build never holds a decode spill open |
| ABORT after a job's own end | `abort_after_job_end` is expected to fail, and fails. Its ABORT is written while `BUSY` reads 1, after the last token write has its response and 10 cycles before the status write goes out. The job ends with OK, and the test expects ABORTED. `doc/interface.rst` (Where requests meet) leaves the outcome free from the issue of the last data write to the issue of the status write, so the test's expectation is stricter than the specification there, and `gen_case.py --abort-after` cannot express a free outcome (`doc/design_review.rst`, row 13). No data is lost and the ring does not hang |
