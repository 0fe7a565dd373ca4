# Sarria-NPU

Sarria-NPU is an integer inference engine for ternary-weight transformer
language models, bit-exact to the INT-C16 integer contract v1.1 at every shape
its descriptor allows (up to 12 layers, width 512, FFN 1,376, 16 heads of 32, a
vocabulary of 8,192 and a context of 256). The host posts job descriptors in a
ring over APB4, and the engine reads weights and tokens and writes logits,
tokens and completions over a 128-bit AXI4 master. Everything runs on one
clock, targeted at 450 MHz on ASAP7.

This tree is release 1.0 with two interleaved sessions added. The figures
below were measured on this tree, except where a row names the release 1.0
RTL.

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

- Greedy generation, sampled generation (exact top-40 on host-supplied random
  words) and scoring from a ring of 64-byte descriptors. Each job ends with a
  16-byte status block and `irq`.
- Two rings, one session each, interleaved at step and window ends and, where
  a ring's `LAYER_SWITCH` bit is set, at layer starts. A switch saves and
  restores the live activation rows and reloads the tables only when the two
  jobs use different models. Each job's results equal those of the job run
  alone, and a host that leaves ring 1 idle sees release 1.0.
- Any shape inside the limits of `doc/interface.rst`, including the reference
  shape (L=5, D=128, F=336, H=4, V=192).
- Cached decode. K/V records spill to memory and are filled back, so a new
  token costs one row until the window slides.
- A 64x32 ternary array on 8-bit codes, weight-stationary over blocks of up to
  64 rows and fed by double-buffered weight panels.
- Exact rounding everywhere, and RMSNorm at every width with the sum of
  squares scaled to the width and the contract's 24-iteration root.
- Faults (bad descriptor, bad token, trit code 3, SLVERR, DECERR, abort) end
  the job with a coded completion after the bus drains, and the ring goes on.
  A fault or abort of one session leaves the other session's job exact.
- About 670 KiB of scratchpad in SRAM macros, and a cut build (context 32, 4
  heads, FFN 336) for layout.

## Running

