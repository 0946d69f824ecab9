Pipeline
========

The pipeline of Bometa-DSP fetches one bundle per cycle, decodes all four syllables together, checks the whole bundle against the scoreboard and issues it to the four slots in one cycle. Slot 0 (scalar ALU, branches, loop set-up and lane control) executes inside the pipeline. Slots 1, 2 and 3 receive a micro-op and run in their own units. A bundle commits at the end of its first execute stage, and nothing of it changes architectural state before then.

The pipeline is ``bmt_pipe``. It contains fetch (``bmt_fetch``), decode and issue (``bmt_decode``, ``bmt_issue``), the scoreboard (``bmt_scoreboard``), the scalar registers and slot-0 ALU (``bmt_scalar``), lane control with the execution mask and the divergence stack (``bmt_lane_ctrl``), loop control (``bmt_loop_ctrl``), run control (``bmt_pipe_run``) and host debug access (``bmt_debug``).

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F
     - The address of the next fetch is chosen: a restart, a redirect from ID, or the prediction made in IF.
   * - IF
     - Instruction memory returns the bundle. In the predecode of syllable 0, ``jmp``, ``jal`` and a branch hinted taken send the next fetch to the target, and a bundle at the innermost loop end sends it to the loop start while the count is above one. All four syllables are decoded, and the decode enters ID with the bundle.
   * - ID
     - The decode is completed with the checks that need the loop state or the CRC contexts. The scoreboard is checked, the scalar, vector and mask registers are read, the branch condition is evaluated, and the breakpoints are compared. When everything is ready the bundle issues and the slot micro-ops are presented to the units.
   * - EX1
     - Slot 0 executes and the other slots run their first stage. Every fault of the bundle is known in this stage. The bundle commits at its end, or is killed whole.
   * - later
     - Multi-cycle slots write their results and clear their scoreboard bits.

F and IF overlap in one cycle, so a bundle reaches ID two cycles after its address was chosen. EX1 never stalls. A stalled bundle waits in ID and the bundle behind it waits in IF.

Branch and loop costs
---------------------

.. list-table::
   :header-rows: 1

   * - Instruction
     - Bundles lost
   * - ``jmp``, ``jal``
     - 0
   * - conditional branch, taken or not, as hinted
     - 0
   * - conditional branch against its hint
     - 1
   * - ``jr``
     - 1
   * - ``loop``, ``loopi`` (also with a count of zero)
     - 1
   * - ``lbrk``
     - 1
   * - end of a loop body, back to the start or out of the loop
     - 0
   * - ``dbany``, ``dball`` continuing at the target it is hinted for
     - 0
   * - ``dbany``, ``dball`` against its hint, or with no active lane
     - 1
   * - ``dpop``
     - 0
   * - pop at a reconvergence PC
     - 1 for each pop
   * - switch to the second path at a reconvergence PC
     - 1, or 2 when the bundle just ahead of the arrival is a ``dpop``, another step, or a divergent branch that can push

Code without divergent branches pays nothing for the divergence stack. For ``dbany`` and ``dball``, the target that the hint names is ``T`` when the hint is set and ``F`` otherwise.

A branch condition is computed from register values without forwarding. A branch, ``jr`` or ``loop`` whose register is written by the bundle just ahead of it therefore waits one cycle for the write.

Hardware loops
--------------

The loop state (depth, and start, end and remaining count of up to two loops) is kept in two copies. Fetch keeps a speculative copy that the IF predecode uses and updates at each loop end it passes. The architectural copy is updated at commit. ID works on the state after the bundle in EX1, which EX1 carries with it, or on the architectural copy when EX1 is empty. A set-up takes effect in ID and refetches the next bundle, so fetch always sees the new loop. On a redirect the fetch copy is reloaded with the state after the redirecting bundle, and while the core is halted it follows the architectural copy.

A set-up raises ``LOOP`` while two loops are active, or while one loop is active and the new end is not below the active end. The ends are compared as unsigned bundle addresses, and both checks apply whatever the count. A branch, jump or set-up in the bundle at the innermost loop end raises ``ILLEGAL``. An ``lbrk`` at the loop end pops the loop, and execution continues at the next bundle. A ``halt`` at the loop end leaves the PC at the bundle that the loop would execute next.

Divergence stack
----------------

The stack is kept in lane control as eight entries in a shift register, with the top entry at index 0 so that ID reads the top two entries without a search. A divergent branch or ``dpop`` in ID computes its stack update and its new ``EXEC`` from the ``EXEC`` that ID sees and the mask register. The update travels with the bundle and is written to the stack in EX1. Like the loop state, ID works on the stack after the bundle in EX1, so back-to-back divergent branches do not wait.

