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

Results are filled in from the make target that measured them.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |

## Known issues

| Item | Reason |
| --- | --- |
| Packet port, table DMA, job DMA, field extract and insert, divergence stack | not built in this release |
