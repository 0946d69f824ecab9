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
| Table DMA on the AXI4 master: block and 16-lane table transfers that wait for ring bytes not yet written, eight tags with `dmwait`, 32 reads outstanding | built |
| Job DMA (lookaside): job and completion rings in host memory, up to 64 jobs in flight, every job ended by its result or by the release of its frame, same queue instructions as the inline build | built |
| Interrupt causes: doorbell, fault, breakpoint, halt, DMA error, job completion, each with an enable and a write-one-to-clear status bit | built |

The instruction set is in [doc/isa.rst](doc/isa.rst), the ports, registers and ordering rules in [doc/interface.rst](doc/interface.rst), and the assembler syntax in [doc/assembler.rst](doc/assembler.rst). The register header for software is [include/bmt_regs.h](include/bmt_regs.h).

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | the formatter check of every RTL and checker file against `lint/verible.flags`, then Verilator `-Wall` and slang on both builds, with the waivers in `lint/verilator.vlt` |
| `make format` | formats every RTL and checker file in place |
| `make elab` | synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests with assertions on, suites side by side, top-level testbenches counting coverage; this is the test command that CI runs |
| `make coverage` | line, branch and cover point report of the last `make test`, failing below 90 % or on a cover point not hit (doc/verification.rst) |
| `make formal` | the SymbiYosys proofs, failing on any result but a pass |
| `make mutants` | the deliberate one-line faults of `mutants/table.csv`, each on a copy of the tree, for the units in `mutants/ci_units.txt` |
| `make synth` | synthesis of both builds at the slow corner, with the worst paths per unit |
| `make pnr`, `make gate-reset` | layout of each unit at the layout size with its sign-off check and equivalence proof, and the netlist reset check (doc/layout.rst), outside CI |
| `make model` | the Murphi ring model, outside CI |

The commands of the synthesis, layout, simulation and equivalence tools live in [tools/](tools/README.rst), which also says which tool runs each step. CI runs `.ci/run`, which installs its packages and runs `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants`, each step to its end, and fails if any step failed. The full CI time has not been measured for this release. In a run of `.ci/run` on a clean clone with an empty HOME, on an 8-core machine that was also running synthesis, lint and elab took 53 s, the build of every test program 10 minutes, and the suites then ran side by side for 50 minutes, of which the CRC suite alone took 40 minutes on its share of four cores (it now gets eight); 799 tests passed and the failures were the ones now listed. That run's coverage, formal and mutant steps ran on a tree that was mended after it. No run limited to two cores was made. The earlier release, without coverage and formal, took 45.5 minutes on 8 cores.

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
| job rate through the forwarding program, whole lookaside build, 100-cycle memory, 128-byte / 1,500-byte jobs | reported | 6.37 / 44.74 cycles per job (64.3 / 107.3 Gb/s) | `make test-top-lookaside` (`job_stream_rate`) |
| jobs streamed while the program runs, with drops, errors on every transfer kind and completions taken on the interrupt and by polling, checked against the job model | 10,000 per program | 10,000 through the forwarding program (472 ended with `NO_RESULT`) and 10,000 through the CRC and checksum program, every completion as the model's | `make test-top-lookaside` (`job_stream_fwd`, `job_stream_crc`) |
| worst setup slack, slow corner, 2,500 ps clock, inline build | no negative slack | -145.8 ps, total -11,168 ps, every failing endpoint in the load-store queue (known issue); 1,294,588 cells, 150,831 registers; 9,358 register bits constant and 394 more constant in the states reached | `make synth-inline` |
| worst setup slack, lookaside build | no negative slack | -165.3 ps, total -55,984 ps (known issue): 928 failing endpoints in the egress assembler from the full count of the job result data FIFO, the rest from the load-store queue's issue decision; 1,352,912 cells, 170,322 registers; 9,716 register bits constant and 1,042 more constant in the states reached | `make synth-lookaside` |
| line and branch points hit, RTL of each build, from the runs of `make test` | at least 90 % each | inline 99.9 % of 1,003 line points and 99.5 % of 1,211 branch points; lookaside 99.4 % of 1,091 and 99.1 % of 1,391; the cover points not hit are listed in `dv/known_issues.txt` | `make coverage` |
| formal proofs | every task passes | 15 of 15 tasks passed, 14 in one run of the target (about 10 minutes) and the DMA ID task alone after its file list was mended; the window proof is outside the target | `make formal` |

