# Chaozhou-NPU

Chaozhou-NPU is a block-scaled (MX) matrix and vector subsystem in SystemVerilog. The host posts 64-byte job descriptors to rings in DRAM. The command unit fetches them, orders them with semaphores and dispatches them to five engines: DMA load, DMA store, matrix, quantizer and vector unit. Every engine works out of a banked scratchpad, and only the DMA talks to DRAM. There are two builds of one RTL source: the large one has an 8x8 grid of dot-product engines, a 1 MiB scratchpad and a 512-bit AXI port, and the small one a 4x4 grid, 256 KiB and 256 bits.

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

## Features

| Feature | State |
|---|---|
| Shared FIFO, register slice, RAM wrapper, clock gate and synchronizers | working, tested by the `fifo`, `skid` and `ram` benches |
| Descriptor rings, semaphores, fences, interrupts, registers (cmd) | planned |
| AXI4 DMA with strided, transposed and packed transfers (dma) | planned |
| Banked scratchpad with bounded-wait arbitration (spm) | planned |
| MX GEMM: operand fetch, 8x8 or 4x4 dot-product grid, FP32 accumulation (opf, dpe, acc) | planned |
| Quantizer along rows and columns (qnt) | planned |
| BF16/FP32 vector unit (vpu) | planned |
| Clock gating and Q-Channel (pwr) | planned |

## Running the checks

```
make lint test elab
```

`make test-<bench>` runs one bench over its seeds, `make synth-<unit>` synthesizes one unit for ASAP7 at the slow corner, and `make mutants` runs the mutants of the units in `MUTANT_UNITS`. Results and logs go to `build/`. CI runs `.ci/run`, which installs the Python packages into `build/venv` first. The tools behind each step, and their versions, are listed in [tools/README.rst](tools/README.rst).
