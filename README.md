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
of the contract, and confirmation by the model owners is outstanding.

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
  arrays, the ordering and counting rules of both DMA paths, and abort
  progress (bounded), each also a concurrent assertion in simulation.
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
| `dv/formal/` | Divider equivalence proof and its simulation twin |
| `dv/coverage/` | Coverage report script, cover points and exclusions |
| `dv/tests/` | Top-level and performance test lists, runner, `cases/` for inputs written here |
| `dv/gate/` | Wrapper generator and test list for the top-level test on a unit netlist |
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
| `make coverage` | Every test built with line and user coverage, merged, checked against 90% of lines and branches and the cover points in `dv/coverage/cover_points.txt` |
| `make formal` | Every task of every `dv/formal/*.sby` (the divider, `sn_fifo`, the spill guard of `sn_spm`, both `sn_dma` paths, abort progress) must pass, every deliberate test bug in `dv/formal/planted.tsv` must make its task fail, and the divider comparison runs in simulation over every 12-bit operand pair |
| `make mutants` | The mutant table, each row applied to a copy of the tree and run against its test |
| `make perf` | The performance measurements at the maximum shape (long, outside CI) |
| `make accept` | The customer's acceptance jobs of `dv/tests/accept_tests.txt` at the reference shape and three synthetic shapes up to the maximum (long, outside CI; `JOBS` sets the workers) |
| `make synth` | ASAP7 synthesis of the full build through OpenROAD-flow-scripts, with each unit mapped on its own, and post-synthesis timing at the slow corner (`SYN_BUILD=cut` for the cut build; outside CI, see Known issues) |
| `make pnr` | The stock OpenROAD flow unit by unit on the cut build, from one config and one SDC in `syn/pnr`, to detailed route, then a check of routing, router DRC, taps and setup and hold slack at the WC and BC corners (`UNIT=name` runs one; outside CI) |
| `make pnr-ports` | The synthesized unit (`UNIT=name`) timed in OpenSTA for paths from an input port to an output port, failing on any path missing from `syn/pnr/port_paths.txt` or slower than its budget (outside CI) |
| `make pnr-xcheck` | The synthesized netlist of one unit (`XCHECK_UNIT`, csr by default) started from X in Icarus, checking every control output is known after reset |
| `make gate-test` | The short reference-shape top-level test of `dv/gate/gate_tests.txt` on the cut build, with one unit's synthesized netlist in place of its RTL, for each unit of `GATE_UNIT` in turn (csr, cmd, dma and wld by default; outside CI) |

`.ci/run` installs what is missing, then runs `make lint test elab`,
`make coverage`, `make formal` and `make mutants`. Test inputs that the project writes are in
`dv/tests/cases/`. Large images are generated at test time under `build/`.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Logits and tokens equal to the model | every one | every one in the top-level list (266 tests), with write strobes and K/V records also checked | `make test` (the list was run in four parts with `run_top.py -j 2`) |
| Acceptance at the reference shape and three synthetic shapes up to the maximum | every logit and token | 18 of 18 jobs at the four shapes pass in the last whole run, and `acc_max_score_c64`, added since, passes on its own. `acc_max_score_c256` has not run (see Known issues) | `make accept` |
| Array busy in BitLinear cycles, prefill at T=256 and the maximum shape | at least 70% | 95.9% (4,743,168 of 4,944,768 cycles) | `make perf` (`prefill_max_t256`) |
| Cycles of a cached decode token over its bytes at 16 per cycle, maximum shape, 150-cycle memory, full window of 256 | at most 1.25 | 1.09 (1,184,944 cycles for 17,460,016 bytes) | `make perf` (`decode_max_w256_gen2_kv` less `decode_max_w256_gen1_kv`) |
| The same at a window of 9 | at most 1.25 | 1.07 (940,991 cycles for 14,059,312 bytes) | `make perf` (`decode_max_gen2_kv` less `decode_max_gen1_kv`) |
| Abort to idle with the status written | 2,000 cycles | checked on every abort of the top-level list by `sn_cmd_abort_chk`; the largest time was not recorded on this tree | `make test` (`abort_*`) |
| Read stream, 150-cycle latency, no backpressure | 16 bytes per cycle | 0.998 beats per cycle | `make unit UNIT=dma` |
| Attention of one row at position 255, H=16 | about 2,200 cycles | 2,236 cycles | `make unit UNIT=att` |
| RTL lines covered by the top-level list and unit tests | 90% | 98.1% of 3,666, no exclusions | `make coverage` |
| RTL branches covered | 90% | 96.4% of 1,818, no exclusions | `make coverage` |
| Cover points of the test plan | every one | 23 of 23 | `make coverage` |
| Formal proofs at small sizes (ordering, ownership, nothing lost or duplicated, bounded progress) | every task passes and every deliberate test bug fails its task | 22 of 22 tasks pass in six groups (divider, FIFO, spill guard, DMA read path, DMA write path, abort progress), and 17 of 17 deliberate test bugs fail their task | `make formal` |
| Mutants | every row killed, proved equivalent or waived with a reason (at most two) | 30 rows: 28 killed, 1 proved equivalent by eqy, 1 waived | `make mutants` |
| Worst setup slack after synthesis, full build, WC corner, 2,220 ps clock (450 MHz) | at least 0 | +373 ps, no failing endpoint (2.69 million cells, 171 macros), from an earlier tree. It predates the RMSNorm division, the one-beat epilogue interface, the registered unit boundaries and the fetch fault fix, and was not repeated | `make synth` |
| The same for the cut build | at least 0 | +464 ps, no failing endpoint (3.06 million cells, 49 macros), from the same earlier tree | `make synth SYN_BUILD=cut` |
| Unit place and route, cut build, WC and BC corners | every unit routed with no DRC and no negative slack | csr passes (setup +123 ps, hold +17.5 ps); see Known issues for the rest | `make pnr UNIT=csr` |