A packet pays for its partly filled last 64-byte block, so a stream of single lengths just above a multiple of 64 runs below 60 bytes per cycle (513 bytes: 56.7 in `make test-ccu`; `crc.rate_sweep_512_576` in `make test-crc` reports the same sweep on the whole build). This follows from one block per cycle and is expected. The rate figures count from the first descriptor load to the last result store, including the fill and drain of the loop.

Synthesis maps the design for a 2,200 ps period and every report times it against the 2,500 ps clock of `syn/bmt_dsp.sdc`, because the synthesis estimate of a path runs up to about 300 ps shorter than its own path report (see tools/).

## Known issues

| Item | Reason |
| --- | --- |
| DMA block read and write at the same time | move 0.890 read and 0.988 write beats per cycle in the whole build (`dma_rate_both`, listed in `dv/known_issues.txt`), because read beats of interleaved IDs and the write path's reads meet on sub-banks; each direction alone moves one beat per cycle |
| DMA and ring space not yet written | a DMA read or write whose data memory range lies in free ring space waits until a frame arrives there, with no time limit; a release does not wait for an older `dmrd` or `dmtrd` into the frames it frees, so a program waits with `dmwait` before it releases them; the DMA sees the ring state one cycle late and a DMA command in EX1 carries no age yet, both safe by reasoning and not proved |
| Queue instruction rate | `rxpop`, `rxstat` and `rxmeta` run one every 3 cycles, and a bundle with a slot-1 syllable waits in ID while four queue instructions wait for the port |
| Load-store tags | are freed in issue order, so an answer that arrives early keeps its tag until the older ones are answered |
| `dmwait` | its result is not forwarded, so a reader right behind it waits one cycle |
| Forwarding program | the lane-0 digest (a CRC over bytes not yet written) is off in the line-rate tests, where its operands delay the `txpush` and the rate drops to about 5.2 cycles per frame; the program assumes frames of at least 64 bytes, does not pad a frame that a tag pop shortens below 64 bytes, and trusts lane 0's IPv4 total length for the digest (doc/programs.rst) |
| Frames before a core reset | the core reset drops every frame accepted before it (doc/interface.rst, Packet port, Resets), so an ingress write in the two cycles before the reset that is lost belongs to a dropped frame; no test shows a loss after the reset |
| Job results | the slot generation has two bits, so a result held back while its slot passes through four more jobs is taken as a later job's result (doc/interface.rst, Job DMA, Results); the first beat of a result waits while a release queued ahead of its descriptor is still pending in the port, a wait that is not measured at the top level; the 16-entry release queue of the job DMA rests on a bound that was reasoned and not proved (its checker would fire on an overflow) |
| Synthesis timing | neither build meets the 2,500 ps clock. `make synth-inline` misses it by 145.8 ps (total -11,168 ps) and `make synth-lookaside` by 165.3 ps (total -55,984 ps). In both builds the ring check of the load-store queue head (`head_ptr_q` through the per-lane ring compare into `issue`) feeds the tag, pointer and sequence registers too late; this path had 79 ps to spare in an earlier lookaside run, and the issue decision must be split over two cycles. In the lookaside build the job result data FIFO computes its full flag from its pointers, and that flag reaches the egress assembler through the result stream's `tready`; a registered full flag would take the subtraction off the path. In the lookaside build the slot storage of the data memory window fell from 96,576 to 20,583 register bits (24,056 in the whole window) and the constant register bits from 81,788 to 9,716 |
| Lookaside job stream with resets | `job_stream_resets_5` fails: a packet read (ID 43) rises on the memory master four cycles after a core reset is seen, one cycle later than the memory slave allows for a request held before the reset (listed in `dv/known_issues.txt`); whether it is a read held in the job DMA's drain register behind the arbiter, which the interface allows, is not yet settled |
| Lookaside programs | job packets carry no FCS, so end kind 2 sends the whole packet and end kind 1 drops four bytes; a program that stages metadata with `txmeta` must copy the job tag in bits 15:8 |
| Arrays over 4,096 bits | the job DMA's buffers are behind the RAM wrapper, but the tx descriptor queue (4,832 bits), the load-store queue (4,444) and queue-instruction queue (4,228), the reorder buffers of the CRC reader and the DMA write path (8,192 each), the data memory return buffers (16,384 and 8,640) and the window slots (20,583) are still flops (doc/memory.rst) |
| Lookaside tests | the job stream tests do not check the table DMA region after resets, a completion write error while other jobs are in flight, a full completion ring or a result held back through four generations; the job model accepts any generation for the first job of a slot after a reset; the memory slave allows a table DMA request up to three cycles after a core reset is seen |
| Lookaside table DMA | the memory master arbiter adds one cycle to every table DMA request |
| Ring protocol model | `make model` is not in CI and did not complete in its 300 s limit with the DMA age rule (about 1.25 million states, no error found); its issue hold is tighter than the design's and livelock is not checked; it has no FCS, error frames, rx queue limit, reset, multi-frame release, DMA read command or DMA ring wait (doc/protocol_model.rst) |
| Unperformed-access tracker | the CRC read ages that set the release age are a conservative snapshot, with no formal proof |
| Untested corners | overlapping table-lane destinations; staged segment and metadata words across a core reset; a queue instruction in exactly the first cycle after a core reset (the closest test issues it 11 cycles after, because the core starts on a host `RUN`) |
| Parse-and-rewrite program | does not check IPv4 fragments, an IHL below 5 or the IPv4 total length (stated in doc/programs.rst); its figure rests on a schedule for the measured latencies, with slot 2 in 51 of 58 bundles per batch and every mask register in use |
| Path switch cost | a switch to a second path costs two bundles instead of one when the bundle just ahead of the join is a `dpop`, a reconvergence step or a divergent branch that can push |
| Divergence stack proof | the restore-mask proof of `make formal` is bounded at 20 cycles |
| Insert with a partly covered byte | holds the sub-banks of its merged words for three cycles, so 16 lanes inserting into one such word take 48 cycles |
| Lane writes to one word | lanes of one scatter or insert that write the same word are served one after the other rather than merged |
| Mutants 16 and 28 | survive and are waived in `mutants/waived.txt`, with reasons that were reasoned from the code and not proved (eqy did not complete on the issue stage) |
| Drawn mutant rows not yet in CI | rows 56, 65, 66, 68, 69 and 70 of the latest draw are listed in `mutants/pending.txt`: their tests have not been run or chosen, and rows 65, 66, 69 and 70 survived the short survey of 17 top-level tests; the release order, the RAM FIFO and the shared drain module have no rows |
| Formal proofs | the data memory window proof (`formal-ldm`) is not in `make formal`, because its elaboration at the full window size did not finish in 17 minutes, so the window's grant bound in doc/verification.rst is derived, not proved; the host order proof is bounded at 8 cycles and the ring release proof at 12; the arbiter's 32-read proof assumes that the job DMA never reuses an open ID, which the design does; the job DMA proofs cover the slot table and the FIFO alone |
| Second simulator | `make test-top-poppy` is outside CI and was not run with the checkers added in this release |
| Layout | `make pnr` lays out the builds unit by unit (doc/layout.rst); the data memory, vector register file, load-store unit, CRC unit, packet port and job DMA have no finished layout, the pipeline, order tracker and DMA runs predate this release's RTL, and the glue logic between units and the wires between them are not laid out |
| Gate level | `make gate-reset` has not been run on a netlist, and no program has been run on a synthesized netlist |
| Formatter version | the Verible build on the machine reports version `head` and is not pinned, so another build may format differently and fail `make lint` |
| Cycle-by-cycle protocol model of the load-store queue and window | not written; the ring model covers the messages only |
