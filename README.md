# Sarria-NPU

Sarria-NPU is an integer inference engine for ternary-weight transformer
language models, bit-exact to the INT-C16 integer contract v1.1 at every shape
its descriptor allows (up to 12 layers, width 512, FFN 1,376, 16 heads of 32, a
vocabulary of 8,192 and a context of 256). The host posts job descriptors in a
ring over APB4, and the engine reads weights and tokens and writes logits,
tokens and completions over a 128-bit AXI4 master. Everything runs on one
clock, targeted at 450 MHz on ASAP7.

This tree adds batched jobs, two sequences on one weight stream, to release
1.1 with its two interleaved sessions. Each figure below names the run that
measured it and the RTL it ran on. The sign-off runs of batched jobs
(performance, synthesis, acceptance, most layouts and the netlist tests) have
not been made yet and are listed under Known issues.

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
- Batched greedy and sampled generation (modes 3 and 4): two sequences of
  one model in one job, each with its own prompt, count, window, cache and
  buffers, run in lockstep through every layer so that each weight tile and
  each embedding beat serves both. A sequence that ends drops out and the
  other goes on. Each sequence's logits and tokens equal those of its own job
  run alone, and the status names the sequence a fault came from.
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
| Logits, tokens and status equal to the model | every one | 604 of 604 top-level tests, 103 of them with batched jobs and 74 with jobs on both rings | `make test COVERAGE=1` |
| Acceptance at four shapes up to the maximum, and a pair of sessions | every logit and token | 21 of 21 tests, one of them with jobs on both rings | `make accept`, two-session RTL |
| Array busy in BitLinear cycles, prefill at T=256, maximum shape, ring 1 idle | at least 70% | 95.9% | `make perf`, two-session RTL |
| Cached decode token over its bytes at 16 per cycle, maximum shape, window 256, ring 1 idle | at most 1.25 | 1.09 | `make perf`, two-session RTL |
| The same at a window of 9 | at most 1.25 | 1.07 | `make perf`, two-session RTL |
| Switch between two cached-decode sessions of one model, maximum shape | at most 1,000 cycles per switch | 370 cycles with layer switching, 41 without | `make perf`, two-session RTL |
| One switch at a layer start of a T=256 prefill | save and restore bytes/16 plus 1,000 cycles (41,960) | 41,816 cycles | `make perf`, two-session RTL |
| A pair of cached-decode tokens, one per session, over their bytes at 16 per cycle | at most 1.25 | 1.07 | `make perf`, two-session RTL |
| Array busy in BitLinear cycles, two T=256 prefills interleaved | at least 70% | 95.9% | `make perf`, two-session RTL |
| Abort to idle with the status written | at most 2,000 cycles | 536 cycles, worst of the aborts measured in 217 tests (178 for a ring 1 job, 298 for a batched job) | `make test COVERAGE=1` |
| Read stream, 150-cycle latency, no backpressure | 16 bytes per cycle | 0.998 beats per cycle | `make unit UNIT=dma` |
| Attention of one row at position 255, H=16 | about 2,200 cycles | 2,236 cycles | `make unit UNIT=att` |
| RTL lines and branches covered | 90% each | 98.1% of 4,587 lines, 96.8% of 2,438 branches, no exclusions | `make test COVERAGE=1`, `make coverage-report` |
| Cover points of the test plan | every one | 49 of 49 | `make test COVERAGE=1`, `make coverage-report` |
| Formal proofs at small sizes, and planted bugs | every task passes, every bug is caught | 56 of 56 tasks, 33 of 33 bugs | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 36 killed, 1 equivalent, 2 waived | `make mutants` |
| Clean `.ci/run`, eight cores, empty HOME and cache | 30 minutes wall, 160 minutes CPU | 18.0 minutes, 121 CPU minutes, on an otherwise idle machine | `.ci/run` |
| Worst setup slack after synthesis, full build, WC, 2,220 ps | at least 0 | +200.6 ps, no failing endpoint | `make synth`, two-session RTL |
| Unit layout at WC and BC | no DRC, no negative slack | spm passes on this tree's RTL, csr, cmd, tmx and wld on the two-session RTL, and 12 pieces on release 1.0 (Place and route) | `make pnr` |

