Data memory
===========

The data memory ``bmt_ldm`` holds ``DMEM_BYTES`` of single-port RAM in 16 banks of 32 bits. Five requesters share it through a bank arbiter, and the ingress ring writer writes into it beside the arbiter. A 64-byte access at any byte address is served in one cycle, and a 16-lane gather or scatter is served in as many cycles as its most loaded sub-bank needs.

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
     - 1
     - block
   * - ``LDM_REQ_DMA``
     - DMA
     - 1
     - block
   * - ``LDM_REQ_HOST``
     - host port
     - 1
     - block

Only the load-store port accepts lane requests, because only its slots carry the lane crossbar. A lane request on another port is flagged by the checker and is served as a block request.

Every accepted request, read or write, gets exactly one response: ``ldm_all_rsp[k].valid`` is set for one cycle with the request's own tag once all its accesses are performed. A write's response carries zero data. The slots of the load-store and CRC ports finish independently, so their responses can return in another order than the requests were accepted. Use the tag to match them, and keep tags of outstanding requests distinct.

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

Only the words that hold a strobed byte are accessed, so an 8-byte host access uses two or three sub-banks. A block read with no strobe set reads all 64 bytes. The strobes of a lane read are ignored.

Several lanes of one request may name the same word. A read of one word is served by one access, and every lane that names it gets the data. Writes of several lanes to one word are performed one after another from the lowest lane upwards, so for a byte written by several lanes the highest lane wins.

Field insert, which is not built in this release, will read, merge and write words whose bits it changes, because the sub-banks have byte enables only. Its write must count as pending from the moment the insert enters the window, and younger accesses to its words must wait until that write is granted. Two inserts into one byte in consecutive bundles (DSCP and then ECN of one traffic-class byte) would otherwise both read the old byte, and the first update would be lost.

Arbitration
-----------

Accepted requests wait in a window of nine fixed slots, each owned by one requester. An age matrix orders the slots by the cycle they were accepted in. Requests accepted in the same cycle are ordered by requester index, and the lower index is older. A slot is never moved or compacted.

A request is decoded in the cycle it is accepted: its words are rotated into sub-bank order, and for a lane request the sub-bank of every lane, the order of lanes within a sub-bank and the groups of lanes that read the same word are computed. The grant loop therefore only has to pick, for every sub-bank, the oldest slot that still needs it.

Every cycle, each sub-bank grants one access: the ingress write if ingress takes the sub-bank, otherwise the oldest slot with a pending access to it. Within a lane slot the lowest pending lane of the sub-bank is served. A request leaves the window at the end of the cycle in which its last access is granted, and its slot can accept a new request one cycle later. Only one slot of a requester leaves per cycle, the oldest first, so that two responses of one requester never fall in the same cycle. A slot held back this way leaves in a later cycle with no access pending.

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
   * - Ingress write presented in cycle *t* and a request accepted in cycle *t* or later
     - the ingress write first
   * - Ingress write and a request accepted before cycle *t*
     - either order

Requesters must therefore keep requests that are still outstanding away from the bytes of a new ingress write. The ring protocol does this, because a requester reads ring bytes only after ingress has written them and ingress writes only released space.

Ingress
-------

The ingress port writes one 64-byte block per cycle at a 4-byte aligned address with any strobes. It has no ready and is never refused. The write is registered and takes the sub-banks of its strobed words in the next cycle, when window accesses to those sub-banks wait. Ingress writes are not part of the window and get no response.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Acceptance to response, no conflict
     - 5
   * - Extra cycles of a lone lane request
     - the largest number of accesses to one sub-bank, less 1
   * - Block requests per port, no conflict
     - 1 per cycle on the load-store and CRC ports, 1 every 2 cycles on the others
   * - Back-to-back 16-lane gathers to random words
     - 1.31 on average, measured by ``make test-ldm`` (``ldm_gather_rate``)

The 5 cycles are acceptance and decode, grant, RAM access, data capture and response assembly. A conflict delays only the accesses that lose, and the response still marks completion, so code that waits on the response needs no knowledge of the latency. The requirement for back-to-back gathers is at most 3 cycles on average. Three load-store slots let a gather's conflicts overlap the accesses of the next two.

A slot accepts a new request two cycles after its previous one at the earliest, so two slots carry one block per cycle with no slack. A block that loses one sub-bank to an older request (for example a scalar load in the same cycle) finishes a cycle late, and with two slots the stream would lose that cycle. The CRC port has three slots for this reason. A late block then only delays the responses behind it by a cycle, because one slot of a requester leaves per cycle, and the stream keeps one block per cycle.

Reset and busy
--------------

The core reset ``rst_n`` is asynchronous and active low. It empties the window and drops every request in flight without a response, together with an ingress write presented in the two cycles before it. RAM contents are kept. ``ldm_busy`` is set while a request is in the window or waits for its response, and while an ingress or window write is on its way to the RAM.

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
     - an outstanding request is answered within 170 cycles without ingress after the previous response
   * - Busy
     - busy is set while a request is outstanding
   * - Block only
     - only the load-store port sends lane requests
   * - Ingress
     - every strobed ingress word is written, with its data and strobes, two cycles after it is presented
   * - Slot allocation
     - a slot is allocated only when empty
   * - Age order
     - any two valid slots are ordered one way
   * - One grant
     - a sub-bank grants at most one slot or ingress per cycle, and a lane slot at most one lane per sub-bank
   * - One retire
     - at most one slot of a requester leaves the window per cycle
   * - Starvation
     - a slot leaves the window within 162 cycles in which ingress takes no sub-bank

The starvation bound is nine slots of at most 17 accesses and one retire cycle each. In a cycle without ingress the oldest slot is granted at least one access or leaves the window.

Testbench
---------

``make test-ldm`` builds the unit testbench in ``build/ldm`` three times (flop RAMs at 64 KB and 256 KB, and the macro models at 64 KB) and runs it. The 256 KB and macro builds run the three random tests. A plain byte-array model applies every request in window-entry order, as recorded at the ports, and checks the data of every read and, at the end of each test, the whole memory. Every test also fails on any checker error.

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
     - lone requests whose latency must equal the base latency plus the sub-bank load less 1: 16 lanes in one sub-bank, 16 lanes on one word, and 600 random requests
   * - ``ldm_starvation``
     - every port always valid on 1 KB, with the largest latency within 152 cycles
   * - ``ldm_reset_mid_traffic``
     - three core resets under load, then traffic and a memory check that skips the bytes of writes lost in the reset
   * - ``ldm_gather_rate``
     - 4,000 back-to-back gathers to random words, printing the cycles per gather and failing above 3
   * - ``ldm_crc_stream_rate``, ``ldm_lsu_stream_rate``
     - 4,000 back-to-back block reads at random offsets, failing below one block per cycle
   * - ``ldm_ingress_stream``
     - an ingress write in every cycle beside random window traffic
   * - ``ram_sp_512x32_macros``, ``ram_sp_2048x32_macros``, ``ram_sp_4096x128_macros``, ``ram_sp_4096x128_flops``
     - the RAM wrapper alone in the shapes of both sub-bank sizes and of the instruction memory: random reads, byte-masked writes and idle cycles against a byte array, with the read data checked in every cycle after the first read

Known limits
------------

* Writes of several lanes to one word take one cycle each, because they are not merged before the window.
* The return network holds a 32-word buffer per slot and a 32-to-1 word multiplexer per lane of the load-store slots. Its area and the grant loop's timing have not been measured by synthesis.
