Data memory
===========

The data memory ``bmt_ldm`` holds ``DMEM_BYTES`` of single-port RAM in 16 banks of 32 bits. Six requesters share it through a bank arbiter, and the ingress ring writer writes into it beside the arbiter. A 64-byte access at any byte address is served in one cycle, and a 16-lane gather, scatter, field extract or field insert is served in as many cycles as its most loaded sub-bank needs.

Organization
------------

Byte address *a* is in word *w* = *a* >> 2. Word *w* is in bank *w* mod 16 at row *w* >> 4, and every bank is split into two halves by the lowest bit of the row. The 32 halves are called sub-banks: word *w* is in sub-bank *w* mod 32 at sub-bank row *w* >> 5. Every sub-bank is one ``bmt_ram_sp`` of 32 bits with four byte enables.

.. list-table::
   :header-rows: 1

   * - ``DMEM_BYTES``
     - Sub-bank
     - Use
   * - 262,144
     - 2,048 x 32
     - default
   * - 65,536
     - 512 x 32
     - layout size

A 64-byte block at any byte address touches 16 or 17 consecutive words. Consecutive words are in consecutive sub-banks, so no two words of a block share a sub-bank and the whole block is read or written in one cycle. Addresses wrap at the end of the memory.

Requesters and ports
--------------------

Each requester has its own valid/ready port with an ``ldm_req_t`` request and an ``ldm_rsp_t`` response. A request must be held unchanged while ``all_ldm_req_valid[k]`` is set and ``ldm_all_req_ready[k]`` is low. Ready is driven from flops: it is high when the requester has a free window slot, and low during reset and in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - Index
     - Requester
     - Window slots
     - Request kinds
   * - ``LDM_REQ_LSU``
     - load-store unit
     - 3
     - block and lanes
   * - ``LDM_REQ_CCU``
     - CRC stream reader
     - 3
     - block
   * - ``LDM_REQ_EGRESS``
     - egress reader
     - 3
     - block
   * - ``LDM_REQ_DMA``
     - DMA reads for block and table writes
     - 3
     - block
   * - ``LDM_REQ_HOST``
     - host port
     - 1
     - block
   * - ``LDM_REQ_DMA_FILL``
     - DMA writes for block and table reads
     - 3
     - block

Only the load-store port accepts lane requests, because only its slots carry the lane crossbar. A lane request on another port is flagged by the checker and is served as a block request.

Only the load-store, host and DMA fill ports write. The window slots of the CRC, egress and DMA ports keep no write data, so a write on one of these ports is flagged by the checker and is served as a read.

Every accepted request, read or write, gets exactly one response: ``ldm_all_rsp[k].valid`` is set for one cycle with the request's own tag once all its accesses are performed. A write's response carries zero data. The slots of the load-store, CRC and egress ports finish independently, so their responses can return in another order than the requests were accepted. Use the tag to match them, and keep tags of outstanding requests distinct.

Request kinds
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields used
     - Write
     - Read
   * - ``LDM_BLOCK``
     - ``addr``, ``strb``, ``wdata``
     - byte *j* of ``wdata`` goes to ``addr + j`` when ``strb[j]`` is set
     - byte *j* of ``rdata`` is ``addr + j`` when ``strb[j]`` is set, and zero otherwise
   * - ``LDM_LANES``
     - ``lane_en``, ``lane_word``, ``strb``, ``wdata``
     - lane *i* writes the bytes of word ``lane_word[i]`` selected by ``strb[4i+3:4i]``
     - lane *i* of ``rdata`` is word ``lane_word[i]``, and zero for a lane that is off
   * - ``LDM_LANES`` with ``field.valid``
     - ``lane_en``, ``lane_word``, ``field``, ``wdata``
     - lane *i* writes the low ``field.width`` bits of its ``wdata`` lane into its field
     - lane *i* of ``rdata`` is its field, zero-extended, and zero for a lane that is off

Only the words that hold a strobed byte are accessed, so an 8-byte host access uses two or three sub-banks. A block read with no strobe set reads all 64 bytes. The strobes of a lane read are ignored.

Several lanes of one request may name the same word. A read of one word is served by one access, and every lane that names it gets the data. Writes of several lanes to one word are performed one after another from the lowest lane upwards, so for a byte written by several lanes the highest lane wins.

Field requests
~~~~~~~~~~~~~~