The stack is written in EX1 before the faults of slots 1 and 3 are known, so that its enables come from flops. When the bundle faults, the write is undone in the next cycle from a copy of the old top entry. The core is halting then, and debug accesses wait for the undo.

The steps at a reconvergence PC are prepared one cycle ahead. When a bundle enters ID, the match of its PC against the reconvergence PC of the top entry it will see, and of the entry below, is registered with it. A matching bundle does not issue. ID sends a step down the pipeline instead, which writes only ``EXEC`` and the stack at commit and is not reported in the trace. A pop leaves the bundle in ID, where it is checked again in the next cycle.

Fetch keeps a registered copy of the top entry's reconvergence PC and second path. When the bundle in IF is at that PC and the entry has a second path, the next fetch goes to the path's start and the bundle is marked, so the switch costs one bundle. The compare uses only flops, as the loop-end compare does. While the bundle in ID is a ``dpop``, a step, or a divergent branch that can push, the copy may be about to change, so fetch leaves the switch to ID, which redirects fetch itself and loses two bundles. A divergent branch can push unless one of its targets is its join and that join is the top entry's, in which case it only parks lanes or changes nothing. A pop that uncovers an entry which joins at the same PC and has a second path redirects fetch at once, so the switch after it costs one bundle.

Scoreboard
----------

Every scalar register from ``r1`` to ``r31``, every vector register and every mask register from ``m1`` to ``m7`` has a pending bit. A bundle sets the bits of all its destinations when it issues, and the write event of each destination clears its bit. A bundle issues only when none of its sources and destinations is pending, and otherwise the whole bundle waits. If a bundle is killed, the bits it set are cleared in its EX1 cycle.

The result of a slot-0 instruction in EX1 is forwarded to the bundle in ID, so dependent slot-0 instructions and slot-1, 2 and 3 operands issue back to back. Branch operands, the ``jr`` target and the ``loop`` count are not forwarded. A result written by a unit becomes readable one cycle after its write event.

A bundle also waits in ID in these cases:

* Slot 1 holds a syllable and the load-store unit is not ready.
* Slot 3 holds a syllable and the CRC unit is not ready.
* A ``cctx`` names a context that a command still uses.
* A ``ccrc``, ``csum``, ``ccrcsum`` or ``vguard`` names the context of a ``cctx`` in EX1.
* A ``vcupd`` would write in the cycle of a guard write (see below).
* A ``dbset`` follows a store that is in EX1 or not yet performed.
* A DMA command names a tag that is pending, or a ``dmwait`` names a tag that is pending.
* An access or command that the ordering logic still compares is 64 or more bundles older than the bundle in ID.

Every issued bundle takes the next 8-bit sequence number, and the load-store unit, the CRC unit and the DMA order their memory accesses by comparing these numbers modulo 256. A comparison is right only while the two ages lie less than 128 apart. The last rule keeps them within 64 plus the pipeline depth: the oldest load-store access not yet in the memory window, every engine command whose source is not yet read, the oldest load-store or CRC access not yet performed, the oldest queue instruction not yet taken by the packet port and the oldest ``txpush`` that the port still reads or holds for release hold issue once they lag 64 bundles behind. A long CRC with a store more than 128 bundles behind it into its unread source is the case that needs it (test ``age_wrap``). The hold costs nothing in code whose accesses complete within 64 bundles.

A store in the same bundle as ``dbset`` is not waited for. Place the store in an earlier bundle when the host reads the stored data after the doorbell.

CRC unit vector writes
----------------------

The CRC unit writes vector registers through one port (``ccu_vrf_wr``). Both ``vcupd`` and ``vguard`` set the scoreboard bit of their ``vd`` at issue like any other destination, and the write on that port clears it. A ``vcupd`` writes two cycles after it issues (ID in cycle *t*, EX1 in *t* + 1, the write in *t* + 2). A ``vguard`` writes once, after the CRC of its last block, at a time that ID cannot foresee, and that write never waits.

The unit therefore gives notice of a guard write. It asserts ``ccu_pipe_vwr_due`` in cycle *t* exactly when a guard write will be on the port in cycle *t* + 2. A bundle that holds a ``vcupd`` does not issue in a cycle where the notice is asserted. It stays in ID and can issue in the next cycle. The hold is one more ID stall, so the bundle is neither lost nor issued twice, a halt or single step finds it waiting like any stalled bundle, and its faults are raised in EX1 once it issues. While it waits no younger command can issue, so it waits at most one cycle for each guard write already in flight.

To keep the hold off the long paths into the issue decision, the notice comes from a flop in the unit, and the decode in IF registers a flag that slot 3 holds a ``vcupd`` with the bundle. The hold adds one AND of two flops to the stall.

