# Chaozhou-NPU

Chaozhou-NPU is a block-scaled (MX) matrix and vector subsystem in SystemVerilog for phone and laptop SoCs. The host posts 64-byte job descriptors to rings in DRAM. The command unit fetches them, orders them with semaphores and fences, and dispatches them to five engines: DMA load, DMA store, matrix, quantizer and vector unit. Every engine works out of a banked scratchpad, and only the DMA talks to DRAM. A written specification defines every output bit: block products are exact, each block sum is rounded once into an FP32 accumulator, and blocks are added in K order.

```
            AXI4-Lite                          AXI4 manager (512 or 256 bits)
                |                                        |
      +---------+----------+                   +---------+---------+
      |        cmd         |--- descriptor ----|        dma        |
      | rings, semaphores, |    fetch and      | load and store    |
      | dispatch, regs,    |    completions    | engines, packing, |
      | interrupts         |                   | transpose buffer  |
      +--+-----+-----+--+--+                   +---------+---------+
         |jobs |     |  |                                |
         v     v     v  v                                |
      +-----+ +---+ +---+                                |
      | opf | |qnt| |vpu|                                |
      +--+--+ +-+-+ +-+-+                                |
         |      |     |                                  |
      +--v--+   |     |                                  |
      | dpe |   |     |                                  |
      | 8x8 |   |     |                                  |
      +--+--+   |     |                                  |
      +--v--+   |     |                                  |
      | acc |   |     |                                  |
      +--+--+   |     |                                  |
         |      |     |                                  |
      +--v------v-----v----------------------------------v--+
      |  spm: element banks, scale banks, bank arbiter      |
      +-----------------------------------------------------+
      pwr: clock gates per unit, idle detect, Q-Channel
```

There are two builds of one RTL source. The large one (`czn_npu_large`) has an 8x8 grid of dot-product engines (2,048 MXFP8 MACs per cycle), a 1 MiB scratchpad in 32 banks and a 512-bit AXI port. The small one (`czn_npu_small`) has a 4x4 grid, 256 KiB in 16 banks and a 256-bit port.

## Features