The single-session decode figures are the difference between a job of one
step and one of two with the same cached prefill, so they hold the second
step alone. Each two-session switch figure compares the interleaved jobs with
the same two jobs run one after the other, and the decode switch divides the
difference between two step counts by the difference in switches, so the
prompt prefills cancel (doc/verification.rst, Performance and acceptance).

## Place and route

`make pnr` lays each unit out alone on ASAP7 at 2,220 ps, a unit past about
20,000 cells at the reduced size that `syn/pnr/config.mk` gives it, and six
blocks apart from their parents. Slack is in ps after detailed route, and
every net is routed with a tap in every row. spm was laid out on the RTL of
this tree. csr, cmd, tmx and wld were laid out on the two-session RTL. wld has
changed since only in a constant source tag, while cmd and tmx have gained
batched jobs. The other rows ran on release 1.0. Of those pieces, head, its
split pieces, att and rope have since changed for batched jobs, and the others
differ only in the shared package and interfaces, which gained constants and
signals that those pieces do not use. dma has no layout on its two-session or
batched RTL, and its release 1.0 row is gone (Known issues).

| Unit | Size laid out | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| csr | cut build | 3,353 | +95.9 | +23.8 | +284.6 | +22.2 | 0 | `make pnr UNIT=csr` |
| cmd | cut build (C 32, H 4, F 336, P_ROPE 32) | 28,340 | +158.4 | +31.8 | +631.5 | +43.8 | 0 | `make pnr UNIT=cmd` |
| tmx | 1 of 64 tile rows | 29,083 | +86.8 | +99.7 | +596.0 | +20.2 | 0 | `make pnr UNIT=tmx` |
| wld | 2 of 8 slots, 1 of 4 banks | 23,066 | +217.0 | +68.2 | +661.8 | +16.0 | 0 | `make pnr UNIT=wld` |
| spm | C 16, 1 of 8 vector lanes, no K/V bank | 32,010 | +70.7 | +70.3 | +548.3 | +21.2 | 0 | `make pnr UNIT=spm` |
| nrm_scale | the RMS scale of nrm, whole | 14,043 | +399.4 | +39.0 | +959.4 | +23.4 | 0 | `make pnr UNIT=nrm_scale` |
| rnd_vdiv | the vector divider of rnd, 1 of 8 lanes | 13,171 | +241.3 | +24.0 | +709.5 | +25.5 | 0 | `make pnr UNIT=rnd_vdiv` |
| att | one head of four lanes, 20% utilization | 30,914 | +115.7 | +58.8 | +442.9 | +6.5 | 0 | `make pnr UNIT=att` |
| head_sample | the sampler of head, whole, 20% utilization | 27,598 | +69.6 | +25.5 | +652.0 | +40.6 | 0 | `make pnr UNIT=head_sample` |
| spm_kv | the K/V bank of spm, C 16, 32 of 128 codes of a line | 23,764 | +51.1 | +102.3 | +444.9 | +31.4 | 0 | `make pnr UNIT=spm_kv` |
| rope | 2 of 8 lanes, 30 ps hold repair margin | 22,189 | +216.3 | +63.3 | +653.3 | +14.2 | 0 | `make pnr UNIT=rope` |
| ffn | lane 4 of 8, one SIGMOID copy | 17,261 | +155.3 | +12.3 | +636.9 | +16.9 | 0 | `make pnr UNIT=ffn` |
| nrm | scan lanes 0 and 1, divide lane 0, one-entry queues, no scale | 17,420 | +473.9 | +45.8 | +850.8 | +8.8 | 0 | `make pnr UNIT=nrm` |
| head | H 2, 4 of 16 dot MACs, one embedding lane, no sampler or post-processing | 18,690 | +79.6 | +61.0 | +644.0 | +2.3 | 0 | `make pnr UNIT=head` |
| head_post | the row post-processing of head, whole | 10,629 | +700.9 | +45.4 | +932.8 | +15.7 | 0 | `make pnr UNIT=head_post` |
| rnd | 1 of 8 scale lanes, 32 of 84 alpha entries, no divider or quantize stage | 15,464 | +235.9 | +31.9 | +684.2 | +20.0 | 0 | `make pnr UNIT=rnd` |
| rnd_quant | the quantize stage of rnd, 2 of 8 lanes | 15,506 | +146.4 | +28.1 | +618.3 | +25.1 | 0 | `make pnr UNIT=rnd_quant` |