The bound checker ``bmt_pipe_chk`` asserts that no ``vcupd`` issues while the notice is asserted, that a write follows every notice two cycles later, and that every write of the unit finds its register pending. It also follows each ``vguard`` destination from issue and asserts that its bit is pending from the cycle after issue until the unit's write or the kill of the bundle, and that the write clears it.

Load-store latency
------------------

A slot-1 access moves from EX1 into the load-store queue, leaves it for the data memory in the next cycle when nothing ahead of it waits, and is accepted by the memory window one cycle later. The table counts cycles from the bundle's issue in ID, without sub-bank conflicts, ring waits or queue stalls.

.. list-table::
   :header-rows: 1

   * - Access
     - Event
     - Cycles after issue
   * - loads, ``vld``, ``vldg``, ``vxtr``
     - accepted by the data memory
     - 3
   * - loads, ``vld``, ``vldg``, ``vxtr``
     - register write event
     - 10
   * - loads, ``vld``, ``vldg``, ``vxtr``
     - earliest issue of a bundle that reads the result
     - 11
   * - stores, ``vst``, ``vsts``, ``vins`` of whole bytes
     - memory write granted
     - 4
   * - ``vins`` with a partly covered byte
     - memory write granted (read at 4)
     - 6

A field whose bytes lie in two words costs no extra cycle when its two words are in different sub-banks. Extracts of one field of 16 frames at ring placement therefore issue back to back, one per cycle, and every sub-bank conflict adds a cycle to the result of the request that loses it. A partly covered byte makes an insert keep the sub-banks of its merged words for three cycles, and later requests that need those sub-banks wait for them.

Packet queue instructions
-------------------------

The queue instructions leave EX1 for a queue of four commands beside the load-store queue, in program order, and the head goes to the packet port as a ``pktq_cmd_t`` with a valid/ready handshake. The load-store unit is ready for a slot-1 syllable only when both queues have room for it and for the syllable in EX1, so a bundle with any slot-1 syllable waits in ID while four queue instructions wait for the port. Loads and stores never wait behind a queue instruction otherwise, and queue instructions never wait for the data memory.

The port takes a command in the cycle it is offered unless a ``txpush`` waits in it for room in the tx queue, acts in the next cycle and answers in the one after. The answer of ``rxpop``, ``rxstat`` and ``rxmeta`` goes to the load-store write port of the vector registers, which a load response takes first. To keep that answer from being lost, only one of these three is at the port or waiting for the write port at a time.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Event
     - Cycles after issue
   * - all queue instructions
     - taken by the port
     - 2
   * - ``rxpop``, ``rxstat``, ``rxmeta``
     - register write event
     - 5
   * - ``rxpop``, ``rxstat``, ``rxmeta``
     - earliest issue of a bundle that reads the result
     - 6
   * - back-to-back ``txseg``, ``txmeta``, ``txpush``
     - interval between commands
     - 1
   * - back-to-back ``rxpop``, ``rxstat``, ``rxmeta``
     - interval between commands
     - 3

A ``txpush`` that finds too little room in the tx queue stays in the port, and the queue instructions behind it wait. Loads and stores go on until the four-entry queue is full.

Ring release waits for ``pkt_order_t.perform``, the age of the oldest load-store access, CRC read or DMA data memory read that is not yet performed. The load-store unit hands out its data memory tags in issue order and frees them in that order, so the tag at its retire pointer belongs to the oldest access not yet answered. An answer that arrives early keeps its tag until the older ones are answered. ``bmt_lsu_order`` keeps the CRC block reads in the order the memory window accepts them, gives each the age of the oldest CRC command that still has bytes to read at that time, and retires them in order as well. The DMA reports the age of its oldest write command (``dmwr``, ``dmtwr``) that still has data memory reads to make or to see answered. The oldest of these, of the load-store queue and of the unread CRC commands is registered, which delays a release by one cycle. DMA read commands write data memory only and are not reported, so a release never waits for them.

The load-store checker asserts that a command stays unchanged until the port takes it, that every answer carries the tag of the oldest command taken and not yet answered, that at most two commands are open at the port, that the command queue neither overflows nor underflows, and that no command comes from a bundle that does not commit. ``bmt_lsu_order_chk`` asserts that the CRC read tracker never overflows, that every answer finds its read in flight, and that an access in flight and the DMA's age are reported in the next cycle. It also keeps its own record of the age each CRC block read was given when it was requested, the oldest command with bytes still to read, and asserts that the read's slot holds exactly that age until the read retires and that the reported age is never younger than it.

DMA
---

