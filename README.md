# Sarria-NPU

Sarria-NPU is an integer inference engine for ternary-weight transformer
language models, bit-exact to the INT-C16 integer contract v1.1 at every shape
its descriptor allows (up to 12 layers, width 512, FFN 1,376, 16 heads of 32, a
vocabulary of 8,192 and a context of 256). The host posts job descriptors in a
ring over APB4, and the engine reads weights and tokens and writes logits,
tokens and completions over a 128-bit AXI4 master. Everything runs on one
clock, targeted at 450 MHz on ASAP7.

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
| `make formal` | SymbiYosys proof of the vector divider core against a restoring divider at 12-bit widths, and the same comparison in simulation over every 12-bit operand pair |
| `make mutants` | The mutant table, each row applied to a copy of the tree and run against its test |
| `make perf` | The performance measurements at the maximum shape (long, outside CI) |
| `make synth` | ASAP7 synthesis of the full build through OpenROAD-flow-scripts, with each unit mapped on its own, and post-synthesis timing at the slow corner (`SYN_BUILD=cut` for the cut build; outside CI, see Known issues) |
| `make pnr` | The stock OpenROAD flow unit by unit on the cut build, from one config and one SDC in `syn/pnr`, to detailed route, then a check of routing, router DRC, taps and setup and hold slack at the WC and BC corners (`UNIT=name` runs one; outside CI) |
| `make pnr-xcheck` | The synthesized netlist of one unit (`XCHECK_UNIT`, csr by default) started from X in Icarus, checking every control output is known after reset |

`.ci/run` installs what is missing, then runs `make lint test elab`,
`make coverage`, `make formal` and `make mutants`. Test inputs that the project writes are in
`dv/tests/cases/`. Large images are generated at test time under `build/`.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Logits and tokens equal to the model | every one | every one in the top-level list | `make test` |
| Array busy in BitLinear cycles, prefill at T=256 and the maximum shape | at least 70% | 95.9% (4,743,168 of 4,944,768 cycles) | `make perf` (`prefill_max_t256`) |
| Cycles of a cached decode token over its bytes at 16 per cycle, maximum shape, 150-cycle memory, full window of 256 | at most 1.25 | 1.09 (1,184,866 cycles for 17,460,016 bytes) | `make perf` (`decode_max_w256_gen2_kv` less `decode_max_w256_gen1_kv`) |
| The same at a window of 9 | at most 1.25 | 1.07 (940,913 cycles for 14,059,312 bytes) | `make perf` (`decode_max_gen2_kv` less `decode_max_gen1_kv`) |
| Abort to idle with the status written | 2,000 cycles | at most 149 cycles after the ABORT write in the abort tests | `make test` (`abort_*`) |
| Read stream, 150-cycle latency, no backpressure | 16 bytes per cycle | 0.998 beats per cycle | `make unit UNIT=dma` |
| Attention of one row at position 255, H=16 | about 2,200 cycles | 2,236 cycles | `make unit UNIT=att` |
| RTL lines covered by the top-level list and unit tests | 90% | 98.3% (3,516 of 3,578), no exclusions | `make coverage` |
| RTL branches covered | 90% | 96.6% (1,741 of 1,803), no exclusions | `make coverage` |
| Cover points of the test plan | every one | 21 of 21 | `make coverage` |
| Mutants | every row killed, proved equivalent or waived with a reason (at most two) | 30 rows: 28 killed, 1 proved equivalent by eqy, 1 waived | `make mutants` |
| Worst setup slack after synthesis, full build, WC corner, 2,220 ps clock (450 MHz) | at least 0 | +373 ps, no failing endpoint (2.69 million cells, 171 macros), run before the last RTL edits of this tree (the epilogue beat carried as one `epi_beat_t` in `sn_epi_if` and a counter reset in `sn_cmd_job`) | `make synth` |
| The same for the cut build | at least 0 | +464 ps, no failing endpoint (3.06 million cells, 49 macros) | `make synth SYN_BUILD=cut` |
| Unit place and route, cut build, WC and BC corners | every unit routed with no DRC and no negative slack | csr passes (setup +123 ps, hold +17.5 ps); see Known issues for the rest | `make pnr UNIT=csr` |

The `make perf` figures and the abort figure were taken before the last
changes to status counting and spill issue. The abort tests still check the
2,000-cycle bound on every run, and `make perf` was not repeated.

The decode figure is the difference between a job of one step and a job of two
steps with the same cached prefill, so it holds the second step alone. At the
full window the step runs about 30,000 cycles further above its byte time than
at a window of 9. That is close to twelve attentions over 256 positions, which
do not overlap the weight stream, but the split is inferred from the counters
and was not measured on its own.

## Known issues

| Item | Reason |
| --- | --- |
| Clock after layout | The 450 MHz figures are after synthesis only. A full `make synth` took 56 minutes, and an earlier run was killed for lack of memory when other flows ran beside it. The worst paths are in `sn_spm` (X bank read data) and `sn_tmx` (first adder level of the dot product). Timing after placement and routing exists only for the units in the next row |
| Place and route | `make pnr` passes for csr only. cmd routes with no DRC but fails setup by 143 ps at WC on a path from port to port (`dma_ctl.wr_idle` to `op_spm.valid` through `sn_cmd_layer`), and dma fails by 296 ps after global route on `ctl.flush` to the write clients' ready outputs, because the unit SDC gives each side of a unit port half the cycle. Both are paths inside `sn_top`, which meets timing after synthesis. They need a register on the handshake or unit port budgets taken from `sn_top`. rope's detailed route was killed twice for lack of memory on this 24 GiB machine, and ffn, nrm, rnd, wld, tmx, att, head and spm were not run |
| Netlist checks | Only the csr netlist has been through `make pnr-xcheck`. The synthesized full netlist has not run a top-level test |
| RMSNorm at D other than 128 | The contract writes u = 2 ΣX² + 4295 for the reference width and the engine and model follow it at every D. Whether the customer's tools scale the 2 with D is not confirmed (`doc/design_review.rst`, row 10) |
| Table load time | The job's tables load one entry per cycle through a 16-beat queue, about 28,000 cycles at 150 cycles of latency per job |
