Verification
============

The design is checked against one instruction-level reference model in C++ (``dv/model``), written from the instruction set and interface specifications without reference to the RTL. The top-level testbench (``dv/tb``) drives the Verilated ``bmt_dsp_inline`` through its host, memory and stream ports, loads every program and its data through the host aperture into the design and the model alike, and compares in lockstep. For each committed bundle the model executes the same bundle, and every register write of the design, which may come later than the commit, is compared whole with the model's value of that register. A fault must match the model's cause, slot and PC. At the end the testbench compares the data memory regions that a test names. Expected values elsewhere come from zlib, scapy or a bitwise model in the testbench, never from the design.

Assertions are concurrent SVA in bound checker modules under ``rtl/check`` and are on in every simulation. A cycle watchdog ends a test that stops committing.

Suites
------

.. list-table::
   :header-rows: 1

   * - Suite
     - Make target
     - Contents
   * - model and assembler
     - ``test-model``
     - assembler encodings and round trip, model instructions, faults, CRC against zlib and published check values, checksum against RFC 1071 and RFC 1624
   * - data memory
     - ``test-ldm``
     - the arbiter's own testbench: random requester mixes against a byte-array memory in window-entry order, conflicts, all lanes in one sub-bank, starvation bound, reset in traffic, gather and stream rates, the macro models
   * - CRC and checksum unit
     - ``test-ccu``
     - the unit's own testbench: random polynomials and contexts against a bitwise CRC, zlib, every start offset, queue full, memory stalls and reordering, checksums, ``vcupd``, streaming rate
   * - top level
     - ``test-top``
     - directed tests per instruction class, hazards, faults in every slot, run control, debug, doorbells, host port, resets, divergent code, random programs
   * - parse and rewrite, gather and extract rates
     - ``test-parse``
     - the parse-and-rewrite program of the programs guide on scapy corpora, compared with scapy on the model and with the model in lockstep on the design, and the rates of back-to-back gathers and of extracts at the ring placement
   * - CRC and checksum at the top level
     - ``test-crc``
     - CRC-32 against zlib and CRC-32C and two 64-bit CRCs against the model for every length 0 to 2,048 at every start offset, checksums against scapy, the throughput loop

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Where it is tested
   * - a frame ending one byte into a beat
     - not yet (packet port not built)
   * - an odd-length checksum that starts on an odd byte, and a UDP checksum that computes to zero
     - ``test-crc`` (``csum_odd``, ``csum_udp_zero``) and ``test-ccu``
   * - a branch taken while all lanes are masked off
     - ``test-top`` (``mask_branch`` for ``bany`` and ``ball``, ``div_all_off`` for ``dbany`` and ``dball``)
   * - a gather with all 16 lanes in one bank
     - ``test-top`` (``gather``), ``test-parse`` (``gather_rate``, which prints its cycle count) and ``test-ldm``
   * - a CRC that reaches bytes the ingress port has not yet written
     - ``test-ccu`` (``ccu_ring``) at the unit level; not yet at the top level (packet port not built)

Field extract and insert
------------------------

The model's field instructions are checked in ``test-model`` against a separate bit-by-bit reading of the network-order rule: every width 1 to 32 at every position 0 to 127 for extracts and inserts, masks and ``EXEC``, random overlapping lanes of one insert against a bit array written lane by lane, two inserts into one byte, and every fault with its priority. The design is compared with the model in lockstep by these tests:

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - What it does
   * - ``field_sweep``
     - ``test-top``
     - one extract and one insert for every width 1 to 32 at every bit offset 0 to 7, at varying byte offsets from lane bases 12 to 19 bytes before the end of a 128-byte row, so that fields cross a word and the boundary from sub-bank 31 to sub-bank 0; every fifth pair under a random mask, and extracts of inserted fields right after the insert (written by ``dv/tests/field/gen_field_sweep.py``)
   * - ``field_r2_5``
     - ``test-top``
     - the case of review item R2-5 and inserts next to younger loads, stores, gathers, scatters and extracts of their words
   * - ``field_masks``
     - ``test-top``
     - partial masks and ``EXEC``, all 16 lanes on one field, four lanes per base with overlapping fields, masked-off lanes with addresses beyond the memory, ``EXEC`` zero
   * - ``fault_field_width0``, ``fault_field_width33``, ``fault_field_range``, ``fault_field_range_ins``
     - ``test-top``
     - ``ILLEGAL`` for widths 0 and 33, ``RANGE`` one byte past the memory after an access that ends on its last byte, and an insert whose one faulting lane leaves every lane unwritten
   * - ``random_field_12`` to ``random_field_19``
     - ``test-top``
     - random programs with extracts and inserts at random positions, widths and masks, half of the insert bases reaching across a 128-byte row; seed 16 runs single-stepped, and seed 19 is halted and resumed
   * - ``parse_51``, ``parse_52``
     - ``test-parse``
     - the parse-and-rewrite program over 256 frames each of the scapy corpus (``dv/tests/parse/parse_ref.py``); the model's keys and frames must equal scapy's, scapy must find every IPv4, TCP and UDP checksum of the frames valid, and the design must match the model; prints cycles per packet against 4.0
   * - ``extract_ring``
     - ``test-parse``
     - 256 extracts of one field of 16 frames at the ring placement, back to back; prints the cycles per extract against one
   * - ``gather_rate``
     - ``test-parse``
     - 1,024 back-to-back gathers to random words, then one gather with every lane in one bank and one with every lane in one sub-bank; prints the cycles per gather against 3 and the cycles of the two single gathers