The DMA ``bmt_dma`` takes the slot-1 DMA commands through its own command port, beside the load-store unit. It registers the micro-op in EX1, checks it there and reports any fault with the other EX1 faults, and queues the command when the bundle commits. The two vector operands of a table command come from the slot-1 vector read ports. The micro-op is the packed struct ``dma_uop_t`` in ``bmt_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``pipe_dma_uop``
     - in
     - command in ID: op, tag, host address, data memory address, length, mask, ``EXEC`` and age
   * - ``vrf_dma_va``, ``vrf_dma_vb``
     - in
     - lane host offsets and lane data memory addresses of a table command
   * - ``pipe_all_commit``
     - in
     - the bundle in EX1 commits
   * - ``dma_pipe_ready``
     - out
     - the DMA can take a command in the next cycle
   * - ``dma_pipe_fault``
     - out
     - ``COMMAND`` or ``RANGE`` of the command in EX1
   * - ``dma_pipe_done``
     - out
     - one-cycle completion of a tag with its 2-bit status, at most one per cycle
   * - ``dma_host_err``
     - out
     - one-cycle pulse with a completion whose status is not zero

Each tag has one scoreboard bit. Issue sets it for a DMA command, a kill of the command's bundle in EX1 clears it again, and ``dma_pipe_done`` clears it when the command completes. A DMA command waits in ID while its tag is pending, as for a pending destination, and ``dmwait`` waits as for a pending source. The scoreboard keeps the 2-bit status of each tag's last completion, and ``dmwait`` reads it in ID and writes it to ``rd`` at commit through a write port of its own. The core reset clears the tag bits and the statuses together with the commands that the DMA drops. The DMA never receives a command on a pending tag, and its checker flags one.

A block command reads four scalar registers (``ra``, ``ra+1``, ``rb`` and ``rc``), and the other slot-1 syllables read at most two. The scalar register file therefore has two read ports that only DMA commands use (``SRD_S1_HIGH`` for ``ra+1`` and ``SRD_S1_LEN`` for ``rc``), ten in all. They cost two 32-bit read multiplexers with their forwarding compares, and no cycle: a DMA command issues in one cycle beside any other syllables. A table command reads ``va`` and ``vb`` through the two slot-1 vector read ports and ``mk`` through the slot-1 mask read port.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - DMA command issues in ID
     - *t*
   * - command checked in EX1 and queued by the DMA when the bundle commits
     - *t* + 1
   * - ``dmwait`` on the tag issues, at the earliest
     - one cycle after ``dma_pipe_done``
   * - ``rd`` of ``dmwait`` written at commit
     - one cycle after the ``dmwait`` issues
   * - a bundle that reads that ``rd`` issues, at the earliest
     - two cycles after the ``dmwait`` issues

The result of ``dmwait`` is not forwarded, so a bundle that reads it directly behind the ``dmwait`` waits one cycle.

Inside the DMA, the commands wait in a table indexed by tag, and a walker per direction cuts them into bursts, one burst per cycle. The read path writes each read beat to data memory as it arrives, whatever its ID, so no beat waits for another. The write path reads one data memory block per write beat and sends the beats in burst order. The memory master port ``bmt_dma_axi`` runs on ``rst_n`` and holds the ID pools, so that it can drain requests across a core reset. Each path reaches data memory through a port of its own with three window slots: the write path reads on ``LDM_REQ_DMA`` and the read path writes on ``LDM_REQ_DMA_FILL``. A slot takes a request every two cycles, so three slots let each path move one block per cycle, with a spare slot for a block that waits a cycle for a sub-bank. Each path keeps up to 16 data memory requests in flight (the write path in a reorder buffer of 16 beats), which covers the round trip through the window with room for sub-bank conflicts.

Two registers keep the memory port's handshakes short. The read path takes a read beat whenever its skid register is empty, and a beat that arrives while the beat ahead of it waits for a sub-bank, a slot or ring bytes not yet written is held there, so ``mem_rready`` comes from a flop and not from those checks. The command table takes the burst issue events of both paths, which follow from ``mem_arready`` and ``mem_awready``, one cycle late into its beat counts and issued flags. A command therefore counts as issued no earlier than its last burst is counted, and an answer, which comes at least a cycle after its burst, never finds a count below zero. In the lookaside build, where these ready inputs pass through the memory arbiter first, ``make synth-lookaside`` had put ``mem_awready`` through the count adders with 223 ps of negative slack and the ring check of a held beat through the read ready with 24 ps before these registers were added.

A synthesis of ``bmt_dma`` alone at the slow corner with 256 KB, run by hand with the synthesis script and not by a make target, met the 2,500 ps clock on every register-to-register path with 236 ps to spare (96,572 cells, 22,656 of them registers). The worst path, with 92 ps to spare, runs from the EX1 micro-op through the host range adder of the fault check to the fault output, which the constraints give 750 ps of output delay. In the whole build that path continues into the pipeline's fault handling. The ``mem_awready`` input reaches the select flops of the write walker with 237 ps to spare. The same run on the design before the source span was split over two cycles gave 201 ps on the table write's source bounds and 166 ps as the worst register-to-register path.

