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
     - directed tests per instruction class, hazards, faults in every slot, run control, debug, doorbells, host port, resets, random programs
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
     - ``test-top`` (``mask_branch``)
   * - a gather with all 16 lanes in one bank
     - ``test-top`` (``gather``) and ``test-ldm``
   * - a CRC that reaches bytes the ingress port has not yet written
     - ``test-ccu`` (``ccu_ring``) at the unit level; not yet at the top level (packet port not built)

Test plan for units not yet built
---------------------------------

These cases wait for the packet port, the divergence stack and field insert. Each comes from the design review or the ring protocol model.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - nested if-else joining at the outer reconvergence PC (R2-1)
     - every lane runs exactly its path, and the mask after the join equals the mask before the outer branch
   * - a frame whose first beat would be accepted without room for a largest frame (R2-3)
     - fill the ring to within less than a largest frame of its end, and check that ingress holds tready low until the space is free
   * - a dropped frame with a store still in the window (R2-4)
     - scatter into the oldest frame with all lanes in one sub-bank, drop it, and check that the next frame's bytes are unchanged
   * - two field inserts into one byte in consecutive bundles (R2-5)
     - DSCP then ECN into one byte, and the byte holds both
   * - the ring model's counterexamples
     - one directed test each, as ``make model`` lists them

Coverage, formal proofs and mutants
-----------------------------------

Line and branch coverage and the formal proofs are not yet part of CI. The proof of one CRC fold step is in ``formal/ccu_fold`` and runs with ``make formal``. The mutant table in ``mutants/table.csv`` lists deliberate test bugs that are applied to copies of the tree, never to the product. CI runs the rows of the units in ``mutants/ci_units.txt`` with ``make mutants``, which today are the data memory and the CRC unit, whose own testbenches build in seconds. The rows of the units tested at the top level each need a full top-level build and are run by hand with ``python3 mutants/run.py --all`` until they fit in CI.