A field request carries the field in the load-store unit's own terms, so the window needs no adder. Look at the two words ``lane_word[i]`` and ``lane_word[i] + 1`` as one 64-bit value *P* in network order, that is with byte 0 of the first word in bits 63:56 and byte 3 of the second word in bits 7:0. The field of lane *i* is then bits ``field.lane_shift[i] + field.width - 1`` down to ``field.lane_shift[i]`` of *P*.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Value for a field at bit *p* (0 to 7) of byte *A*, *w* bits long
   * - ``field.valid``
     - 1
     - set for ``vxtr`` and ``vins``
   * - ``field.width``
     - 6
     - *w*, 1 to 32
   * - ``field.lane_next[i]``
     - 16
     - set when 8 x (*A* mod 4) + *p* + *w* is above 32, so the field reaches the second word
   * - ``field.lane_shift[i]``
     - 16 x 6
     - 64 - 8 x (*A* mod 4) - *p* - *w*
   * - ``lane_word[i]``
     - 16 x 16
     - *A* / 4

The decoder turns lane *i* into up to two word accesses: access *i* to its first word and, when ``field.lane_next[i]`` is set, access 16 + *i* to the second. Accesses are ordered by lane and then by word, so lane 3's second word comes before lane 4's first. This order decides which access serves a shared word and, for an insert, which lane's bits are written last. The return network takes the two words of each lane from its access buffer, swaps them into network order, shifts them right by ``field.lane_shift[i]`` and clears all but the low ``field.width`` bits.

Reads of the same word are merged across all 32 accesses, so two lanes whose fields share a word, or a lane's second word that is another lane's first, cost one access. Every lane that names the word gets the data.

An insert shifts each lane's value and a mask of ``field.width`` ones into its two words before the window. A byte that the field covers whole is written with its byte enable. A word that holds a byte the field covers only in part is read, merged and written, because the sub-banks have byte enables only. Several lanes of one insert on one word are performed one after another in access order, so the highest lane wins every bit it writes.

Read-merge-write
~~~~~~~~~~~~~~~~

A merge takes three grant cycles of its sub-bank. Its read is granted in cycle *g* like any access, is issued in *g* + 1 and reaches the RAM in *g* + 2, and the RAM wrapper holds the read word at the column's output from *g* + 3 until the next read. The write is granted in *g* + 2 at the earliest and is issued in the cycle after its grant. There the column's held word, masked with the insert's keep bits, is ORed into the write data just ahead of the RAM input register, so the read data never leaves its column. A write that ingress delays is granted later and merged with the same held word, because no read of the sub-bank can come between.

The write is owed from the moment the insert enters the window. An owed write makes its slot a candidate for the sub-bank from the start, and after the read it keeps the sub-bank: the slot is then the oldest candidate, and between its read grant and its write grant no other slot is granted there. No younger access to the insert's words can therefore fall between its read and its write. Two inserts into one byte in consecutive bundles (DSCP and then ECN of one traffic-class byte) see each other's bits, and a younger load, store or extract of the words sees the inserted bits. Ingress still takes the sub-bank in any cycle, but it never writes bytes that a core request touches.

Arbitration
-----------

Accepted requests wait in a window of sixteen fixed slots, each owned by one requester. An age matrix orders the slots by the cycle they were accepted in. Requests accepted in the same cycle are ordered by requester index, and the lower index is older. A slot is never moved or compacted.

A request is decoded in the cycle it is accepted: its words are rotated into sub-bank order, and for a lane request the sub-bank of every access, the order of accesses within a sub-bank and the groups of accesses that read the same word are computed. The grant loop therefore only has to pick, for every sub-bank, the oldest slot that still needs it and, in a lane slot, the first access that the slot owes there. The row, data and merge bits of that access are selected in the next cycle, from the registered grant (see Grant and issue below).