For younger stores the DMA reports the unread source of each write command on ``dma_lsu_unread``, one range per tag. A block write reports the bytes from its next read to its end. A table write reports the whole of data memory in the cycle it is queued, and from the next cycle the span from its lowest to its highest active lane until it completes, which holds an overlapping store longer than needed but never too short. The span is found by a tree of compares over the 16 lanes, in groups of four in EX1 and over the four groups in the cycle after, so that no part of the tree sits in the same cycle as the queue write. The load-store unit compares the store at the head of its queue with every range of an older command (``bmt_lsu_unread``), as it does for the CRC unit, and holds the store while they overlap. Loads never wait for these ranges.

The DMA takes the ring state of the packet port and registers it as a view of the unwritten ring bytes, their start and length and whether the ring base is among them. Each path checks the beat it is about to send to data memory against the view: the write path the block it reads, and the read path the block it writes. A beat that holds an unwritten byte waits until ingress has written it. Because the write path reads in order and the read path takes read data in order, the beats behind a waiting one wait too. The check compares the beat's start and the write pointer in both directions, which is enough because two circular ranges overlap only when one holds the first byte of the other.

For ring release the write path reports every tag that still has a burst in its queue or a read in its reorder buffer without an answer. The command table marks a write command as reading from its push until its last burst has left the walker and no such burst or read is left, and reports the oldest reading command by a tree of age compares, registered, as ``dma_order_valid`` and ``dma_order_seq``. Its age is already in the issue hold through ``dma_lsu_unread``, which stays valid until the command completes.

DMA testbench
~~~~~~~~~~~~~

``make test-dma`` builds the DMA alone with its checkers, at the 64 KB and 256 KB data memory sizes and with random initial state, and a third time at 64 KB with ``BMT_ASAP7`` and the register file models (test names ending in ``_macros``), and runs it against a C++ memory slave and a data memory model. The slave answers with random latency, returns beats of different IDs interleaved and out of order, applies random backpressure on every channel and injects SLVERR and DECERR. The testbench computes the bursts that each command must issue and the bytes it must move from the specification, checks every burst address and length, every write strobe and the memory contents at each completion, and fails on any checker error.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``dma_block_read_align``, ``dma_block_write_align``
     - blocks at five host and four data memory alignments, lengths 0 to 1,025
   * - ``dma_4k_crossings``
     - blocks that cross 1 KB and 4 KB boundaries, and the longest block
   * - ``dma_table_read``, ``dma_table_write``
     - 16 lanes in one page and in 16 pages, lanes across 1 KB and 4 KB boundaries, masked lanes, no active lane
   * - ``dma_faults``
     - ``COMMAND`` and ``RANGE`` at issue, inactive lanes unchecked, no transfer from a faulted command
   * - ``dma_error_responses``
     - random commands with error responses, status and interrupt pulse per command
   * - ``dma_tag_completion``
     - all eight tags at once, completing out of order, and reused at once
   * - ``dma_order_lsu``, ``dma_unread_range``
     - no data memory access before older load-store accesses entered the window, and the reported unread source
   * - ``dma_random_1`` to ``dma_random_3``, ``dma_random_window``
     - 3,000 random commands each on fixed seeds, printing the largest number of reads outstanding, which must reach 32 in ``dma_random_3``; the last with a data memory port of three slots that each take a request every two cycles, as the core's
   * - ``dma_rate_block``, ``dma_rate_block_window``, ``dma_rate_block_both``, ``dma_rate_table``
     - block transfer rates with an always-ready and a three-slot data memory port, one direction at a time and both at once, failing below 0.98 beats per cycle, and the issue time of a 16-lane table read
   * - ``dma_core_reset_traffic``, ``dma_rst_n_traffic``
     - core resets and block resets with bursts open, the slave reset with the block, and a command in the first cycle after each reset

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured by ``make test-dma``
   * - block read and block write, always-ready data memory port
     - 1.000 beats per cycle each
   * - block read and block write, data memory port of three window slots as in the core
     - 1.000 beats per cycle each
   * - block read and block write at the same time, each on its own port of three slots
     - 1.000 beats per cycle each (``dma_rate_block_both``)
   * - 16-lane table read
     - lane requests over 16 cycles, the last 21 cycles after commit, complete 70 to 86 cycles after commit with a 40-cycle memory
   * - largest number of reads outstanding
     - 32

