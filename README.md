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
 AXI4 512 master <-> bmt_dma: block and 16-lane table transfers (command decode not built)
 AXI4-Stream rx/tx <-> bmt_pkt_port: ingress ring, rx and tx queues, egress with FCS (inline)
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
| Field extract and insert: per-lane bit fields of 1 to 32 bits, two-word lanes, atomic inserts | built |
| Lane control: divergence stack of eight, divergent branches with assembler-marked joins | built |
| Packet port (inline): ingress ring with FCS check, rx and tx queues, cut-through egress with FCS append, reset trackers | built; the load-store side of the queue instructions is not built |
| Table DMA on the AXI4 master: block and 16-lane table reads and writes, 32 reads outstanding | built; the decode and issue of its commands are not built |
| Job DMA (lookaside) | not built |

The instruction set is in [doc/isa.rst](doc/isa.rst), the ports, registers and ordering rules in [doc/interface.rst](doc/interface.rst), and the assembler syntax in [doc/assembler.rst](doc/assembler.rst). The register header for software is [include/bmt_regs.h](include/bmt_regs.h).

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers in `lint/verilator.vlt` |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests with assertions on; this is the test command that CI runs |
| `make mutants` | the deliberate one-line faults of `mutants/table.csv`, each on a copy of the tree, for the units in `mutants/ci_units.txt` |
| `make synth` | synthesis of both builds at the slow corner, with the worst paths per unit |
| `make formal`, `make model` | the SymbiYosys proofs and the Murphi ring model, outside CI |

The commands of the synthesis, simulation and equivalence tools live in [tools/](tools/README.rst), which also says which tool runs each step. CI runs `.ci/run`, which installs its packages and runs `make lint`, `make elab`, `make test` and `make mutants`. On a clean clone with an empty HOME, `.ci/run` took 27.6 minutes on an 8-core machine: package installation, lint, elab and test about 11 minutes (464 tests passed), and `make mutants` 16.4 minutes (40 of 40 rows killed or waived).

## Measured results

Each figure names the make target that printed it. Unit-level figures come from a unit testbench with an always-ready memory; top-level figures come from programs run on the whole inline build.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| CRC-32C and checksum loop, scalar descriptor loads and result stores, 512 / 1,500 / 4,096 / 9,216 bytes | at least 60 bytes per cycle | 63.47 / 62.00 / 63.47 / 63.53 | `make test-crc` (`crc.rate_*`) |
| same loop, random mix of 512 to 9,216 bytes | at least 60 | 63.07 | `make test-crc` (`crc.rate_mix`) |
| CRC-32C and checksum loop with descriptors and results moved by vector loads and stores, 512 / 1,500 / 4,096 / 9,216 bytes / mix | at least 60 | 62.86 / 61.68 / 63.18 / 63.30 / 62.88 | `make test-crc` (`crc.rate_batched_*`) |
| CRC unit streaming, back-to-back commands, 512 / 1,500 / 4,096 / 9,216 bytes | at least 60 | 63.66 / 62.18 / 63.66 / 63.66 | `make test-ccu` |
| CRC unit streaming, lengths 513 to 576 | reported | 56.73 to 63.66 | `make test-ccu` |
| parse and rewrite, 16 packets per batch, two scapy corpora | at most 4.0 cycles per packet | 3.78 / 3.80 | `make test-parse` (`parse_51`, `parse_52`) |
| 16-lane gather to random words, back to back, whole build | at most 3 cycles | 1.51; all lanes in one bank 17 cycles, in one sub-bank 25 | `make test-parse` (`gather_rate`) |
| 16-lane gather to random words, back to back, data memory alone | at most 3 cycles | 1.31 | `make test-ldm` |
| 16-lane field extract of one field of 16 frames at the ring placement | one per cycle | 1.00 | `make test-parse` (`extract_ring`), `make test-ldm` (`ldm_field_rate`) |
| 128-byte frames offered one every 4.74 cycles, packet port alone | ingress never backpressured | tready never fell | `make test-pkt` (`pkt_line_rate`) |
| egress with FCS append, packet port alone | one beat per cycle | 1.000 | `make test-pkt` (`pkt_fcs_rate`) |
| 128-byte frames at line rate through the whole inline build | ingress never backpressured | not measured (queue instructions not built) | |
| DMA block read and write, always-ready data memory port / one window slot as in the core | one beat per cycle each way | 1.000 / 0.50 | `make test-dma` (`dma_rate_block`, `dma_rate_block_one_slot`) |
| DMA 16-lane table read | lane requests within about 16 cycles | 16 cycles; complete 70 to 86 cycles after commit with a 40-cycle memory | `make test-dma` (`dma_rate_table`) |
| DMA reads outstanding | 32 | 32 | `make test-dma` (`dma_random_3`) |
| worst setup slack, slow corner, 2,500 ps clock, inline build | no negative slack | -18.5 ps, total -35.3 ps on three vector ALU endpoints; 1,002,609 cells, 135,656 registers | `make synth-inline` |
| worst setup slack, lookaside build | no negative slack | +4.9 ps, total 0; 888,131 cells, 88,511 registers | `make synth-lookaside` |

