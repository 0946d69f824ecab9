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
   * - ``STACK``
     - ID
     - a divergent branch that needs a ninth entry, or ``dpop`` of an empty stack
   * - ``COMMAND``
     - ID
     - both results with a context wider than 32 bits, or a second result beyond ``r31``
   * - ``COMMAND``, ``RANGE``
     - EX1, CRC unit
     - length above 65,535, region beyond the data memory
   * - ``RANGE``, ``MISALIGNED``
     - EX1, load-store unit
     - access beyond the data memory or off its natural alignment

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