The window takes one DMA block per cycle on each port (``make test-ldm``, ``ldm_dma_read_stream_rate`` and ``ldm_dma_write_stream_rate``: 1.000 cycles per block each), and both ports at once (``ldm_dma_both_rate``: 1.000 cycles per block on each port for 64-byte aligned streams, and 1.268 cycles per read block and 1.369 per write block at random offsets). Two blocks fit in the 32 sub-banks in one cycle only when their words fall in different sub-banks, so a block read and a block write at the same time reach one beat per cycle each when their data memory addresses are 64-byte aligned, and lose cycles to sub-bank conflicts otherwise. In the whole build (``make test-top``, ``dma_rate_both``) a 32 KB block read and a 32 KB block write at the same time, with 64-byte aligned data memory addresses and a memory that is always ready, moved 0.886 read beats and 0.988 write beats per cycle. The read beats arrive interleaved across IDs, so the data memory writes of the read path fall on either half of the sub-banks and collide with the reads of the write path.

Faults
------

.. list-table::
   :header-rows: 1

   * - Cause
     - Detected in
     - Condition
   * - ``ILLEGAL``
     - ID
     - unknown opcode, function or size in any slot, reserved slot-1 opcode, field width of 0 or above 32, loop end offset zero, control transfer at the loop end
   * - ``CONFLICT``
     - ID
     - two syllables write one register (both results of a CRC command count)
   * - ``LOOP``
     - ID
     - third nested loop, or an inner loop that does not end before the active one
   * - ``STACK``
     - ID
     - a divergent branch that needs a ninth entry, or ``dpop`` of an empty stack
   * - ``COMMAND``
     - ID
     - both results with a context wider than 32 bits, or a second result beyond ``r31``
   * - ``COMMAND``
     - ID
     - a DMA command with ``ra`` = ``r31``
   * - ``COMMAND``, ``RANGE``
     - EX1, CRC unit
     - length above 65,535, region beyond the data memory
   * - ``COMMAND``, ``RANGE``
     - EX1, DMA
     - block length above 65,535, host range past the top of the address space, data memory range beyond ``DMEM_BYTES``, each for active lanes only in a table command
   * - ``RANGE``, ``MISALIGNED``
     - EX1, load-store unit
     - access beyond the data memory or off its natural alignment; for ``vxtr`` and ``vins`` an active lane whose last field byte is beyond the data memory, and never ``MISALIGNED``

Faults found in ID travel with the bundle to EX1, where they are merged with the unit faults. The lowest slot is recorded. Within a slot ``ILLEGAL`` comes first, then ``CONFLICT``, then the checks of the slot, and a ``CONFLICT`` belongs to the lower of the two slots. The faulting bundle and the bundle that issues behind it are killed, the PC is set to the faulting bundle and the core halts. 

Run control
-----------

.. list-table::
   :header-rows: 1

   * - Request or event
     - Effect
   * - start
     - Fetch restarts at the PC and issue begins. The first bundle is exempt from the breakpoints.
   * - step
     - Exactly one bundle issues, exempt from the breakpoints. ``step_done`` is reported when it commits or faults.
   * - stop
     - No bundle issues from the next cycle. The bundle in EX1 completes.
   * - PC load
     - Sets the PC while halted.
   * - breakpoint
     - A bundle at an enabled breakpoint PC does not issue. The core halts with the PC at that bundle and reports ``bp_hit`` with the breakpoint index (0 when both match).
   * - ``halt`` syllable
     - No bundle issues after it. The core halts with the PC at the next bundle, and ``halt_instr`` is reported when it commits.
   * - fault
     - ``fault`` and the fault record (cause, slot, PC) are reported together. The core halts with the PC at the faulting bundle.

Events and the fault record are reported in the cycle after the commit or fault that caused them, in the same cycle as the halted state. While halted, the reported PC is the PC of the next bundle to issue. The pipeline reports busy while any bundle is in flight or any scoreboard bit is set.

Debug and instruction memory access
-----------------------------------

Debug accesses are accepted only while the core is halted. The pipeline waits until EX1 is empty and until the scoreboard bit of the named register is clear, then performs the access once and reports done with the read data in the same cycle.

.. list-table::
   :header-rows: 1

   * - Class
     - Read
     - Write
   * - scalar
     - ``r0`` to ``r31``, zero-extended
     - writes the register (``r0`` is ignored)
   * - vector, mask
     - forwarded to the vector register file
     - forwarded to the vector register file
   * - ``EXEC``
     - bits 15:0
     - writes ``EXEC``
   * - loop
     - index 0 (inner loop) and 1 (outer loop) give the start in bits 11:0, the end in 27:16 and the count in 63:32, and index 2 gives the number of active loops
     - ignored
   * - PC
     - the next bundle to issue
     - loads the PC
   * - divergence stack
     - entries and depth as the debug register map gives them
     - writes an entry below the depth, or the depth

