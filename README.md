# Bometa-DSP

Bometa-DSP is a four-slot VLIW packet DSP core for the packet engines of a 400 GbE SmartNIC. It issues one 128-bit bundle of four syllables per cycle at 400 MHz, works on 512-bit vectors as 16 lanes of 32 bits under per-lane masks, and has a CRC and Internet checksum unit built on carry-less multipliers that reads 64 bytes of local memory per cycle. The same instruction set runs in two builds: `bmt_dsp_inline` takes frames on AXI4-Stream ports, and `bmt_dsp_lookaside` moves jobs through host memory.

```
                 +------------------------------------------------------------+
 host AXI4 64 -->| bmt_host: registers, posted-write and prefetch buffers,    |--> irq
                 |           doorbells, run control, debug, core reset        |
                 +------------+---------------------------+-------------------+
                              | run, debug, IMEM          | aperture
                 +------------v------------+              |
                 | bmt_pipe                |              |
                 |  fetch (IMEM 64 KB)     |              |
                 |  issue, scoreboard      |              |
                 |  slot 0 scalar, lanes   |              |
                 +--+---------+---------+--+              |
                    | slot 1  | slot 2  | slot 3          |
              +-----v--+ +----v----+ +--v------+          |
              | bmt_lsu| |bmt_valu | | bmt_ccu |          |
              +-----+--+ +----+----+ +--+------+          |
                    |   bmt_vrf (32 x 512, 8 masks)       |
                    |                   |                 |
                 +--v-------------------v-----------------v--+
                 | bmt_ldm: 256 KB, 16 banks x 2 halves,      |<-- ingress ring writes
                 | age-ordered window, return network         |<-> egress reads
                 +--------------------------------------------+
 AXI4 512 master <-- table DMA (not built)
 AXI4-Stream rx/tx <-> packet port (not built)
```

## Features

| Feature | State |
| --- | --- |
| Fetch with two nested zero-overhead loops, static hints, two breakpoints | built |
| Issue with scoreboard on every register, precise whole-bundle faults | built |
| Scalar slot 0, 32 x 32-bit registers | built |
| Vector register file 32 x 512 bits, 8 byte-granular masks, 6 reads and 3 writes | built |
| Vector ALU: 8-, 16-, 32-bit arithmetic, compares into masks, shuffle, compress, byte funnel shift | built |
| Load-store slot: scalar, unaligned 64-byte, 16-lane gathers and scatters | built |
| Data memory 256 KB, 32 sub-banks, oldest-first arbitration | built |
| CRC and checksum unit: 512-bit fold, Barrett reduction, 4 contexts, checksum tree, incremental update | built |
| Host port: AXI4 slave, posted-write and prefetching read buffers, doorbells, debug | built |
| Field extract and insert, divergence stack | not built |
| Packet port (inline): ingress ring, cut-through egress with FCS | not built |
| Table DMA and job DMA (lookaside) | not built |

The instruction set is in [doc/isa.rst](doc/isa.rst), the ports, registers and ordering rules in [doc/interface.rst](doc/interface.rst), and the assembler syntax in [doc/assembler.rst](doc/assembler.rst). The register header for software is [include/bmt_regs.h](include/bmt_regs.h).

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers in `lint/verilator.vlt` |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests with assertions on; this is the test command that CI runs |

The commands of the synthesis, simulation and equivalence tools live in [tools/](tools/README.rst), which also says which tool runs each step. CI runs `.ci/run`, which installs its packages and runs `make lint`, `make elab` and `make test`.

## Ports not built in this release

| Ports | Tied to |
| --- | --- |
| `rx_tready` | 0: the ingress stream is closed |
| `tx_tvalid`, `tx_tdata`, `tx_tkeep`, `tx_tlast`, `tx_tuser` | 0 |
| `mem_awvalid`, `mem_wvalid`, `mem_arvalid` and their payloads | 0; `mem_bready` and `mem_rready` are 1 |

## Measured results

Each figure names the make target that printed it. Unit-level figures come from a unit testbench with an always-ready memory; top-level figures come from programs run on the whole inline build.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CRC-32C and checksum loop, scalar descriptor loads and result stores, 512 / 1,500 / 4,096 / 9,216 bytes | at least 60 bytes per cycle | 63.47 / 62.00 / 63.47 / 63.53 | `make test-crc` (`crc.rate_*`) |
| same loop, random mix of 512 to 9,216 bytes | at least 60 | 63.07 | `make test-crc` (`crc.rate_mix`) |
| CRC-32C and checksum loop with descriptors and results moved by vector loads and stores, 512 / 1,500 / 4,096 / 9,216 bytes / mix | at least 60 | 62.86 / 61.68 / 63.18 / 63.30 / 62.88 | `make test-crc` (`crc.rate_batched_*`) |
| CRC unit streaming, back-to-back commands, 512 / 1,500 / 4,096 / 9,216 bytes | at least 60 | 63.66 / 62.18 / 63.66 / 63.66 | `make test-ccu` |
| CRC unit streaming, lengths 513 to 576 | reported | 56.73 to 63.66 | `make test-ccu` |
| 16-lane gather to random words, back to back, data memory alone | at most 3 cycles | 1.31 | `make test-ldm` |
| 128-byte frames at line rate without ingress backpressure | never backpressured | not measured (packet port not built) | |
| parse and rewrite, 16 packets per batch | at most 4.0 cycles per packet | not measured (field extract and divergence stack not built) | |

A packet pays for its partly filled last 64-byte block, so a stream of single lengths just above a multiple of 64 runs below 60 bytes per cycle (513 bytes: 56.7 in `make test-ccu`; `crc.rate_sweep_512_576` in `make test-crc` reports the same sweep on the whole build). This follows from one block per cycle and is expected. The rate figures count from the first descriptor load to the last result store, including the fill and drain of the loop.

Timing at the slow corner has not been measured on the whole design: `make synth` was started once and did not finish reading the design on a loaded machine.

## Known issues

| Item | Reason |
| --- | --- |
| Packet port, table DMA, job DMA, field extract and insert, divergence stack | not built in this release |
| `make test-top-poppy` | the second simulator's build of the top-level harness stopped with a segmentation fault; the tests run on Verilator only (excerpt in `tools/logs`) |
| Mutant rows of the pipeline, vector, load-store and host units | not in CI yet: each row needs its own top-level simulation build (about 2 minutes quiet, far longer under load), and the full run did not finish within this release. Five of them were run once (rows 1, 3, 5, 6 killed by `make test-top`, row 2 of the data memory killed by `make test-ldm`). The rows of the data memory and the CRC unit run in CI (`make mutants`) |
| `make synth`, `make pnr`, `make coverage` | not yet run or not yet written; no timing figure of the whole design exists |
| Load-store ring input path | a standalone synthesis of the load-store unit at 64 KB gave -150 ps from the ring-state input to the queue pointers under a 750 ps input budget; the ring state is tied off until the packet port exists, and it will be registered then |
| Top-level simulation build time | the vector unit's byte crossbar expands into one very large simulation function, so the testbench build takes about 2 minutes on a quiet 8-core machine |
| Mutant 28 of the data memory | survives `make test-ldm`; waived in `mutants/waived.txt` because the changed age bit is never read for a free or finished slot, which was reasoned and not proved |
| Cycle-by-cycle protocol model of the load-store queue and window | not written; the ring model covers the messages only |
