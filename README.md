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
 AXI4 512 master <-> bmt_dma: block and 16-lane table transfers, tags waited on by dmwait
                     (lookaside: shared with the job DMA through bmt_mem_arb)
 AXI4-Stream rx/tx <-> bmt_pkt_port: ingress ring, rx and tx queues, egress with FCS (inline)
 host job rings    <-> bmt_job_dma: descriptor fetch, packet reads into the ring, result and
                     completion writes, around its own bmt_pkt_port (lookaside)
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
| Packet port (inline): ingress ring with FCS check, rx and tx queues, queue instructions moving 16 descriptors per bundle, cut-through egress with FCS append, reset trackers | built |
| Table DMA on the AXI4 master: block and 16-lane table reads and writes, eight tags with `dmwait`, 32 reads outstanding | built |
| Job DMA (lookaside): job and completion rings in host memory, up to 64 jobs in flight, same queue instructions as the inline build | built |
| Interrupt causes: doorbell, fault, breakpoint, halt, DMA error, job completion, each with an enable and a write-one-to-clear status bit | built |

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

The commands of the synthesis, simulation and equivalence tools live in [tools/](tools/README.rst), which also says which tool runs each step. CI runs `.ci/run`, which installs its packages and runs `make lint`, `make elab`, `make test` and `make mutants`. On a clean clone with an empty HOME, `.ci/run` took 45.5 minutes on an 8-core machine that was also running synthesis: package installation, lint, elab and test about 20 minutes (780 passed, and the two listed known issues failed as listed), and `make mutants` 25.5 minutes (46 of 46 rows killed, proved or waived).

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
| 128-byte frames offered one every 4.74 cycles through the forwarding program, whole inline build, egress always ready, 10,000 frames | ingress never backpressured | `rx_tready` never fell; frames taken every 4.740 cycles, egress one every 4.735 | `make test-fwd` (`fwd_line_rate`) |
| same traffic, egress ready in 80 % of cycles | no loss, order kept | no loss, order kept, `rx_tready` never fell | `make test-fwd` (`fwd_backpressure`) |
| forwarded egress checked by tshark (FCS, IPv4, TCP, UDP checksums) | no bad checksum or FCS | 10,000 good frames, 15,000 checksums good, 0 bad | `make test-fwd` (`fwd_line_rate`) |
| DMA block read and write, whole inline build, each alone | one beat per cycle each way | 1.000 / 1.000 | `make test-top` (`dma_rate`) |
| DMA block read and write at the same time, whole inline build | one beat per cycle each way | 0.890 / 0.988 (known issue) | `make test-top` (`dma_rate_both`) |
| DMA 16-lane table read, whole inline build | lane requests within about 16 cycles | 16 requests in 16 cycles, last beat 55 cycles after the first request with a 24-cycle memory | `make test-top` (`dma_table_span`) |
| DMA 16-lane table read | lane requests within about 16 cycles | 16 cycles; complete 70 to 86 cycles after commit with a 40-cycle memory | `make test-dma` (`dma_rate_table`) |
| DMA reads outstanding, whole inline build | 32 | 32 | `make test-top` (`random_dma_3`, `random_dma_6`, `random_dma_9`) |
| reads outstanding across the table DMA and the job DMA, lookaside build | at most 32 | 32 at most, 32 reached while both read | `make test-top-lookaside` (`job_dma_both`) |
| job rate, job DMA alone, 100-cycle memory, 128-byte / 1,500-byte jobs | reported | 3.34 / 44.40 cycles per job (122.8 / 108.1 Gb/s) | `make test-job` (`job_rate_128`, `job_rate_1500`) |
| worst setup slack, slow corner, 2,500 ps clock, inline build | no negative slack | +24.3 ps, total 0 (egress assembler from `tx_tready`); 1,306,870 cells, 155,920 registers | `make synth-inline` |
| worst setup slack, lookaside build | no negative slack | +79.0 ps, total 0 (load-store queue tags); 1,562,241 cells, 231,217 registers | `make synth-lookaside` |

A packet pays for its partly filled last 64-byte block, so a stream of single lengths just above a multiple of 64 runs below 60 bytes per cycle (513 bytes: 56.7 in `make test-ccu`; `crc.rate_sweep_512_576` in `make test-crc` reports the same sweep on the whole build). This follows from one block per cycle and is expected. The rate figures count from the first descriptor load to the last result store, including the fill and drain of the loop.

Synthesis maps the design for a 2,200 ps period and every report times it against the 2,500 ps clock of `syn/bmt_dsp.sdc`, because the synthesis estimate of a path runs up to about 300 ps shorter than its own path report (see tools/). A clean build of the top-level testbench takes about 50 seconds of compile time with six jobs.

## Known issues