A packet pays for its partly filled last 64-byte block, so a stream of single lengths just above a multiple of 64 runs below 60 bytes per cycle (513 bytes: 56.7 in `make test-ccu`; `crc.rate_sweep_512_576` in `make test-crc` reports the same sweep on the whole build). This follows from one block per cycle and is expected. The rate figures count from the first descriptor load to the last result store, including the fill and drain of the loop.

Synthesis maps the design for a 2,200 ps period and every report times it against the 2,500 ps clock of `syn/bmt_dsp.sdc`, because the synthesis estimate of a path runs up to about 300 ps shorter than its own path report (see tools/). A clean build of the top-level testbench takes about 50 seconds of compile time with six jobs.

## Known issues

| Item | Reason |
| --- | --- |
| Packet queue instructions | the packet port takes them through its command port, but the load-store side is not built, so opcodes 0x10 to 0x15 raise `ILLEGAL`; egress, release and the queues are tested only by `make test-pkt` |
| Top-level packet tests and the line-rate target | the scapy to pcap to tshark tests, the forwarding program at line rate, a CRC over bytes not yet written at the top level, and the ring-nearly-full case need the queue instructions, and are not written |
| DMA commands | the DMA is tested through its command port by `make test-dma`, but their decode, issue, tag scoreboard and `dmwait` are not built, so opcodes 0x18 to 0x1C raise `ILLEGAL`; the load-store unit does not yet wait on a DMA's unread source range |
| DMA and egress rates in the whole build | the DMA and egress each have one data memory window slot, which takes a block every second cycle, so DMA block transfers run at 0.50 beats per cycle (one is required) and egress at 32 bytes per cycle (above the 31.25 of the port) |
| Ring release | waits until the load-store and CRC units are idle, because they do not report the age of their oldest unfinished access; a program that keeps both always busy holds release and fills the ring |
| Job DMA and the lookaside periphery | not built; the lookaside build runs without a job source |
| Setup slack of the vector ALU | `make synth-inline` misses the 2,500 ps clock by 18.5 ps on three EX2 result endpoints, after several restructurings (the first full run of the merged design; the vector ALU alone met it with 13.6 ps before the data memory, packet port and DMA were added) |
| Constant register bits | synthesis finds about 17,000 constant register bits, nearly all in the data memory window: requester slots that carry load-store lane fields they never fill, and fields of the tied-off egress and DMA requests |
| Parse-and-rewrite program | does not check IPv4 fragments, an IHL below 5 or the IPv4 total length (stated in doc/programs.rst); its figure rests on a schedule for the measured latencies, with slot 2 in 51 of 58 bundles per batch and every mask register in use |
| Path switch cost | a switch to a second path costs two bundles instead of one when the bundle just ahead of the join is a `dpop`, a reconvergence step or a divergent branch that can push |
| Divergence stack proof | the restore-mask proof of `make formal` is bounded at 20 cycles |
| Insert with a partly covered byte | holds the sub-banks of its merged words for three cycles, so 16 lanes inserting into one such word take 48 cycles |
| Lane writes to one word | lanes of one scatter or insert that write the same word are served one after the other rather than merged |
| Core reset and ingress | an ingress write in the two cycles before a core reset can be lost; the packet port's top-level reset tests are not written |
| Mutants 16 and 28 | survive and are waived in `mutants/waived.txt`, with reasons that were reasoned from the code and not proved (eqy did not complete on the issue stage) |
| Debug access to a mask index above 7 | uses the low three bits instead of a stated error response |
| `make pnr`, `make coverage` | not written |
| Cycle-by-cycle protocol model of the load-store queue and window | not written; the ring model covers the messages only |