Test plan for units not yet built
---------------------------------

These cases wait for the packet port at the top level. Each comes from the design review or the ring protocol model.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - a frame whose first beat would be accepted without room for a largest frame (R2-3)
     - fill the ring to within less than a largest frame of its end, and check that ingress holds tready low until the space is free
   * - a dropped frame with a store still in the window (R2-4)
     - scatter into the oldest frame with all lanes in one sub-bank, drop it, and check that the next frame's bytes are unchanged
   * - the ring model's counterexamples
     - one directed test each, as ``make model`` lists them

Divergent code
--------------

The model takes the path switches and pops due at a reconvergence PC at the start of the next step, before the bundle there issues, as the instruction set specification orders. The lockstep therefore compares a commit with the PC that issues after those steps, while a bundle's reported next PC is the reconvergence PC itself. When the design stops on a host halt or a breakpoint, the testbench reads the PC, ``EXEC`` and the stack depth and takes the model's pending steps one at a time until the two agree, and fails when no step reaches the design's state. At every stop in divergent code and at the end of every program that uses divergent branches, the stack is read through debug access and compared entry by entry with the model. The second-path fields of an entry whose second-path bit is clear are not compared.

.. list-table::
   :header-rows: 1

   * - Case
     - Test in ``test-top``
   * - ``if (a) { if (b) Y else Z } else X`` joining at R (R2-1), and the same with ``if (b) Y`` parking its lanes in the outer entry; each lane records its path in a vector register, and the mask after R is compared
     - ``div_r2_1``, and single-stepped in ``div_step``, which compares ``EXEC`` and the stack depth after every step
   * - per-lane header walk with a divergent back edge and trip counts 1 to 16 (DR-12); a breakpoint in the loop compares the stack at every iteration and requires a depth of at most one
     - ``div_dr12``
   * - ``dbany`` and ``dball`` with 0, 1 and 16 lanes active, splitting and not splitting, and with ``EXEC`` zero inside a path
     - ``div_all_off``
   * - eight nested regions, stack compared at depth eight from a breakpoint
     - ``div_nest8``
   * - ninth push and ``dpop`` of an empty stack raise ``STACK``, then ``dpop`` unwinds eight entries
     - ``div_ninth_push``, ``div_dpop_empty``
   * - a fault in slot 1 or slot 3 of a divergent branch's bundle leaves the stack unchanged, for a push, for lanes parked in the top entry and beside ``dpop``; a divergent branch at a loop end is ``ILLEGAL``
     - ``div_fault_s1``, ``div_fault_s3``, ``div_fault_park``, ``div_fault_pop``, ``div_fault_loopend``
   * - zero-overhead loops: an if-else joining at the loop's last bundle, a per-lane loop inside a hardware loop, ``dpop`` at a loop end, a hardware loop inside one path
     - ``div_loops``, also single-stepped (``div_step_loops``) and halted at random (``div_halt_resume``); ``div_hw_loop_join`` for a per-lane loop whose join is the hardware loop's last bundle, followed by a store, and ``div_hw_loop_if`` for an if-else joining at the end of a loop of 25 rounds, followed by a store
   * - breakpoints at a reconvergence PC and at the start of a second path
     - ``div_bp_join``
   * - a ``halt`` whose next bundle is a reconvergence PC leaves the PC there with ``EXEC`` and the stack as before the switch or pops; the whole state is compared at every halt
     - ``div_halt_join``
   * - a fault in the first bundle of a second path records that bundle's PC, with the path switch taken
     - ``div_fault_switch``
   * - debug read and write of every stack entry and the depth while halted at depth two, then resuming with a changed restore mask
     - ``div_debug``
   * - core reset during a per-lane loop or during an if-else in a hardware loop, then ``RUN`` presented in the first cycle after the reset; the stack is compared empty at the end
     - ``div_core_reset``, ``div_core_reset_if``
   * - lanes off in ``EXEC`` or in the syllable's mask change no vector byte, mask bit or memory byte: vector and scatter stores, gathers, loads, ``vcupd``, compares, permutes and an ``EXEC`` write inside each path
     - ``div_masked``
   * - a path switch or a pop costs at most the one bundle of a mispredicted branch: an if-else, the R2-1 nest, and a switch that meets a divergent branch in ID, each bounded with ``;! measure_max`` to its bundles plus one cycle per switch or pop
     - ``div_cost``
   * - random structured programs (if-else, per-lane loops, hardware loops, nests of up to eight) in lockstep, also single-stepped and halted at random
     - ``random_div_*``, ``random_div_step_12``, ``random_div_halt_4``

The random programs come from ``dv/tests/gen_random.py --divergent``. Per-lane loops do not nest inside one another, which keeps each program to a few thousand bundles. Seeds 26 and 32 reach a stack depth of eight, the others four to seven, as measured with the model's runner on zeroed data memory.

Coverage, formal proofs and mutants
-----------------------------------

Line and branch coverage and the formal proofs are not yet part of CI. The proof of one CRC fold step is in ``formal/ccu_fold`` and the proofs of the divergence stack and the masked-lane write enables are in ``formal/lane``; both run with ``make formal``. The mutant table in ``mutants/table.csv`` lists deliberate test bugs that are applied to copies of the tree, never to the product. CI runs the rows of every unit listed in ``mutants/ci_units.txt`` with ``make mutants``. A row of a unit with its own testbench runs that testbench, and a row of a unit tested at the top level runs the one or two top-level tests named in its test column on a build without optimisation.