| Feature | State |
|---|---|
| Four prioritized descriptor rings, 16 semaphores, fences, completion queues with a host read index, halt, resume with error count, abort, a ring tail that may move back only over descriptors not yet fetched, interrupts, AXI4-Lite registers (cmd) | working at unit and top level |
| AXI4 DMA: 4-D strided and 2-D transposed moves, FP6 and FP4 packing, 16 bursts in flight, interleaved read data, per-job SLVERR and DECERR handling (dma) | working at unit and top level; transposed jobs at 0.57 to 0.71 of the AXI rate for tiles of full rows, far less for short rows such as scale tables |
| Scratchpad of 32 or 16 banks with eleven ports, each behind a two-entry request queue with a registered ready and a grant pulse, and an arbiter that ranks the queue heads in one total order, gives the operand fetch precedence only while it is urgent, and has proved wait bounds of 21 cycles at the head and 43 from a push (spm) | working at unit and top level |
| MX GEMM over every pair of E4M3, E5M2, E2M3, E3M2, E2M1 and MXINT8, E2M1 dual rate, MXINT8 quarter rate, bias, FP32 or BF16 output, operands decoded once per grid row and column (opf, dpe, acc) | working at unit and top level, bit-exact against the reference model |
| Quantizer to MX along rows, columns or both in one pass, at one source word pair per cycle (qnt) | working at unit and top level; the rates hold while no port, the quantizer's own included, meets one of its ports on its banks ([doc/performance.rst](doc/performance.rst)) |
| Vector unit: 32 FP32 or 64 BF16 lanes at one instruction per cycle, pipelined exp2, reciprocal and reciprocal square root at 8 results per cycle, reductions at one per 8 cycles, microprogram memory (vpu) | working at unit and top level |
| 2:4 structured sparsity on MX weights: a GEMM's B operand compressed to two of every four K positions with a metadata word per block, for every format pair at twice the dense rate (4,096 dense-equivalent MXFP8 MACs per cycle on the large build, E2M1 by E2M1 at its dual rate), sparse and dense GEMMs back to back in the grid (opf, dpe, acc) | working at unit and top level on both builds, bit-exact against the reference model, which is itself checked against the dense GEMM of the decompressed weights |
| Pruning quantizer: 2:4 pruning along rows before the maxima, a compressed row output with its metadata and the dense pruned column output in one pass (qnt) | working at unit and top level on both builds; a BF16 source with the row output runs at 0.89 source pairs per cycle |
| Training step of a two-layer MLP (forward, data and weight gradients through the quantizer's other axis, Adam in FP32) as one job graph, dense and with a 2:4 sparse first weight | bit-exact against the model on both builds |
| Clock gates per unit and the Q-Channel handshake (pwr) | working at unit and top level |

The numerics follow the Microscaling (MX) block of *Microscaling Data Formats for Deep Learning* (Rouhani et al., 2023), with the element encodings of ml-dtypes. Every number and rule is in `doc/`: the ports, registers and descriptors in [doc/interface.rst](doc/interface.rst), the numerics in [doc/specification.rst](doc/specification.rst), the vector unit in [doc/vector_unit.rst](doc/vector_unit.rst).

## Running the checks

```
make lint test elab
```

CI (`.ci/run`) first installs the Python packages into `build/venv`, then runs `make -k ci`, which holds every proof (`make formal`), all mutants (`make mutants`), line and branch coverage (`make coverage`) and these three in one make run, so that the jobs of all six steps share the cores, the longest first. The summaries follow in that order, and the test summary is the last line. A whole run from a clean checkout took 29 minutes on 8 cores, with 12,831 s of processor time, which puts it at about 107 minutes on 2 cores ("CI time" in [doc/known_issues.rst](doc/known_issues.rst)). `make test-<bench>` runs one bench. Other targets run outside CI: `make perf`, `make synth-<unit>`, `make synth`, `make netlist`, `make power` and `make pnr` (the layout runs unit by unit, see [doc/results.rst](doc/results.rst)). A release also passes these checks:

- `make pnr`, the layout of each unit with its checks and equivalence proof
- `make synth`, synthesis of both builds at 400 MHz with their path reports: the small build flat (`make synth-czn_npu_small`), and the large build unit by unit, linked and timed whole (`make synth-czn_npu_large_linked`). The flat run of the large build (`make synth-czn_npu_large`) needs more memory than the 24 GiB of our machines, so it is not part of the release
- `make netlist` and `make power` on the small build's netlist
- `make perf-release`, the utilization figures of the full 512x512x512 GEMM (dense from DRAM, dense with the scratchpad streams, sparse from DRAM), with their cases generated in `build/`
- `make test-release`, the large-build top-level cases that do not fit in CI (`dv/top_large/cases_release`), with the model regenerating and comparing their committed cases

Results and logs go to `build/`. The tools behind each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Measured results

Both whole builds meet 400 MHz: the small build synthesized flat, the large build linked from its units. The netlist runs pass, and both energy targets are met. The grid stays above 95% beside full-rate DMA streams, but the DMA then keeps about 83% of its rate against a target of 95%. That miss, and everything else that is still open, is listed in [doc/known_issues.rst](doc/known_issues.rst). The utilization figures of `make perf-release` come from the RTL in the tree, and the other `make perf-*` runs from earlier RTL ([doc/performance.rst](doc/performance.rst)).

| Result | Figure | Make target |
|---|---|---|
| Tests: the model's own tests, 17 unit benches over their 58 seeds, 73 small-build and 32 large-build top-level runs (164 runs) | 159 pass; the three vector unit seeds (latency-inclusive rate checks), `quant_rate_e2m1_shared` (BF16 to E2M1 with its outputs on the source's banks) and `dma_transpose_store` (32-row stores of 2- and 1-byte elements) are known failures ([doc/known_issues.rst](doc/known_issues.rst)) | `make test` |
| Large-build top-level cases run before a release (29 runs and the regeneration of their cases) | all pass | `make test-release` |
| GEMM utilization, 512x512x512 MXFP8 from DRAM at 80 cycles (target 80%) | 94.01% | `make perf-dram PERF_SIZE="512 512 512"` (in `make perf-release`) |
| GEMM utilization with operands in the scratchpad while the DMA streams, and the DMA's rate against the same streams with the grid idle (targets 95% each) | 99.32% at 256x256x512, with the DMA at 0.758 beats per cycle each way against 0.992 idle (82.7%); 99.69% at 512x512x512, with the DMA at 0.819 against 0.992 (82.6%); so the DMA target is missed ([doc/known_issues.rst](doc/known_issues.rst)) | `make perf-spm` (and `PERF_SIZE="512 512 512"` in `make perf-release`) |
| Sparse GEMM utilization, 512x512x512 MXFP8 with B 2:4 sparse, from DRAM at 80 cycles (target 80% of the sparse peak of 4,096 dense-equivalent MACs per cycle) | 88.53% | `make perf-dram-sparse PERF_SIZE="512 512 512"` (in `make perf-release`) |
| Sparse GEMM with operands in the scratchpad while the DMA streams (report only, judged against the dense run's 95% targets) | 85.07% at 256x256x512 and 82.35% at 512x512x512, with the DMA at about 82% of its grid-idle rate ([doc/known_issues.rst](doc/known_issues.rst)) | `make perf-spm-sparse` |
| Vector unit: independent VEXP2, VRCP or VRSQRT streams (target 8 results per cycle), independent reductions (target one per 8 cycles) | 8.000 per cycle, one per 8.0 cycles | `make test-vpu_func` |
| Quantizer at the top level, source pairs per cycle, sustained (target one, half for E2M1 from BF16) | FP32 1.000, BF16 in a dense layout 0.997, BF16 with its banks apart 1.000, every other element format from FP32 and BF16 at 0.999 to 1.003, E2M1 0.501; BF16 to E2M1 with its outputs on the source's banks 0.445, missed | `make test-top` (`quant_rate_*`) |
| Transposed DMA loads and stores of 1-, 2- and 4-byte elements at 80 cycles of latency (target half the AXI rate) | 0.565 to 0.710 of the AXI rate on 64 KiB jobs, 0.727 to 0.744 sustained, on both builds; at the top level 0.56 to 0.61 on 128-row jobs, but 32-row stores of 2- and 1-byte elements miss, and short rows such as scale tables are far slower ([doc/known_issues.rst](doc/known_issues.rst)) | `make test-dma`, `make test-top` (`dma_transpose_*`) |
| Transcendentals against NumPy float64 (target 2 ulp) | exp2 0.534, reciprocal 0.788, reciprocal square root 0.619 ulp at worst | `make model-test` |
| Scratchpad wait bounds | 21 cycles at the queue head and 43 from a push, proved unbounded at 4, 20 and 36 banks | `make formal-spm_arb` |
| Proofs: command unit ordering with the staged semaphore write, job tags (four tags), prefetch with tails that move back and the read OK flag of each slot, registers, scratchpad request queues and arbiter (order, nothing lost, reset, total ranking, idle banks), vector unit scoreboard at its issue stage | proved, unbounded ([doc/formal.rst](doc/formal.rst)) | `make formal` |
| DMA outstanding limit (16 bursts each way) and R and B balance | proved, unbounded | `make formal-dma_ports` |
| DMA engine burst properties (load done after its last R beat, store done after its last B response, W beats per burst) on one-row jobs with bursts | bounded at 28 steps, passes; covers reach a finished load and store with bursts in step 26; no unbounded proof ([doc/known_issues.rst](doc/known_issues.rst)) | `make formal-dma_bursts_bmc` |
| Mutants, 43 one-line faults: 31 drawn across the units (two drawn rows stand in for row 27, which does not build) and 12 drawn on the lines of the 2:4 sparse work, half in control logic (row 51 replaces row 39, whose line is gone) | 40 killed, 1 proved equivalent (row 37, by a proof that the runner runs), 2 waived with reasons ([dv/mutants/README.rst](dv/mutants/README.rst)); row 11 is waived after two attempts at a proof: a miter of the load engine and its mutant is equal for 14 steps, which end before the fault can show (step 19) | `make mutants`, `make formal-dma_load_synthetic` |
| Line and branch coverage of the RTL over every bench and top-level case (target 90% each) and the test plan's cover points | 99.8% of lines, 99.8% of branches; every cover point reached ([doc/coverage.rst](doc/coverage.rst)) | `make coverage` |
| Synthesis at 400 MHz, ASAP7 slow corner, per unit | every unit meets, with the small and the large build's parameters ([doc/results.rst](doc/results.rst)) | `make synth-<unit>`, `make synth-<unit> SYNTH_BUILD=large` |
| Synthesis of the whole small build at 400 MHz, ASAP7 slow corner | meets, +6.8 ps worst slack (inside dma's load source walk), no failing endpoint; every path across a unit boundary meets by 287 ps or more ([doc/results.rst](doc/results.rst)); 2,125,137 cells | `make synth-czn_npu_small` |
| Synthesis of the whole large build, linked from units synthesized on their own, with nothing optimized across unit boundaries | meets, +43.7 ps worst slack (inside dma's store packer), no failing endpoint; every path across a unit boundary meets, the closest by 74.8 ps (dma's store job register into cmd's job queue head) ([doc/results.rst](doc/results.rst)); 5,088,228 cells; the link step needs some 22 GB and must run alone | `make synth-czn_npu_large_linked` |
| Synthesized small-build netlist: one top-level GEMM case, and a start from unknown values with every control output known after reset | both pass | `make netlist-test`, `make netlist-reset` |
| Idle power against busy MXFP8 power, synthesized small-build netlist with activity from its own simulation (target at most 5%) | 4.07% | `make power` |
| MXFP4 energy per MAC against MXFP8, same netlist (target at most 60%) | 51.01% | `make power` |
| Sparse MXFP8 energy per dense-equivalent MAC against dense MXFP8, same netlist (report only) | 52.79% (468.9 against 888.2 fJ) | `make power` |
| Layout of each unit at 400 MHz: every net routed, no DRC violation, setup and hold met at WC and BC, routed netlist proved equal to the RTL | every unit passes; dma, spm and vpu with layout settings of their own ([doc/results.rst](doc/results.rst)) | `make pnr-<unit>` |

What fails or is not built yet is listed, with its reason, in [doc/known_issues.rst](doc/known_issues.rst). The design review and the tests that cover each of its findings are in [doc/design_review.rst](doc/design_review.rst), the test plan in [doc/test_plan.rst](doc/test_plan.rst), and the proofs in [doc/formal.rst](doc/formal.rst).

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | One module per file, `czn_` prefix, file lists `rtl/czn_npu_small.f` and `rtl/czn_npu_large.f`, checker modules `*_chk.sv` bound from `*_bind.sv` |
| `dv/` | Reference model (`dv/model`), benches (`dv/<bench>`), test cases (`dv/tests/cases`), mutants, coverage monitors, utilization runs |
| `doc/` | Specifications, test plan, review table, results and known issues |
| `formal/` | Proof configurations and harnesses |
| `syn/` | Constraints and layout settings |
| `tools/` | Commands of the synthesis, layout, simulation and equivalence tools |
| `include/` | `czn_regs.h`, the register and descriptor header for software |