The `make perf` and `make accept` figures are from this tree's RTL. All but three of those runs had the spill ownership checker as it was before its read counter was widened. The two full-window decode runs and `acc_max_kv_slide` stopped there on a false failure of that checker at 64 rows of 16 heads, and they were run again after the fix with the RTL unchanged.

The decode figure is the difference between a job of one step and a job of two
steps with the same cached prefill, so it holds the second step alone. At the
full window the step runs about 30,000 cycles further above its byte time than
at a window of 9. That is close to twelve attentions over 256 positions, which
do not overlap the weight stream, but the split is inferred from the counters
and was not measured on its own.

## Known issues

| Item | Reason |
| --- | --- |
| Clock after layout | The 450 MHz figures are after synthesis only and come from an earlier tree (see Measured results). `make synth` was not run on this tree. Timing after placement and routing exists only for csr |
| Place and route | `make pnr` passes for csr only. The two port-to-port paths that failed cmd and dma at unit level are now registered (`sn_cmd_layer` takes `wr_idle` through a flop, and `sn_dma` keeps `flush` off the client readies and arbitrates write requests of the previous cycle), but cmd and dma were not laid out again. A wld run on the earlier tree was stopped in global route with -968 ps of setup slack at `dma_rd.req_addr`, before its operation handshake was registered. rope, ffn, nrm, rnd, tmx, att, head and spm were not run |
| Unit sizes for layout | Synthesized alone in the cut build (the synthesis step of `make pnr-ports`), csr has 2,342 cells, cmd 15,570, dma 49,484, wld 47,296, nrm 90,340, ffn 95,330, head 97,844 and spm 497,061. rope, rnd, att and tmx were not counted. Every unit but csr and cmd is past 40,000 cells, so its layout needs the reduced sizes of a layout-only build. spm has them (`SN_LAYOUT_spm` in `syn/pnr/config.mk`) and synthesizes at that size to 54,943 cells, 8,053 flops and 16 macros, still above 40,000 cells. It has not been laid out |
| Cut build larger than the full build | `make synth` counted 3.06 million cells in the cut build against 2.69 million in the full one, because the RAM wrapper mapped only arrays over 4,096 bits to macros. The wrapper now decides by the array's size in the full build, which cuts the wrapper's flop bits of the cut build from 99,540 to 15,572 (19,584 in the full build, unchanged) and raises its macros from 49 to 89. These are counts of the elaborated arrays. The cut build has not been synthesized again |
| Port paths | `make pnr-ports` passed for csr, cmd, dma, wld, nrm, ffn and head on the tree before the one-beat epilogue change. spm passes at its layout size, with no pair left after its client readies were registered. rope and rnd could not be read by the flow before that change and were not run after it, and att and tmx were not run. The budgets listed for nrm and ffn (222 ps) are a tenth of the cycle and were not taken from the timing of `sn_top` |
| Netlist checks | Only the csr netlist and the spm netlist at its layout size have been through `make pnr-xcheck`. No synthesized netlist has run a top-level test |
| RMSNorm at D other than 128 | The rule u = R(8·ΣX², H) + 4295 is settled in the specification and built in the model and in `sn_nrm` (`doc/design_review.rst`, rows 10 and 12). It is this block's reading of the contract, and its confirmation by the model owners is outstanding |
| Acceptance at the maximum shape | Each logits row streams the 4 MiB embedding, so the maximum-shape jobs of `make accept` are cut short. Greedy generation and cached decode slide once and the sampled jobs run 3 steps from an 8-token prompt. Scoring at C = 256 (`acc_max_score_c256`, 256 rows from one window, about 80M cycles) is in the list but has not run, because at the 9,800 cycles a second measured on the loaded machine it needs about 2.3 hours. Scoring with the maximum image ran at C = 64 (`acc_max_score_c64`, windows ending at 64 and 80, passed) and C = 16 |
| Abort proof windows | The abort proof of `make formal` is bounded and small: C 4, H 1, a slave that answers at once (or within 1 and 2 cycles for aborts in the descriptor fetch), aborts after the descriptor only in steps 12 and 13, aborts in the fetch up to step 12, and flushes of `sn_dma` up to step 6. No abort inside the job loop falls in its window, so the 2,000-cycle figure rests on the simulation checker `sn_cmd_abort_chk` |
| Table load time | The job's tables load one entry per cycle through a 16-beat queue, about 28,000 cycles at 150 cycles of latency per job |