The test command is `make lint test elab`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and cut builds, and the Verible format check |
| `make test` | Model tests, unit testbenches (`make unit UNIT=name`) and the top-level list (`dv/tests/run_top.py -k name`) |
| `make elab` | Yosys reads of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test COVERAGE=1` | `make test` with every build instrumented for coverage under `build/cov` |
| `make coverage` | All tests with coverage, checked against 90% of lines and branches and the cover points |
| `make coverage-report` | The checks of `make coverage` on the data that `make test COVERAGE=1` left |
| `make formal` | Every proof, every deliberate test bug, the divider simulation and the abort start check |
| `make mutants` | Each mutant row applied to a copy of the sources and run against its test |
| `make soak` | `SOAK_COUNT` random top-level tests drawn from `SOAK_SEED` (outside CI) |
| `make perf` | Performance jobs at the maximum shape (outside CI) |
| `make accept` | Acceptance jobs at the reference shape and three synthetic shapes (outside CI) |
| `make synth` | ASAP7 synthesis and slow-corner timing of the full build, `SYN_BUILD=cut` for the cut build (outside CI) |
| `make pnr` | Unit layout to detailed route with WC and BC checks, `UNIT=name` for one (outside CI) |
| `make pnr-ports` | Port-to-port path check of one synthesized unit (outside CI) |
| `make pnr-xcheck` | Netlist of one unit started from X in Icarus, every control output known after reset (outside CI) |
| `make gate-test` | Reference-shape top-level test with one unit's netlist in the cut build (outside CI) |

`.ci/run` installs make, g++, Verilator, Yosys, ccache, numpy and pytest when
they are missing (slang, Verible, sby and eqy must already be installed). It
runs `make lint`, `make formal`, `make elab`, and `make test COVERAGE=1` with
`make coverage-report` and `make mutants`, as four stages side by side with
their logs in `build/ci`, and fails when any stage fails.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Logits, tokens and status equal to the model | every one | 468 of 468 top-level tests, 40 of them with jobs on both rings | `make test COVERAGE=1` |
| Acceptance at four shapes up to the maximum | every logit and token | 20 of 20 tests, on the release 1.0 RTL before its later layout-only changes (doc/verification.rst, Equivalence of the later RTL) | `make accept` |
| Array busy in BitLinear cycles, prefill at T=256, maximum shape, ring 1 idle | at least 70% | 95.9% | `make perf` |
| Cached decode token over its bytes at 16 per cycle, maximum shape, window 256, ring 1 idle | at most 1.25 | 1.09 | `make perf` |
| The same at a window of 9 | at most 1.25 | 1.07 | `make perf` |
| Abort to idle with the status written | at most 2,000 cycles | 536 cycles, worst of 198 abort tests (178 for a ring 1 job) | `make test COVERAGE=1` |
| Read stream, 150-cycle latency, no backpressure | 16 bytes per cycle | 0.998 beats per cycle | `make unit UNIT=dma` |
| Attention of one row at position 255, H=16 | about 2,200 cycles | 2,236 cycles | `make unit UNIT=att` |
| RTL lines and branches covered | 90% each | 97.6% of 4,205 lines, 95.8% of 2,160 branches, no exclusions | `make test COVERAGE=1`, `make coverage-report` |
| Cover points of the test plan | every one | 24 of 24 | `make test COVERAGE=1`, `make coverage-report` |
| Formal proofs at small sizes, and planted bugs | every task passes, every bug is caught | 43 of 43 tasks, 24 of 24 bugs | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 29 killed, 1 equivalent, 1 waived | `make mutants` |
| Clean `.ci/run`, eight cores, idle machine | 30 minutes wall, 160 minutes CPU | 15 minutes, 100 minutes, on the release 1.0 tree | `.ci/run` |
| Worst setup slack after synthesis, full build, WC, 2,220 ps | at least 0 | +192.3 ps, on the release 1.0 RTL before its later layout-only changes | `make synth` |
| Unit layout at WC and BC | no DRC, no negative slack | 18 of 18 pieces pass, on the release 1.0 RTL | `make pnr` |

The decode figure is the difference between a job of one step and one of two
steps with the same cached prefill, so it holds the second step alone. The
seven `make perf` jobs gave the same counters on this tree as on release 1.0.
No figure of two sessions running together (switch cost, a pair of decode
tokens, prefill busy) has been measured yet.

## Place and route

`make pnr` lays each unit out alone on ASAP7 at 2,220 ps (these runs used the
release 1.0 RTL), a unit past about
20,000 cells at the reduced size that `syn/pnr/config.mk` gives it, and six
blocks apart from their parents. Slack is in ps after detailed route, and
every net is routed with a tap in every row.

| Unit | Size laid out | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| csr | cut build | 2,462 | +123.2 | +22.5 | +296.5 | +17.5 | 0 | `make pnr UNIT=csr` |
| cmd | cut build (C 32, H 4, F 336, P_ROPE 32) | 16,107 | +214.0 | +27.5 | +687.9 | +40.0 | 0 | `make pnr UNIT=cmd` |
| dma | 2 of 4 data words | 31,791 | +265.4 | +56.9 | +560.7 | +42.1 | 0 | `make pnr UNIT=dma` |
| nrm_scale | the RMS scale of nrm, whole | 14,043 | +399.4 | +39.0 | +959.4 | +23.4 | 0 | `make pnr UNIT=nrm_scale` |
| rnd_vdiv | the vector divider of rnd, 1 of 8 lanes | 13,171 | +241.3 | +24.0 | +709.5 | +25.5 | 0 | `make pnr UNIT=rnd_vdiv` |
| att | one head of four lanes, 20% utilization | 30,914 | +115.7 | +58.8 | +442.9 | +6.5 | 0 | `make pnr UNIT=att` |
| head_sample | the sampler of head, whole, 20% utilization | 27,598 | +69.6 | +25.5 | +652.0 | +40.6 | 0 | `make pnr UNIT=head_sample` |
| spm_kv | the K/V bank of spm, C 16, 32 of 128 codes of a line | 23,764 | +51.1 | +102.3 | +444.9 | +31.4 | 0 | `make pnr UNIT=spm_kv` |
| wld | 2 of 8 slots of a panel line, 1 of 4 line banks, 8-beat table queue | 23,022 | +191.7 | +62.0 | +621.0 | +16.8 | 0 | `make pnr UNIT=wld` |
| rope | 2 of 8 lanes, 30 ps hold repair margin | 22,189 | +216.3 | +63.3 | +653.3 | +14.2 | 0 | `make pnr UNIT=rope` |
| spm | C 16, one vector lane, no K/V bank, maxima of 16 slots, 30 ps hold repair margin | 27,674 | +109.9 | +63.3 | +608.9 | +21.4 | 0 | `make pnr UNIT=spm` |
| ffn | lane 4 of 8, one SIGMOID copy | 17,261 | +155.3 | +12.3 | +636.9 | +16.9 | 0 | `make pnr UNIT=ffn` |
| nrm | scan lanes 0 and 1, divide lane 0, one-entry queues, no scale | 17,420 | +473.9 | +45.8 | +850.8 | +8.8 | 0 | `make pnr UNIT=nrm` |
| head | H 2, 4 of 16 dot MACs, one embedding lane, no sampler or post-processing | 18,690 | +79.6 | +61.0 | +644.0 | +2.3 | 0 | `make pnr UNIT=head` |
| head_post | the row post-processing of head, whole | 10,629 | +700.9 | +45.4 | +932.8 | +15.7 | 0 | `make pnr UNIT=head_post` |
| rnd | 1 of 8 scale lanes, 32 of 84 alpha entries, no divider or quantize stage | 15,464 | +235.9 | +31.9 | +684.2 | +20.0 | 0 | `make pnr UNIT=rnd` |
| rnd_quant | the quantize stage of rnd, 2 of 8 lanes | 15,506 | +146.4 | +28.1 | +618.3 | +25.1 | 0 | `make pnr UNIT=rnd_quant` |
| tmx | 1 of 64 tile rows | 27,101 | +134.2 | +49.8 | +626.2 | +13.7 | 0 | `make pnr UNIT=tmx` |

`doc/verification.rst` (Netlist checks) gives each unit's `make pnr-ports` and `make pnr-xcheck` result.

## Known issues

| Item | Reason |
| --- | --- |
| Clock after layout | The full build meets 450 MHz after synthesis, and after layout each unit is timed alone at its layout size, with no layout of the whole engine (doc/verification.rst, Limits of the checks) |
| Layout sizes are not the product in every path | Tree nodes and wide selects fed only by removed lanes fold away, and split units lose the paths across the cut (doc/verification.rst, Limits of the checks) |
| Cut build synthesis | `make synth SYN_BUILD=cut` has not been run on this RTL, so the cut build has no synthesis figures |
| Sign-off runs on the release 1.0 RTL | `make accept`, `make synth`, `make pnr`, `make pnr-ports`, `make pnr-xcheck` and `make gate-test` have not run since csr, cmd, dma, spm, wld and tmx changed for two sessions (doc/verification.rst, Limits of the checks) |
| Acceptance and synthesis before the layout-only changes | The release 1.0 layout-only parameters and the move of the head post-processing were proved equivalent for ffn, nrm and the head dot, but not in full for rnd (314 of 19,146 signals unproven) or the whole head (doc/verification.rst, Equivalence of the later RTL) |
| Two-session figures not measured | The switch costs, the pair of cached-decode tokens and prefill busy with two sessions have no `make perf` job yet |
| Two-session properties not proved | Turn alternation, switch-only operations, the empty weight path at a switch and the parked context are concurrent assertions run in simulation, with no formal proof (doc/verification.rst, Limits of the checks) |
| Cycle checks with two rings | The testbench's cycle-exact model follows ring 0 alone, so the two-ring tests check the counters with `+busy_check` only (doc/verification.rst, Limits of the checks) |
| Both rings completing in one cycle | Reached only in the csr unit test, because two APB writes cannot line up the two completions at the top level (doc/verification.rst, Limits of the checks) |
| Soak of two sessions | 30 two-ring soak draws have run, with no long soak of the two-session RTL |
| Cover points of two sessions | The cover point list has no switch, reload, save or restore points yet |
| CI time of this tree | `.ci/run` passed on this tree only on a machine shared with other builds, so its wall and CPU time are not comparable with the targets |
| RMSNorm at D other than 128 | u = R(8·ΣX², H) + 4295 is our reading of the contract, which the model owners have not confirmed (doc/interface.rst, Arithmetic) |
| Acceptance at the maximum shape | Each logits row streams the 4 MiB embedding, so these jobs of `make accept` are cut short (doc/verification.rst, Limits of the checks) |
| Abort proof windows | The abort proofs are bounded and small, and aborts outside their windows rest on `sn_cmd_abort_chk` in simulation (doc/verification.rst, Limits of the checks) |
| Coverage of case items in functions | Verilator 5.052 records no hits on case items in functions evaluated from continuous assignments, so a few count as missed (doc/verification.rst, Coverage) |
| Requests that meet | Some meeting points of the interface specification have no test (doc/verification.rst, Limits of the checks) |
| Counter checks | High counter words are only read at zero, and some abort tests do not check the counters to the cycle (doc/verification.rst, Limits of the checks) |
| Spill proof and `sn_cmd` | Which operations write the F store and the K/V bank was read from the RTL, not proved (doc/verification.rst, Limits of the checks) |
| Spill and F store at the ports | An F store write only a few cycles early after a spill cannot be seen at the ports and rests on the proof (doc/verification.rst, Limits of the checks) |
| Model rules stricter than the specification | The model fixes SCORED after a late BAD_TOKEN and which of two faults is reported, where the interface specification leaves them open (doc/verification.rst, Limits of the checks) |
| K/V record checks | The expected K/V lines follow this engine's spill rules, which the interface specification does not fix (doc/verification.rst, Limits of the checks) |
| CI runs the coverage builds only | Plain and coverage builds were compared on the first 50 top-level tests only (doc/verification.rst, Limits of the checks) |
| Mutant run time | The eqy proof of mutant row 28 can run out of its 900 s on a heavily loaded machine (doc/verification.rst, Limits of the checks) |
| Table load time | The tables load one entry per cycle through a 16-beat queue at the start of every job (doc/architecture.rst, Table loader) |