The host reaches instruction memory in 64-bit halves while the core is halted. Half 0 of a bundle holds syllables 0 and 1. A request is accepted in the cycle that ready is asserted, and read data returns one cycle later.

Checkers and proofs
-------------------

The bound checker ``bmt_lane_chk`` follows the mask pushed at every level of the divergence stack from the ``EXEC`` that each divergent branch saw at commit, ORs in the lanes that a branch parks, and asserts that every pop restores exactly that mask. It also asserts that the depth never exceeds 8, that entries at or above the depth are zero, that no update pops an empty stack or pushes a full one, and that the reconvergence matches, the entry below the top and the fetch copy prepared a cycle ahead agree with the stack that ID sees. After a debug write of the stack it stops following the masks until the stack is empty again.

The bound checker ``bmt_lane_write_chk`` asserts that a lane that is off writes nothing: the byte enables of every vector ALU write of a vector or mask register lie inside the lanes of ``EXEC`` and the elements of the mask that the micro-op issued with, the byte strobes of ``vld`` and ``vst`` and the lane enables of ``vldg`` and ``vsts`` lie inside ``EXEC`` and the mask, and ``vcupd`` enables only the low two bytes of its active lanes. The bound checker ``bmt_lane_bank_chk`` asserts in every lane bank of the vector register file that a byte changes only under its write enable and then takes the write data.

The bound checker ``bmt_tag_chk`` follows the DMA tag scoreboard. It asserts that a DMA command or ``dmwait`` issues only on an idle tag, that an issuing command sets its tag, that a completion or a kill comes only for a pending tag and clears it, and that a tag rises and falls by no other event.

``make formal-lane`` runs three SymbiYosys proofs, which ``make formal`` includes and CI does not run.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Kind
   * - ``stack``
     - With free updates that respect the issue rules, free faults, undos and debug writes, every restore mask in the stack equals the mask pushed at its level with the parked lanes ORed in, the top entry that ID sees has that mask, the depth stays at or below 8 and the unused entries stay zero
     - bounded, 20 cycles, 16 lanes and 8 entries
   * - ``vrf``
     - A byte of a vector register lane bank changes only when a write port enables it, and then takes that port's data
     - complete, by induction
   * - ``valu``
     - Every vector and mask register write of the vector ALU enables only bytes of lanes on in ``EXEC`` and of elements on in the mask of its micro-op
     - complete, by induction at depth 6

Twenty cycles are enough to fill the stack and empty it again. The stack proof takes about 40 seconds, and the other two a few seconds each.

Trace
-----

Every committed bundle is reported with its PC, the PC of the bundle after it, its sequence number and its halt flag. Every slot-0 write of a scalar register other than ``r0`` (including ``jal``, ``dbrd`` and ``exget``) is reported in the cycle the register is written. ``dbrd`` reads the host-to-core doorbell at commit, so it sees a ``dbclr`` in the bundle just ahead of it.

Timing
------

Two paths set the cycle time of the pipeline. The IF path runs from the instruction memory output through the syllable-0 predecode and a 12-bit target add to the next memory address. The ID path runs from the branch operand read through the compare to the redirect of the memory address. To keep the ID path short, the branch and loop targets are added in IF, and the branch operands are read through one-hot register selects that are decoded in IF. Neither path passes through forwarding, and the loop-end compare in IF uses only flops. The reconvergence compare in IF also uses only flops, and its result only gates the predecoded jump. The reconvergence match in ID is registered when the bundle enters ID, so the switch and the pop start from flops and add no compare to the ID path.

The load-store queue decides in one cycle whether its head issues, and that decision loads the tag, pointer and sequence registers. Its ring check is therefore made a cycle ahead and registered. In every cycle ``bmt_lsu_ring`` checks the two entries that can be the head in the next cycle against the ring state of that cycle: the head itself, and the entry behind it in case the head leaves. When the queue is empty, or holds only the leaving head, the entry written in EX1 is checked in its place. Both results are registered, and in the next cycle the registered pop of the head selects one of them, so the issue decision reads flops. The selection is made after the flops because a selection ahead of them let synthesis share one compare between the two entries and put the pop in front of it. The selected result equals a check of the head against the ring state of the cycle before, and the queue issues in the same cycles as a check made in the issue cycle on a registered ring state, with no cycle added to an access.