Each lane slot also keeps two registered copies of what its pending state implies, so that the grant starts at flops. They are computed a cycle ahead from the pending state of the next cycle, after this cycle's grants. When the slot takes a new request, the decoder gives both. It derives them from the lane enables and byte enables rather than from the pending accesses, because the first enabled access of a sub-bank always leads its word, and the word compares that pick the leaders of a read arrive too late. The window checker asserts in every cycle that each copy equals its definition from the present pending state.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits per lane slot
     - Holds
   * - ``lane_first_q``
     - 32
     - the owed accesses (pending, or an insert's write still owed) with no owed access before them in lane order in the same sub-bank
   * - ``lane_cand_q``
     - 32
     - the sub-banks of the owed accesses, which make the slot a candidate there

The loop from a grant through the next pending state back to the candidates of the next grant is inherent to one grant per sub-bank and cycle. With the copies registered, the grant cycle holds the grant, the pending update and the recomputed copies. It holds no data select and no long wire, because the grant is registered next to the window before anything travels to the macros.

Each slot holds only what its requester can send. A load-store slot holds a block or a lane request: a word, its byte enables and its merge bits for each of the 32 accesses, the sub-bank of each access in binary and one-hot form, and the field metadata. In lane order its prior matrix is zero on and above the diagonal and its same-word matrix is symmetric, so it keeps one triangle of each (496 bits) and the same-word diagonal as a lane enable. A block slot holds the tag, the response mask, the rotation, the byte offset and the first row of its block. The row of each sub-bank is the first row, or the next row for a sub-bank below the rotation, and is formed from the slot's flops in the issue stage. Only the block slots of the host and DMA fill ports also hold the write data and byte enables of every sub-bank.

.. list-table::
   :header-rows: 1

   * - Slots
     - Requesters
     - Bits per slot
   * - 0 to 2
     - load-store
     - 4,948
   * - 3 to 11
     - CRC, egress, DMA
     - 87
   * - 12 to 15
     - host, DMA fill
     - 1,239

Every cycle, each sub-bank grants one access: the ingress write if ingress takes the sub-bank, otherwise the oldest slot with a pending access to it. Within a lane slot the first pending access of the sub-bank, in lane order, is served. A slot whose insert owes a merge write in a sub-bank keeps it until the write is granted. A request leaves the window at the end of the cycle in which its last access is granted, and its slot can accept a new request one cycle later. Only one slot of a requester leaves per cycle, the oldest first, so that two responses of one requester never fall in the same cycle. A slot held back this way leaves in a later cycle with no access pending.

Grant and issue
~~~~~~~~~~~~~~~

The path from the window to the macros has two registered stages, so that every wire across the unit starts and ends at a flop. The grant stage is the window, which reads only flops: in every cycle each sub-bank picks the ingress write or its oldest candidate slot, and for a lane slot the access that it serves, and the pending state, the registered copies and the retirement are updated from that pick. The pick is registered per sub-bank. In the next cycle the issue stage (``bmt_ldm_issue``) selects the granted access next to the window, from the slot's flops or the registered ingress word: its row, write enable, byte enables, write data and merge keep bits. Only that word and its controls travel point to point to the RAM input register of the sub-bank, which is placed beside its column of macros. The issue stage arbitrates nothing, and no slot state is sent to the columns.

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Holds, per sub-bank
   * - ``window_issue_grant_q``
     - ``bmt_ldm_window``
     - the winner (ingress or a slot), the access index of a lane slot, and whether the access is a plain access, the read of a merge or the write of a merge
   * - ``issue_ram_en_q``
     - ``bmt_ldm_issue``
     - the RAM enable of the issued access
   * - ``issue_ram_word_q``
     - ``bmt_ldm_issue``
     - the row, write enable, byte enables and write data of the issued access, with the held read data ORed in for the write of a merge

Each sub-bank issues its grants in the order they were made, one per cycle, and the ingress write passes the same two stages. The RAM therefore performs the accesses to a sub-bank in grant order, and the ordering rules below, which follow from the grants, hold at the RAM.

Everything that the return path needs from a slot (the tag, the response mask, the rotation, the byte offset, the field shifts and the same-word groups) is taken from the slot at the grant and travels with the access. A slot that leaves the window at its last grant takes a new request one cycle later at the earliest, and the new request's words are written at the end of that cycle, after the issue stage has read the old request's access. Neither the issue stage nor the return path can therefore mix a field of the new request into the old request's access or response.

Ordering
~~~~~~~~

An address lives in exactly one sub-bank, and each sub-bank serves the window in age order. Accesses to one address are therefore performed in window-entry order, and a request enters the window in the cycle after it is accepted.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two requests of one requester
     - performed in the order accepted, for every byte they share
   * - Requests of two requesters accepted in different cycles
     - the earlier accepted one first, for every byte they share
   * - Requests of two requesters accepted in the same cycle
     - the lower requester index first
   * - Lanes of one scatter writing the same byte
     - the highest lane wins
   * - Lanes of one field insert writing the same bit
     - the highest lane wins
   * - A field insert and a younger access to its words
     - the insert's write first, for every bit the insert changes
   * - Ingress write presented in cycle *t* and a request accepted in cycle *t* or later
     - the ingress write first
   * - Ingress write and a request accepted before cycle *t*
     - either order for every byte, except a byte that an insert merges: its value is then not defined, because the insert's write puts back the kept bits that it read before the ingress write

Requesters must therefore keep requests that are still outstanding away from the bytes of a new ingress write. The ring protocol does this, because a requester reads ring bytes only after ingress has written them and ingress writes only released space.

Ingress
-------

The ingress port writes one 64-byte block per cycle at a 4-byte aligned address with any strobes. It has no ready and is never refused. The write is registered and takes the sub-banks of its strobed words in the next cycle, when window accesses to those sub-banks wait, and is then issued like a window access. A write presented in cycle *t* is granted in *t* + 1, is in the RAM input registers at the end of *t* + 2 and is written at the clock edge that ends *t* + 3. Ingress writes are not part of the window and get no response.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Acceptance to response, no conflict
     - 6
   * - Extra cycles of a lone lane request
     - the largest load of one sub-bank, less 1, where a read of a distinct word or a plain write counts 1 and a read-merge-write counts 3
   * - Field extract of one field of 16 frames at ring placement
     - no extra cycle, for a field of one or two words at any offset
   * - Block requests per port, no conflict
     - 1 per cycle on the load-store, CRC, egress and both DMA ports, 1 every 2 cycles on the host port
   * - Back-to-back 16-lane gathers to random words
     - 1.31 on average, measured by ``make test-ldm`` (``ldm_gather_rate``)
   * - Back-to-back 16-lane field extracts at ring placement, random offset and width
     - 1.00 on average, measured by ``make test-ldm`` (``ldm_field_rate``)

The 6 cycles are acceptance and decode, grant, issue, RAM access, data capture and response assembly. A conflict delays only the accesses that lose, and the response still marks completion, so code that waits on the response needs no knowledge of the latency. The requirement for back-to-back gathers is at most 3 cycles on average. Three load-store slots let a gather's conflicts overlap the accesses of the next two.

A slot accepts a new request two cycles after its previous one at the earliest, so two slots carry one block per cycle with no slack. A block that loses one sub-bank to an older request (for example a scalar load in the same cycle) finishes a cycle late, and with two slots the stream would lose that cycle. The CRC, egress and two DMA ports have three slots for this reason. A late block then only delays the responses behind it by a cycle, because one slot of a requester leaves per cycle, and the stream keeps one block per cycle.

Reset and busy
--------------

The core reset ``rst_n`` is asynchronous and active low. It empties the window and the issue stage and drops every request in flight without a response, together with every ingress write presented in the three cycles before it. RAM contents are kept. ``ldm_busy`` is set while a request is in the window or waits for its response, and while an ingress write is in the ingress register or an ingress or window access is in the grant or issue registers on its way to the RAM.

RAM wrapper and macros
----------------------

``bmt_ram_sp`` is the single-port RAM wrapper for every RAM of the core. Read data is valid in the cycle after a read (``en`` set, ``we`` clear) and holds until the next read. In simulation and by default it is a flop array with byte enables.

With ``BMT_ASAP7`` defined, an array of byte-wide columns whose depth is a multiple of 512 is tiled with ``fakeram_512x8``: one macro per byte column for every 512 rows. The PDK macro has no write mask, so byte columns keep unaligned stores to single-cycle writes. A write enables only the columns of its byte enables, and a read enables every column of the addressed row. The macro's output is valid only in the cycle after a read, so the wrapper holds the last read word in flops. Any other shape stays a flop array.

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape
     - Macros
   * - Data memory, 256 KB
     - 32 sub-banks of 2,048 x 32
     - 32 x 4 rows x 4 columns = 512
   * - Data memory, 64 KB (layout size)
     - 32 sub-banks of 512 x 32
     - 32 x 1 row x 4 columns = 128
   * - Instruction memory
     - 4,096 x 128
     - 8 rows x 16 columns = 128

The layout size therefore uses 256 macros. Simulation models of the macros are in ``rtl/mem/macros`` and are listed in ``rtl/mem/macros.f``. They drive unknown data except in the cycle after a read, so a simulation with random X values tests the wrapper's hold path.

``bmt_ram_1r1w`` is the wrapper for arrays with one read port and one write port. Every write writes a whole word. Read data is valid in the cycle after ``rd_en`` and holds until the next read, and a read of the word written in the same cycle returns the old word. In simulation and by default it is a flop array.

With ``BMT_ASAP7`` defined, ``bmt_ram_1r1w`` tiles the array with the ASAP7 register files: ``fakeregfile_32x46`` for 32 words, ``fakeregfile_64x64`` for 64 words, and ``fakeregfile_128x64`` for every 128 words of a deeper array. The last column is padded. The register files read on the rising edge of ``rclk`` (218 ps clock to output in their Liberty files) and write on ``wclk``, and both clocks are tied to the core clock. The write mask is tied to all ones. The wrapper holds the last read word in flops, as ``bmt_ram_sp`` does. An array of up to 4,096 bits, or with fewer rows than half the register file's depth (under 16 words), stays a flop array, because a register file would leave most of its rows empty. Any other depth is padded to whole register files, so a 16-word array uses the first half of each ``fakeregfile_32x46``. Synthesis refuses a flop memory of more than 4,096 bits, so with ``BMT_ASAP7`` the wrapper stops the elaboration of an array that is larger but has fewer than 16 words, and such an array is split into columns by its user. The simulation models (``rtl/mem/macros/fakeregfile_*.sv`` on ``bmt_regfile_model``) drive unknown data except in the cycle after a read.

``make test-ram`` tests ``bmt_ram_1r1w`` alone in five shapes, each with ``BMT_ASAP7`` and the models and without: 16 x 512, 32 x 221, 64 x 513, 256 x 64 and 4 x 1,024. For each build it first counts the register files in the elaborated wrapper and fails unless they are the ones the rule above gives: 12 and 5 ``fakeregfile_32x46``, 9 ``fakeregfile_64x64``, 2 ``fakeregfile_128x64`` and none with the define, and none without it. It also elaborates a 4 x 1,111 wrapper with the define and fails unless the wrapper refuses it. It then writes every word, drives 200,000 cycles of random writes, reads and idle runs, a fifth of them a read and a write of the same word, and compares the read data in every cycle after the first read with a word array: the word read in the cycle before, the word of the last read while no read follows, and the old word after a read of the word written in the same cycle. The flops and RAM contents start random.

``bmt_fifo_ram`` keeps a FIFO in ``bmt_ram_1r1w``. It reads the head out of the RAM ahead of its pop, so it holds one entry more than its depth, and an entry written while the FIFO is empty goes straight to the head register. Its latency and rate are therefore those of a flop FIFO. The full and empty flags of the RAM are flops, loaded every cycle with the flags of the next count, so ``in_ready`` and the choice between the RAM and the head register come from flops and not from the pointer subtraction. ``make test-job`` runs a second build of the job DMA with ``BMT_ASAP7`` and the models.

``bmt_rob_ram`` keeps the data of a reorder buffer in ``bmt_ram_1r1w``. An entry is written by its tag when its data arrives and is read in order. The unit keeps the valid bit of each entry and the head pointer in flops, and ``bmt_rob_ram`` reads the data of the next head a cycle ahead of its pop. When the head moves onto an entry that is already filled, that entry is read in the same cycle. When the data of the next head arrives, the RAM read of that cycle would return the old word, so the arriving data is taken into a bypass register and given out instead. The head's data is therefore ready in every cycle in which its valid bit is set, and pops, fills and rates are those of a flop array. An entry is read only once it is filled and is filled only while empty, so the RAM never reads a word in the cycle it is written. The reorder buffers of the CRC reader and the DMA write path, which were flop arrays read through a 16-way multiplexer, are kept this way. The CRC reader loads the head's data into its output register when it pops, and the DMA write path shifts it to the beat's host offset for the write data. ``make test-ccu`` and ``make test-dma`` each run a second build with ``BMT_ASAP7`` and the models, with random initial contents, whose test names end in ``_macros``. ``bmt_rob_ram_chk`` compares the head's data with the last data written to its entry in every cycle in which the entry is valid.

Every array of more than 4,096 bits in the design is listed below with its mapping. Combinational arrays and arrays of the data memory window, whose slots are all read every cycle, are not RAMs and are listed as flops where they hold state.

.. list-table::
   :header-rows: 1

   * - Array
     - Unit and file
     - Size in bits
     - Mapping
   * - Data memory sub-banks
     - ``bmt_ldm``
     - 32 x 2,048 x 32 (layout size 32 x 512 x 32)
     - ``bmt_ram_sp``, ``fakeram_512x8``
   * - Instruction memory
     - ``bmt_fetch``
     - 4,096 x 128 = 524,288
     - ``bmt_ram_sp``, ``fakeram_512x8``
   * - Packet buffer of the job DMA
     - ``bmt_job_feed``
     - 64 x 513 = 32,832
     - ``bmt_fifo_ram``, 9 x ``fakeregfile_64x64``
   * - Result write data of the job DMA
     - ``bmt_job_result``
     - 32 x 576 = 18,432
     - ``bmt_fifo_ram``, 13 x ``fakeregfile_32x46``
   * - Descriptor buffer of the job DMA
     - ``bmt_job_fetch``
     - 32 x 221 = 7,072
     - ``bmt_fifo_ram``, 5 x ``fakeregfile_32x46``
   * - tx descriptor queue
     - ``bmt_pkt_txq``
     - 32 x 151 = 4,832
     - 16 x ``bmt_ram_1r1w``, flops (16 banks of 2 words)
   * - Load-store queue
     - ``bmt_lsu_queue``
     - 4 x 692 = 2,768 payload and 4 x 419 = 1,676 checked fields
     - ``bmt_ram_1r1w``, flops (4 words), for the payload; the checked fields are flops
   * - Queue instruction buffer of the load-store unit
     - ``bmt_lsu_pktq``
     - 4 x 1,057 = 4,228
     - 2 x ``bmt_ram_1r1w``, flops (4 words of 529 and 528 bits)
   * - Read reorder buffer of the CRC reader
     - ``bmt_ccu_reader``
     - 16 x 512 = 8,192
     - ``bmt_rob_ram``, 12 x ``fakeregfile_32x46``
   * - Read reorder buffer of the DMA write path
     - ``bmt_dma_wr``
     - 16 x 512 = 8,192
     - ``bmt_rob_ram``, 12 x ``fakeregfile_32x46``
   * - Return buffer of the data memory
     - ``bmt_ldm_return``
     - 16,384 data and 8,640 metadata
     - flops; up to 32 words are written per cycle, into several slots
   * - Window slots of the data memory
     - ``bmt_ldm_window``
     - 20,583
     - flops; every slot is read by every sub-bank's grant in each cycle

The job DMA's three arrays use 27 register files and the two reorder buffers 24 more. Each reorder buffer uses the first 16 of the 32 words of its register files. The job DMA's FIFO of result bursts awaiting their write responses (``u_bq_fifo`` in ``bmt_job_result``) keeps only the completion and the flag that the burst closes it, 32 x 105 = 3,360 bits, so it stays a flop array in both builds.

The return buffer and the window slots are not RAMs and stay flops. In one cycle every sub-bank can return a word into the return buffer, and the words of one cycle belong to several slots, because the sub-banks grant different slots. Three load-store slots can even capture the same lane position in one cycle. The window is read the other way round: each of the 32 sub-banks picks its access from every slot in every cycle. Split by sub-bank, either array would become columns of at most three words, far below the 16 rows at which the wrapper uses a register file.

The tx descriptor queue keeps its 32 descriptors in 16 banks of ``bmt_ram_1r1w``, and entry *e* is held in bank *e* mod 16. A ``TXPUSH`` writes up to 16 consecutive entries behind the tail, which always fall in distinct banks, so every bank takes at most one write per cycle. Each lane's descriptor goes to the bank whose distance from the tail equals the lane's rank. In every cycle the queue reads the head and the entry behind it from their two banks, so the banks' read data hold the head of the next cycle whether or not egress pops. A descriptor written in the cycle before it becomes the head, into an empty queue or behind a last entry that egress pops, is taken from a bypass register for that one cycle. Egress therefore sees the head with the same valid and descriptor timing as with the former flop array, and the head multiplexer selects one of 16 banks instead of 32 entries. A bank holds 302 bits, so the wrapper keeps it as flops also with ``BMT_ASAP7``. The read data registers of the banks add 16 x 151 flops.

The queue instruction buffer of the load-store unit keeps its four entries of 1,057 bits in two ``bmt_ram_1r1w`` side by side, one for bits 528:0 and one for bits 1,056:529, which share the addresses and enables. A single wrapper of 4,228 bits would stay a flop array with ``BMT_ASAP7``, because it has fewer than 16 words, and synthesis refuses a flop memory of more than 4,096 bits. EX1 writes the tail whether or not the instruction commits, and only the tail pointer waits for the commit, as before. In every cycle the buffer reads the entry that is the head in the next cycle, which is the entry behind the head when the port takes the head. An entry pushed in the cycle before it becomes the head comes from a bypass register for one cycle. The count seen by the issue logic, the port handshake and the oldest age (``oldest_valid``, ``oldest_seq``) keep their cycle timing, so ``rxpop``, ``rxstat`` and ``rxmeta`` still run one every 3 cycles.

``bmt_pkt_txq_chk`` and ``bmt_lsu_pktq_chk`` are bound into the two queues (``rtl/check/pkt_chk.f`` and ``rtl/check/lsu_chk.f``). Each keeps its own flop copy of the entries, written as the queue's rules place them, and asserts that the head equals the copy's head entry whenever the queue is not empty and that the head holds until it is taken. They also assert that the head is read from the RAM in the cycle before it is used unless the bypass register holds it, that the pointers agree with the count, that writes go only to free entries, and in the tx queue that no bank takes two lanes in one cycle. ``make test-pkt`` runs ``pkt_txq_stream`` (seeds 27 and 28) for the tx queue: 3,600 descriptors of staged segments and metadata, pushed in batches of 0 to 16 lanes while egress readiness and segment lengths change, so that the queue runs empty, fills to 32 entries and wraps, and every frame is compared with its descriptor. Egress takes a descriptor at most every other cycle, so a wrong head in the cycle after a pop reaches only the age output (``pkt_core_age_seq``). On a copy of the queue without the bypass after a pop, ``pkt_txq_stream`` failed on the checker alone, and passed with the checker left out.

The load-store queue keeps in flops only the fields that its issue decision and its ring and unread-range checks read: the kind, address, byte spans, lanes and lane words, ring bytes, empty flag and sequence number. The write data, byte strobes, field widths and shifts and the write-back fields are read only when the head leaves, and they are kept in ``bmt_ram_1r1w``. The payload of the next head is read a cycle ahead. The RAM reads the entry that is already stored, which is the head while it is the only entry and the entry behind it otherwise. A side register takes the other candidate, the entry written in EX1 or the head itself, and in the next cycle the registered pop chooses between the two. A request therefore leaves the queue in the same cycle as with the flop array, and the pop never selects the wide payload. With four words the RAM stays a flop array in both builds, so the payload takes 2 x 692 more flops than before, for the side register and the RAM's read register.

``bmt_lsu_chk`` keeps its own copy of every queue entry and asserts that the head, with its payload, equals the entry written for it whenever the queue holds one. It also asserts that the queue uses the RAM's read data only in the cycle after a read, and that the RAM never reads the slot written in the same cycle. On a copy of the tree whose queue swapped the two payload candidates, ``ldst`` and ``vldst`` failed on the head assertion. On a copy that did not read the RAM while the queue held one entry, ``ldst``, ``vldst`` and ``gather`` passed, because their heads never wait, and ``pkt_cut_through`` failed on the head assertion and the read assertion.

Checkers
--------

``bmt_ldm_chk`` and ``bmt_ldm_window_chk`` are bound into ``bmt_ldm`` and ``bmt_ldm_window`` by ``rtl/check/bmt_ldm_bind.sv`` and listed in ``rtl/check/ldm_chk.f``.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Request stable
     - a request not taken is held unchanged
   * - Response owed
     - a response carries a tag for which a request is outstanding
   * - Response in time
     - an outstanding request is answered within the response bound, counted in cycles without ingress after the previous response
   * - Busy
     - busy is set while a request is outstanding
   * - Block only
     - only the load-store port sends lane requests
   * - Ingress
     - every strobed ingress word is in the RAM input register, with its data and strobes, three cycles after it is presented
   * - Slot allocation
     - a slot is allocated only when empty
   * - Registered copies
     - the first owed accesses and the candidate sub-banks of each lane slot equal their definitions from the pending state of the cycle
   * - Age order
     - any two valid slots are ordered one way
   * - One grant
     - a sub-bank grants at most one slot or ingress per cycle, and a lane slot at most one lane per sub-bank
   * - One retire
     - at most one slot of a requester leaves the window per cycle
   * - Starvation
     - a slot leaves the window within the starvation bound, counted in cycles in which ingress takes no sub-bank
   * - Merge atomic
     - while a slot owes a merge write in a sub-bank, no other slot is granted that sub-bank
   * - Merge data
     - a merge write is granted only for an owed write, no earlier than two cycles after its read grant, so that it is issued while its read data is held at the column
   * - Issued word
     - the access in a sub-bank's RAM input register is the access granted there two cycles before, with the row, byte enables and write data (ahead of a merge) of the granted request's own word (``a_issue_word_granted``)
   * - Return fields
     - the fields that the return path takes for a response are those of the request whose accesses were granted, also when its slot takes a new request in the next cycle (``a_return_fields_at_grant``)
   * - Inactive lane
     - a lane write request gives no access to a lane that is off
   * - Two-word lane
     - a field lane that reaches the next word gets an access to it
   * - Decoded first accesses
     - the first pending accesses and the pending sub-banks that the decoder gives a lane request equal their definitions from its pending accesses
   * - Read only
     - the CRC, egress and DMA ports send no write

The starvation bound is 525 grant cycles: three lane slots of at most 32 merges of three cycles, thirteen block slots of at most 17 accesses, and one retire cycle each. In a cycle without ingress the oldest slot is granted at least one access, waits for the write grant of its merge, or leaves the window. The response bound is the starvation bound and 9 cycles, 534 in all.

Testbench
---------

``make test-ldm`` builds the unit testbench in ``build/ldm`` three times (flop RAMs at 64 KB and 256 KB, and the macro models at 64 KB) and runs it. The 256 KB and macro builds run the three random tests, and the macro build also the three pipeline tests at the end of the table. A plain byte-array model applies every request in window-entry order, as recorded at the ports, and checks the data of every read and, at the end of each test, the whole memory. It applies a field bit by bit from the byte address, bit offset and width of each lane, and derives nothing from the shift and word fields of the request. The random tests include field requests on the load-store port. Every test also fails on any checker error.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``ldm_smoke``
     - an unaligned block write, its read back and a gather
   * - ``ldm_random_mix``
     - all ports at random rates over the whole memory: block reads and writes at random offsets and strobes, gathers and scatters with repeated words, host 8-byte accesses, ingress writes
   * - ``ldm_random_idle``
     - the same over 8 KB with bursts of valid and idle cycles on every port
   * - ``ldm_hotspot_order``
     - all ports on 256 bytes, for per-address order
   * - ``ldm_lane_conflicts``
     - lone requests whose latency must equal the base latency plus the sub-bank load less 1: block reads on every port and block writes on every port that writes, 16 lanes in one sub-bank, 16 lanes on one word, and 600 random requests
   * - ``ldm_starvation``
     - every port always valid on 1 KB, with the largest latency within the response bound
   * - ``ldm_reset_mid_traffic``
     - three core resets under load, then traffic and a memory check that skips the bytes of writes lost in the reset, and a lone ingress write 1 to 6 cycles ahead of a reset, which must be kept from 4 cycles ahead, with ``ldm_busy`` set in each of the 3 cycles after it
   * - ``ldm_gather_rate``
     - 4,000 back-to-back gathers to random words, printing the cycles per gather and failing above 3
   * - ``ldm_crc_stream_rate``, ``ldm_lsu_stream_rate``, ``ldm_dma_read_stream_rate``, ``ldm_dma_write_stream_rate``
     - 4,000 back-to-back block reads (block writes on the DMA fill port in the last) at random offsets on one port, failing below one block per cycle
   * - ``ldm_dma_both_rate``
     - 4,000 block reads on the DMA port and 4,000 block writes on the DMA fill port at once, as 64-byte aligned streams and at random offsets, printing the cycles per block of each port and failing above 1.05 for the aligned streams
   * - ``ldm_ingress_stream``
     - an ingress write in every cycle beside random window traffic
   * - ``ldm_field_sweep``
     - an insert and an extract for every width 1 to 32 at every bit offset 0 to 7, with lanes at byte offsets 0 to 3 and lanes whose second word is in the next row, followed by a check of the whole memory
   * - ``ldm_field_latency``
     - lone field requests whose latency must equal the base latency plus the sub-bank load less 1: two-word fields of 16 frames at ring placement, 16 lanes on two words, lanes sharing words, and 300 random requests
   * - ``ldm_field_race``
     - 300 rounds of two inserts into one byte in consecutive cycles, followed at once by an extract, a block load, a scatter and a wider insert on the same words, beside host accesses to them
   * - ``ldm_field_rate``
     - 4,000 back-to-back extracts of one field of 16 frames at ring placement, failing above one cycle per extract
   * - ``ldm_merge_distance``
     - an insert that merges, with a load-store or CRC load, a scatter, an extract, a second insert, a host or DMA fill write or an ingress write to the same words 8 cycles ahead of it to 8 cycles behind it, 660 rounds, each ending with a read back
   * - ``ldm_slot_reuse``
     - on every requester, a slot that retires and takes a new request in the next cycle, with distinct tags, and the tag and data of each response checked; then two slots of each block port held behind a 16-lane insert while 16 blocks stream through the third at one request every 2 cycles
   * - ``ldm_ingress_meet``
     - a gather, a field insert, a block read on every read port and a block write on every write port, accepted 4 cycles ahead of to 4 cycles behind an ingress write on one sub-bank, with the order of the ordering table
   * - ``ram_sp_512x32_macros``, ``ram_sp_2048x32_macros``, ``ram_sp_4096x128_macros``, ``ram_sp_4096x128_flops``
     - the RAM wrapper alone in the shapes of both sub-bank sizes and of the instruction memory: random reads, byte-masked writes and idle cycles against a byte array, with the read data checked in every cycle after the first read

Known limits
------------

* Writes of several lanes to one word take one cycle each, because they are not merged before the window. Inserts of several lanes into one word with partly covered bytes take three cycles each.
* A merge keeps its whole sub-bank for three grant cycles, also from younger accesses to other words in it, because the grant loop compares no addresses.
* The return network holds a 32-word buffer per slot and a 32-to-1 word multiplexer per lane of the load-store slots. Its area has not been measured by synthesis.
