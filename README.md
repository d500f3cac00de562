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
| Four prioritized descriptor rings, 16 semaphores, fences, completion queues with a host read index, halt, resume with error count, abort, interrupts, AXI4-Lite registers (cmd) | working at unit and top level |
| AXI4 DMA: 4-D strided and 2-D transposed moves, FP6 and FP4 packing, 16 bursts in flight, per-job SLVERR and DECERR handling (dma) | working at unit and top level |
| Scratchpad of 32 or 16 banks with a ten-port arbiter and a proved wait bound of 19 cycles (spm) | working at unit and top level |
| MX GEMM over every pair of E4M3, E5M2, E2M3, E3M2, E2M1 and MXINT8, E2M1 dual rate, MXINT8 quarter rate, bias, FP32 or BF16 output (opf, dpe, acc) | working at unit and top level, bit-exact against the reference model |
| Quantizer to MX along rows, columns or both in one pass (qnt) | working at unit and top level |
| Vector unit: 32 FP32 or 64 BF16 lanes, microprogram memory, exp2, reciprocal, reciprocal square root, reductions (vpu) | working in its unit bench; not yet run in a top-level case |
| Clock gates per unit and the Q-Channel handshake (pwr) | working at unit level and in the top; no top-level Q-Channel test yet |

The numerics follow the Microscaling (MX) block of *Microscaling Data Formats for Deep Learning* (Rouhani et al., 2023), with the element encodings of ml-dtypes. Every number and rule is in `doc/`: the ports, registers and descriptors in [doc/interface.rst](doc/interface.rst), the numerics in [doc/specification.rst](doc/specification.rst), the vector unit in [doc/vector_unit.rst](doc/vector_unit.rst).

## Running the checks

```
make lint test elab
```

This is what CI runs (`.ci/run`, which first installs the Python packages into `build/venv`), followed by `make mutants`. `make test-<bench>` runs one bench. Other targets run outside CI: `make formal`, `make coverage`, `make perf`, `make synth-<unit>`, `make synth` and `make pnr` (the layout runs unit by unit, see [doc/results.rst](doc/results.rst)). Before a release, `make pnr`, `make synth-czn_npu_small`, `make netlist` and `make power` also run. Results and logs go to `build/`. The tools behind each step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Figure | Make target |
|---|---|---|
| Tests: the model's own tests, 13 benches over their seeds, 22 small-build and 2 large-build top-level cases (70 runs) | 68 pass, the two quantizer seeds are known failures | `make test` |
| GEMM utilization, 512x512x512 MXFP8 from DRAM at 80 cycles (target 80%) | 93.27% | `make perf-dram PERF_SIZE="512 512 512"` |
| GEMM utilization with operands in the scratchpad while the DMA loads and stores at full rate (target 95%) | 84.93%, missed | `make perf-spm` |
| Scratchpad wait bound | 19 cycles, proved unbounded | `make formal-spm_arb` |
| Mutants, 30 one-line faults across the units | 28 killed, 2 waived with reasons ([dv/mutants/README.rst](dv/mutants/README.rst)); row 11 is waived on reasoning, not proved | `make mutants` |
| Proofs: command unit ordering, job tags (four tags), prefetch, registers, scratchpad arbiter | proved, unbounded ([doc/formal.rst](doc/formal.rst)) | `make formal` |
| Proof of DMA burst balance on jobs with bursts, bounded at 25 steps (reads) and 28 (writes) | not decided yet: the read task passed steps 0 to 21 and was stopped ([doc/known_issues.rst](doc/known_issues.rst)) | `make formal-dma_bursts_bmc` |
| Line and branch coverage of the RTL (target 90% each) and the test plan's cover points | not completed: the acc, cmd, dma, fifo, pwr and ram benches give 99.8% of lines and 99.9% of branches of the modules they reach; dpe, opf, qnt, spm, vpu and the top level were not built in time ([doc/coverage.rst](doc/coverage.rst)) | `make coverage` |
| Synthesis at 400 MHz, ASAP7 slow corner, per unit | see [doc/results.rst](doc/results.rst) | `make synth-<unit>` |
| Synthesis of the whole small build at 400 MHz, ASAP7 slow corner | -161.6 ps worst slack, missed; 1,498,301 cells | `make synth-czn_npu_small` |
| Synthesis of the whole large build | not completed, out of memory on a 24 GiB machine | `make synth-czn_npu_large` |
| Synthesized small-build netlist: one top-level GEMM case, and a start from unknown values with every control output known after reset | both pass | `make netlist` |
| Idle power against busy MXFP8 power, small-build netlist (target at most 5%) | 7.49%, missed | `make power` |
| MXFP4 energy per MAC against MXFP8 (target at most 60%) | 57.84% | `make power` |
| Layout of dma at 400 MHz: every net routed, no DRC violation, setup and hold met at WC and BC, routed netlist proved equal to the RTL | 116,366 cells, worst hold 0.8 ps at BC | `make pnr-dma` |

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