A result that is one cycle old can only hold an access too long. Ingress moves ``wr_ptr`` forward over bytes it has written, so a late ``wr_ptr`` shows bytes as unwritten that are already written. A move of ``free_end`` or of ``active`` could show written bytes that are no longer written, so an access that touches the ring at all waits in every cycle in which either differs from the cycle before. The flag that an entry touches the ring is registered with the check. When ingress leaves its hold, ``wr_ptr`` moves from ``free_end`` back to the next frame's start, which makes released space unwritten that no program may access. ``bmt_lsu_chk`` asserts that the registered flags equal the check of the head against the ring state of the cycle before, and that no request issues to a ring byte that the current ring state shows as unwritten. On a copy of the tree whose queue kept the head's own result after a pop, ``pkt_cut_through`` failed on both assertions in the same cycle.

The queue checks three candidates each with its own ring checker: the head, the entry behind it and the entry written in EX1. The queue count and the last pop choose among the registered results, so neither the count's fanout nor the pop lies ahead of a compare. ``make synth-inline`` gives the queue's worst path, from the EX1 entry into its registered ring result, 162.5 ps to spare, and ``make synth-lookaside`` 179.7 ps. The issue decision no longer appears among the ten worst endpoints of either build. The vector ALU's EX1 operands, their per-byte copies, its micro-op and its decoded controls load whenever slot 2 of the ID bundle holds an operation, issued or not, and only ``valid_ex1`` follows the issue decision. Their enables therefore come from the slot-2 syllable register, not from the scoreboard and stall logic. This is safe because EX1 takes one cycle and every EX2 register loads only on ``valid_ex1``, so nothing reads the EX1 payload while ``valid_ex1`` is clear, and the vector ALU's checker compares that payload with the micro-op and operands of the last issue. ``make synth-inline`` meets the clock with 68.2 ps to spare, on a path from ``mem_awready`` into the DMA's count of writes, and the worst path into the vector ALU, from a decoded control copy through a lane adder into ``result_ex2``, has 183.8 ps to spare. A change that lengthens the queue's compares, or that reads an EX1 register of the vector ALU while ``valid_ex1`` is clear, must be timed or checked again.


Packet port
-----------

The packet port runs beside the pipeline and meets it only through the queue instructions and the ring state. Its latencies, counted from the cycle in which a transfer is taken, are these.

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Ingress beat taken to ring write presented to data memory, and to ``wr_ptr`` and the frame's start and metadata recorded
     - 1
   * - Ingress ``tlast`` taken to the frame's length and status recorded
     - 2
   * - Queue instruction taken to its answer, no wait for room
     - 2
   * - ``TXPUSH`` taken to the first egress read presented to data memory, frame already written
     - 4
   * - Egress read answered to its first byte valid on ``tx``
     - 4
   * - Ingress ``tlast`` of frame *N* taken to egress seeing the frame done
     - 3

Egress keeps up to 8 reads in flight and sends one beat per cycle, FCS included, when data memory takes a read every cycle (``make test-pkt``, ``pkt_fcs_rate``: 1.000 beats per cycle over frames of 4,097 to 9,216 bytes that are in the ring before their descriptor). The data memory gives the egress port three window slots, so in the whole build egress can also take a read every cycle. The reads may then be answered out of order, and each answer fills the chunk that carries its tag. A release counts a read as answered only once every older read of egress is answered. With one slot, which takes a read every two cycles, 128-byte frames at line rate left too few reads for the header accesses of the forwarding program. Ingress takes a beat every cycle. Up to four releases can wait for older core accesses at once, and a fifth releasing descriptor waits before its last read until one of them takes effect.

Egress hands each beat from the FCS stage to the stream tracker through a skid register, which loads whenever it is empty and keeps a beat that the tracker refuses. The FCS stage and the accumulator ahead of it therefore advance on flops, and ``tx_tready`` reaches only the tracker's output register and the skid register's valid bit, with no cycle added while the tracker takes every beat. ``make synth-inline`` had put ``tx_tready`` through the accumulator's enables with 20 ps of negative slack before.

The FCS step over a beat is the longest path of the port: the valid bytes are shifted to the end of the beat, the CRC register is placed in front of them, and one XOR tree of up to 512 inputs per CRC bit follows. Ingress runs it one cycle behind the beat, from the registered beat, so that it does not start at the ``tdata`` and ``tkeep`` inputs. The placement of the next frame is computed from flops for the three 128-byte slots that the last beat can reach, and the byte count of the last beat only selects one. A synthesis of ``bmt_pkt_port`` alone at the slow corner with 256 KB of data memory, run by hand with the synthesis script and not by a make target, left 60 ps of negative slack (0.57 ns in total) in its last run, on the egress read strobes, which come from the segment end and the remaining length. Earlier runs of nearly the same logic left up to 111 ps on the tx queue entry select and on the lane ranks of a queue instruction. These paths are not fixed yet.
