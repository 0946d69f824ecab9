Pipeline
========

The pipeline of Bometa-DSP fetches one bundle per cycle, decodes all four syllables together, checks the whole bundle against the scoreboard and issues it to the four slots in one cycle. Slot 0 (scalar ALU, branches, loop set-up and lane control) executes inside the pipeline. Slots 1, 2 and 3 receive a micro-op and run in their own units. A bundle commits at the end of its first execute stage, and nothing of it changes architectural state before then.

The pipeline is ``bmt_pipe``. It contains fetch (``bmt_fetch``), decode and issue (``bmt_decode``, ``bmt_issue``), the scoreboard (``bmt_scoreboard``), the scalar registers and slot-0 ALU (``bmt_scalar``), lane control (``bmt_lane_ctrl``), loop control (``bmt_loop_ctrl``), run control (``bmt_pipe_run``) and host debug access (``bmt_debug``).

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

A branch condition is computed from register values without forwarding. A branch, ``jr`` or ``loop`` whose register is written by the bundle just ahead of it therefore waits one cycle for the write.

Hardware loops
--------------

The loop state (depth, and start, end and remaining count of up to two loops) is kept in two copies. Fetch keeps a speculative copy that the IF predecode uses and updates at each loop end it passes. The architectural copy is updated at commit. ID works on the state after the bundle in EX1, which EX1 carries with it, or on the architectural copy when EX1 is empty. A set-up takes effect in ID and refetches the next bundle, so fetch always sees the new loop. On a redirect the fetch copy is reloaded with the state after the redirecting bundle, and while the core is halted it follows the architectural copy.

A set-up raises ``LOOP`` while two loops are active, or while one loop is active and the new end is not below the active end. The ends are compared as unsigned bundle addresses, and both checks apply whatever the count. A branch, jump or set-up in the bundle at the innermost loop end raises ``ILLEGAL``. An ``lbrk`` at the loop end pops the loop, and execution continues at the next bundle. A ``halt`` at the loop end leaves the PC at the bundle that the loop would execute next.

Scoreboard
----------

Every scalar register from ``r1`` to ``r31``, every vector register and every mask register from ``m1`` to ``m7`` has a pending bit. A bundle sets the bits of all its destinations when it issues, and the write event of each destination clears its bit. A bundle issues only when none of its sources and destinations is pending, and otherwise the whole bundle waits. If a bundle is killed, the bits it set are cleared in its EX1 cycle.

The result of a slot-0 instruction in EX1 is forwarded to the bundle in ID, so dependent slot-0 instructions and slot-1, 2 and 3 operands issue back to back. Branch operands, the ``jr`` target and the ``loop`` count are not forwarded. A result written by a unit becomes readable one cycle after its write event.

A bundle also waits in ID in these cases:

* Slot 1 holds a syllable and the load-store unit is not ready.
* Slot 3 holds a syllable and the CRC unit is not ready.
* A ``cctx`` names a context that a command still uses.
* A ``ccrc``, ``csum`` or ``ccrcsum`` names the context of a ``cctx`` in EX1.
* A ``dbset`` follows a store that is in EX1 or not yet performed.

A store in the same bundle as ``dbset`` is not waited for. Place the store in an earlier bundle when the host reads the stored data after the doorbell.

Faults
------

.. list-table::
   :header-rows: 1

   * - Cause
     - Detected in
     - Condition
   * - ``ILLEGAL``
     - ID
     - unknown opcode, function or size in any slot, reserved slot-1 opcode, loop end offset zero, control transfer at the loop end
   * - ``CONFLICT``
     - ID
     - two syllables write one register (both results of a CRC command count)
   * - ``LOOP``
     - ID
     - third nested loop, or an inner loop that does not end before the active one
   * - ``COMMAND``
     - ID
     - both results with a context wider than 32 bits, or a second result beyond ``r31``
   * - ``COMMAND``, ``RANGE``
     - EX1, CRC unit
     - length above 65,535, region beyond the data memory
   * - ``RANGE``, ``MISALIGNED``
     - EX1, load-store unit
     - access beyond the data memory or off its natural alignment

Faults found in ID travel with the bundle to EX1, where they are merged with the unit faults. The lowest slot is recorded. Within a slot ``ILLEGAL`` comes first, then ``CONFLICT``, then the checks of the slot, and a ``CONFLICT`` belongs to the lower of the two slots. The faulting bundle and the bundle that issues behind it are killed, the PC is set to the faulting bundle and the core halts. ``STACK`` is never raised in this release.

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

The host reaches instruction memory in 64-bit halves while the core is halted. Half 0 of a bundle holds syllables 0 and 1. A request is accepted in the cycle that ready is asserted, and read data returns one cycle later.

Trace
-----

Every committed bundle is reported with its PC, the PC of the bundle after it, its sequence number and its halt flag. Every slot-0 write of a scalar register other than ``r0`` (including ``jal``, ``dbrd`` and ``exget``) is reported in the cycle the register is written. ``dbrd`` reads the host-to-core doorbell at commit, so it sees a ``dbclr`` in the bundle just ahead of it.

Timing
------

Two paths set the cycle time of the pipeline. The IF path runs from the instruction memory output through the syllable-0 predecode and a 12-bit target add to the next memory address. The ID path runs from the branch operand read through the compare to the redirect of the memory address. To keep the ID path short, the branch and loop targets are added in IF, and the branch operands are read through one-hot register selects that are decoded in IF. Neither path passes through forwarding, and the loop-end compare in IF uses only flops.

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

Egress keeps up to 8 reads in flight and sends one beat per cycle, FCS included, when data memory takes a read every cycle (``make test-pkt``, ``pkt_fcs_rate``: 1.000 beats per cycle over frames of 4,097 to 9,216 bytes that are in the ring before their descriptor). The data memory gives the egress port one window slot, which takes a read every two cycles, so in the whole build egress is limited to 32 bytes per cycle. That is still more than the 100 Gb/s port (31.25 bytes per cycle at 400 MHz, before the inter-frame gap). Ingress takes a beat every cycle. Up to four releases can wait for older core accesses at once, and a fifth releasing descriptor waits before its last read until one of them takes effect.

The FCS step over a beat is the longest path of the port: the valid bytes are shifted to the end of the beat, the CRC register is placed in front of them, and one XOR tree of up to 512 inputs per CRC bit follows. Ingress runs it one cycle behind the beat, from the registered beat, so that it does not start at the ``tdata`` and ``tkeep`` inputs. The placement of the next frame is computed from flops for the three 128-byte slots that the last beat can reach, and the byte count of the last beat only selects one. A synthesis of ``bmt_pkt_port`` alone at the slow corner with 256 KB of data memory, run by hand with the synthesis script and not by a make target, left 60 ps of negative slack (0.57 ns in total) in its last run, on the egress read strobes, which come from the segment end and the remaining length. Earlier runs of nearly the same logic left up to 111 ps on the tx queue entry select and on the lane ranks of a queue instruction. These paths are not fixed yet.