`doc/verification.rst` (Netlist checks) gives each unit's `make pnr-ports` and `make pnr-xcheck` result.

## Known issues

| Item | Reason |
| --- | --- |
| Clock after layout | The full build meets 450 MHz after synthesis, and after layout each unit is timed alone at its layout size, with no layout of the whole engine (doc/verification.rst, Limits of the checks) |
| Layout sizes are not the product in every path | Tree nodes and wide selects fed only by removed lanes fold away, and split units lose the paths across the cut (doc/verification.rst, Limits of the checks) |
| Cut build synthesis | `make synth SYN_BUILD=cut` has not been run on this RTL, so the cut build has no synthesis figures |
| Layout of the changed units | dma has no layout on its two-session or batched RTL, and cmd, tmx, head with its split pieces, att and rope have none on their batched RTL. `make pnr-ports` and `make pnr-xcheck` were run again for tmx only, on its two-session RTL (doc/verification.rst, Layout results) |
| Two-session proofs | The turn rules are proved on the scheduler alone, while the parked context on the whole of `sn_cmd` and the parked abort are bounded checks with answer times fixed by their harnesses. `a_switch_ops_only` rests on an induction on `sn_cmd` with a fixed one-layer shape and modelled units, and no bounded run with free inputs reaches a switch there (doc/verification.rst, Limits of the checks) |
| Prefill switch margin | The switch at a layer start of a T=256 prefill meets its limit by 144 cycles only with the 204 cycles that the serial comparison job spends on ring 1's descriptor, and would miss by about 60 without them. The restore waits for each 64-row block before reading the next (doc/verification.rst, Limits of the checks) |
| Abort tests in one-cycle switch steps | The `switch_abort_` tests reach their switch states only at the default timing, so a change of timing can move an abort out of its state, which the coverage report then shows as a missed cover point (doc/verification.rst, Coverage) |
| Gate test with one ring | The gate-level test runs jobs on ring 0 only, so the second ring of the cmd netlist only idles (doc/verification.rst, Synthesized units in the top-level test) |
| Equivalence of mutants with a reset-value change | eqy passed a partition of the waived row 39 whose flops differ for one cycle after reset, which a plain Yosys `sat` run shows apart, so eqy proofs stand here only for combinational changes such as row 28 (doc/verification.rst, Mutants) |
| Cycle checks with two rings | The testbench's cycle-exact model follows ring 0 alone, so the two-ring tests check the counters with `+busy_check` only (doc/verification.rst, Limits of the checks) |
| Both rings completing in one cycle | Reached only in the csr unit test, because on this engine a second status write goes out at least 6 cycles after the first one's response (doc/verification.rst, Limits of the checks) |
| Soak of two sessions | 300 two-ring draws passed (seeds 51 and 52) before batching was merged, and none since. The draws use no shared buffers (doc/verification.rst, Soak) |
| CI time | A clean `.ci/run` of this tree took 18.0 minutes and 121 CPU minutes, inside both targets, but an earlier clean run of the batched tree on an idle machine of the same kind took 33.7 minutes and 227 CPU minutes, above both, so the margin depends on the machine (doc/verification.rst, Continuous integration) |
| RMSNorm at D other than 128 | u = R(8·ΣX², H) + 4295 is our reading of the contract, which the model owners have not confirmed (doc/interface.rst, Arithmetic) |
| Acceptance at the maximum shape | Each logits row streams the 4 MiB embedding, so these jobs of `make accept` are cut short (doc/verification.rst, Limits of the checks) |
| Abort proof windows | The abort proofs are bounded and small, and aborts outside their windows rest on `sn_cmd_abort_chk` in simulation (doc/verification.rst, Limits of the checks) |
| Coverage of case items in functions | Verilator 5.052 records no hits on case items in functions evaluated from continuous assignments, so a few count as missed (doc/verification.rst, Coverage) |
| Requests that meet | Batched jobs with overlapping buffers of their two sequences, a sequence block that overlaps the ring and ABORT on a batched job's token writes have no test, and the faults and aborts of batched jobs run on one ring only (doc/verification.rst, Batched jobs) |
| Sign-off of batched jobs | `make perf` (batched decode, one weight stream, batched prefill, switch with batched sessions), `make synth`, `make accept` with batched jobs and `make gate-test` of cmd and head have not been run on this RTL. The release 1.1 rows of Measured results for `make perf`, `make accept` and `make synth` were measured on the two-session RTL. Modes 0 to 2 keep their cycle counts in the top-level tests that check them to the cycle |
| Proofs, mutants and cover points of batched jobs | Slot isolation, the two head rows in step and a dropped sequence are checked by concurrent assertions in simulation only, with no formal task or planted bug. The scheduler and sequencer proofs run jobs of one sequence, so a batched save and restore is checked in simulation only. No mutant row has been drawn over the batched RTL, and the cover points of batched jobs are not in the test plan's list |
| Cycle checks of batched jobs | Batched jobs have no cycle model. Their tests check CNT_BUSY exactly only when every job ends OK, and CNT_BITLINEAR as a range (doc/verification.rst, Batched jobs) |
| Model rules of batched jobs | The model fixes which sequence's token counts when a write or random word read of one sequence fails, and the burst of an E8 row read, where the interface specification leaves them open (doc/verification.rst, Batched jobs) |
| Head area | The second set of MAC lanes, argmax, top-40 list and logit queue nearly double sn_head and grow its sampler by about 60% in a generic synthesis, and the head_sample layout build keeps 8 of the 40 entries of the second list |
| Counter checks | High counter words are only read at zero, and some abort tests do not check the counters to the cycle (doc/verification.rst, Limits of the checks) |
| Spill proof and `sn_cmd` | Which operations write the F store and the K/V bank was read from the RTL, not proved (doc/verification.rst, Limits of the checks) |
| Spill and F store at the ports | An F store write only a few cycles early after a spill cannot be seen at the ports and rests on the proof (doc/verification.rst, Limits of the checks) |
| Model rules stricter than the specification | The model fixes SCORED after a late BAD_TOKEN and which of two faults is reported, where the interface specification leaves them open (doc/verification.rst, Limits of the checks) |
| K/V record checks | The expected K/V lines follow this engine's spill rules, which the interface specification does not fix (doc/verification.rst, Limits of the checks) |
| CI runs the coverage builds only | Plain and coverage builds were compared on the first 50 top-level tests only (doc/verification.rst, Limits of the checks) |
| Mutant run time | The eqy proof of mutant row 28 can run out of its 900 s on a heavily loaded machine (doc/verification.rst, Limits of the checks) |
| Faults across a reset under traffic | A one-shot error of `errors.txt` is not restored by the reset of `+reset_at`, and the byte limits count the runs before and after it, so a test that combines them needs an error file and limits of its own (doc/verification.rst, Limits of the checks) |
| Table load time | The tables load one entry per cycle through a 16-beat queue at the start of every job (doc/architecture.rst, Table loader) |