| Item | Reason |
| --- | --- |
| DMA block read and write at the same time | move 0.890 read and 0.988 write beats per cycle in the whole build (`dma_rate_both`, listed in `dv/known_issues.txt`), because read beats of interleaved IDs and the write path's reads meet on sub-banks; each direction alone moves one beat per cycle |
| Ring release and the DMA | a release waits while the DMA has any command in flight, because the DMA reports no age for its data memory accesses |
| Queue instruction rate | `rxpop`, `rxstat` and `rxmeta` run one every 3 cycles, and a bundle with a slot-1 syllable waits in ID while four queue instructions wait for the port |
| Load-store tags | are freed in issue order, so an answer that arrives early keeps its tag until the older ones are answered |
| `dmwait` | its result is not forwarded, so a reader right behind it waits one cycle |
| Forwarding program | the lane-0 digest (a CRC over bytes not yet written) is off in the line-rate tests, where its operands delay the `txpush` and the rate drops to about 5.2 cycles per frame; the program assumes frames of at least 64 bytes, does not pad a frame that a tag pop shortens below 64 bytes, and trusts lane 0's IPv4 total length for the digest (doc/programs.rst) |
| Frames before a core reset | the core reset drops every frame accepted before it (doc/interface.rst, Packet port, Resets), so an ingress write in the two cycles before the reset that is lost belongs to a dropped frame; no test shows a loss after the reset |
| Job results | every job must end with exactly one result frame; a job that the program drops without a result keeps its slot until a core reset, and after 64 such jobs the job DMA takes no more |
| Lookaside programs | job packets carry no FCS, so end kind 2 sends the whole packet and end kind 1 drops four bytes; a program that stages metadata with `txmeta` must copy the slot bits 13:8 |
| Job DMA buffers | 64 packet beats, 32 result beats and 32 descriptors are flop FIFOs, not RAMs behind the wrapper; the 1,500-byte job rate is bounded by the 64-beat packet buffer |
| Lookaside tests | lockstep job programs take exactly 16 jobs placed before the program starts, and no program runs across a core reset with jobs in flight (the unit testbench covers those resets); the lookaside list leaves out the tests that drive the stream ports |
| Lookaside table DMA | the memory master arbiter adds one cycle to every table DMA request |
| Ring protocol model | `make model` is not in CI; its issue hold is tighter than the design's and livelock is not checked; it has no FCS, error frames, rx queue limit, reset, multi-frame release or DMA write into the ring (doc/protocol_model.rst). A DMA command and ring bytes not yet written are not ordered, so a program moves a frame by DMA only after its tlast; no test covers the unordered case |
| Unperformed-access tracker | the CRC read ages that set the release age are a conservative snapshot, with no formal proof |
| Untested corners | overlapping table-lane destinations; staged segment and metadata words across a core reset; a queue instruction in exactly the first cycle after a core reset (the closest test issues it 11 cycles after, because the core starts on a host `RUN`) |
| `bmt_issue.sv` | about 755 lines, above the split guideline of about 600 |
| Parse-and-rewrite program | does not check IPv4 fragments, an IHL below 5 or the IPv4 total length (stated in doc/programs.rst); its figure rests on a schedule for the measured latencies, with slot 2 in 51 of 58 bundles per batch and every mask register in use |
| Path switch cost | a switch to a second path costs two bundles instead of one when the bundle just ahead of the join is a `dpop`, a reconvergence step or a divergent branch that can push |
| Divergence stack proof | the restore-mask proof of `make formal` is bounded at 20 cycles |
| Insert with a partly covered byte | holds the sub-banks of its merged words for three cycles, so 16 lanes inserting into one such word take 48 cycles |
| Lane writes to one word | lanes of one scatter or insert that write the same word are served one after the other rather than merged |
| Constant register bits | synthesis found about 17,000 constant register bits in the last counted run, nearly all in the data memory window: requester slots that carry load-store lane fields they never fill |
| Mutants 16 and 28 | survive and are waived in `mutants/waived.txt`, with reasons that were reasoned from the code and not proved (eqy did not complete on the issue stage) |
| Mutant rows of the new load-store and issue code | the queue-instruction, order-tracker and DMA issue lines joined no new draw; the load-store and pipeline rows in CI come from the earlier draw |
| Timing margin | both builds meet the clock, but the worst endpoint moved by about 100 ps between unrelated RTL changes (a vector ALU change alone turned the lookaside +79.0 ps into -25.3 ps on a DMA command path), so either build is within about 100 ps of failing; the per-unit path list of the synthesis report does not yet cover the DMA, the packet port and the job DMA |
| `make pnr`, `make coverage` | not written |
| Cycle-by-cycle protocol model of the load-store queue and window | not written; the ring model covers the messages only |
