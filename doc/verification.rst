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
     - ``test-top`` (``pkt_tx`` receives and sends a 129-byte frame, ``pkt_forward`` forwards one with a new FCS)
   * - an odd-length checksum that starts on an odd byte, and a UDP checksum that computes to zero
     - ``test-crc`` (``csum_odd``, ``csum_udp_zero``) and ``test-ccu``
   * - a branch taken while all lanes are masked off
     - ``test-top`` (``mask_branch`` for ``bany`` and ``ball``, ``div_all_off`` for ``dbany`` and ``dball``)
   * - a gather with all 16 lanes in one bank
     - ``test-top`` (``gather``), ``test-parse`` (``gather_rate``, which prints its cycle count) and ``test-ldm``
   * - a CRC that reaches bytes the ingress port has not yet written
     - ``test-ccu`` (``ccu_ring``) at the unit level and ``test-top`` (``pkt_cut_through``)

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

Packet port
-----------

The model keeps the packet port at the level of frames and instructions (``dv/model/bmt_model_pktq.cpp``). The testbench tells it of each frame when ingress takes the frame's first beat, and the model then places the whole frame in the ring at once, with the skew and without wrap. This is safe because the design makes every core access to bytes not yet written wait. The model computes the FCS check with zlib, truncates past 9,216 bytes and records the upstream error, and shows the length and status only once the testbench reports ``tlast``. A ``txpush`` makes the egress frames of its descriptors at commit, from the segments, the metadata and the FCS rule of the interface specification, and releases frames at once. The model's releases are therefore never later than the design's, so when ingress takes a first beat the model checks that the ring and the rx queue had room for it.

Which frames an ``rxpop`` sees, and whether ``rxstat`` finds ``tlast`` or a release, depends on the cycle in which the port performs the command. The lockstep checker holds the commit of ``rxpop``, ``rxstat`` and ``rxmeta`` until the design writes ``vd``, and gives the model the window from three cycles before the commit to the write, with the design's value. The model accepts the number of frames popped, or the status and metadata word of each lane, when the arrival, ``tlast`` and release times inside the window allow it, and fails the test otherwise. The words themselves (start, frame number, length, status bits, metadata) come from the model. A release counts as certain 64 cycles after egress has sent the releasing descriptor or a later one, and before that either answer passes. A descriptor that only drops frames never makes its release certain.

The stream peers (``dv/tb/bmt_stream_peers.cpp``) drive ingress from ``;! frame`` lines with a gap, a rate, and fixed or random gaps between the beats of a frame, and take egress with ``tx_tready`` always high or random. The egress monitor checks that a beat is held until taken, that ``tkeep`` is contiguous and full before ``tlast``, and compares each frame with the model's in order: bytes, metadata (bits 63:1 for a one-beat frame) and the error flag. At the end of every top-level test it requires every frame of the model sent and no frame without a descriptor. Ingress fails a test when ``rx_tready`` falls inside a frame outside a core reset. A core reset drops the frame in progress on ingress, and the frame open on egress must be sent whole or closed by the one-byte error beat. After a core reset started by the host, a first beat offered in the first cycle must not be taken then and must be taken in the next.

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - What it does
   * - ``pkt_rxpop``
     - ``test-top``
     - ``rxpop`` with all lanes, two lanes and none, and with more lanes than frames; ``rxstat`` and ``rxmeta`` with all, some and no lanes after ``tlast``, one-beat frames and metadata bit 0
   * - ``pkt_tx``
     - ``test-top``
     - end kinds 0 to 3, staged segments first and second at odd byte offsets, staged metadata for all lanes and some, FCS appended or not, two descriptors naming one frame, a release through the last, ``txseg``, ``txmeta`` and ``txpush`` with no lane, egress ready half of the cycles
   * - ``pkt_bad``
     - ``test-top``
     - bad FCS, upstream error (also on a one-beat frame) and frames of 9,300 and 9,217 bytes, sent with an inverted FCS and the error flag, one bad frame sent without an appended FCS, a good frame whose new FCS fills a beat of its own and a good frame of exactly 9,216 bytes
   * - ``pkt_rx_timing``
     - ``test-top``
     - ``rxstat`` and ``rxmeta`` before ``tlast`` of a slowly arriving frame, after it, and 3,000 cycles after the frame was sent and released
   * - ``pkt_cut_through``
     - ``test-top``
     - a load of a beat not yet received with a younger store into it (DR-04), a header rewrite, a store to bytes not yet received and a CRC of the first 1,000 bytes of a 9,000-byte frame that arrives with random gaps; the CRC result must come before ``tlast``, and the frame begins on egress before its ``tlast`` and leaves with both stores and a new FCS
   * - ``pkt_dr01``
     - ``test-top``
     - frames of 129, 130, 131, 193 and 1,027 bytes that arrive slowly and are queued with end kind 1 at once (DR-01); every frame must begin on egress before its ``tlast`` and leave without a received FCS byte
   * - ``pkt_dr03``
     - ``test-top``
     - the ring filled a second time up to a held frame, two CRCs of 9,000 bytes and a CRC of the held frame, then a drop of it (DR-03); the two frames waiting for its space arrive over it, and the CRC must fold the held frame's own bytes
   * - ``pkt_ring_edge``
     - ``test-top``
     - a frame that starts exactly 9,216 bytes before the ring's end and fills it to its last byte, the wrap after it, and on the second lap a frame that would start 9,208 bytes before the end and wraps; the start of every frame is compared through ``rxpop``
   * - ``pkt_tx_full``
     - ``test-top``
     - 48 descriptors for 16 frames with egress ready 5 % of cycles, so ``txpush`` waits for tx queue room
   * - ``pkt_rxq_full``
     - ``test-top``
     - 70 frames offered; ingress holds the 65th while 64 frames are held, also once all 64 are popped, until a drop releases them
   * - ``pkt_drop``
     - ``test-top``
     - the ring filled to within less than a largest frame of its end (R2-3), a scatter with all lanes in one sub-bank into the oldest frame and a drop of it (R2-4); the next frame's bytes are compared in memory and on egress
   * - ``pkt_staged_bad``
     - ``test-top``
     - descriptors with no ring segment and a staged segment naming bad frames, with and without an appended FCS, which leave as good frames
   * - ``pkt_random_1`` to ``pkt_random_8``
     - ``test-top``
     - 48 random frames of 60 to 1,600 bytes, some bad and some past 9,216 bytes, forwarded in batches with descriptors from random recipes (``;! frames_random``), random gaps inside ingress frames and egress ready 60 % of cycles
   * - ``pkt_halts_tx_full``, ``pkt_halts_rxq_full``, ``pkt_halts_random``
     - ``test-top``
     - the programs of ``pkt_tx_full``, ``pkt_rxq_full`` and ``pkt_random`` (seed 9) halted by the host at random points, with ``txpush`` waiting for room or ``rxpop`` finding no frame; every stop compares the registers through debug access before the run resumes
   * - ``pkt_forward``, ``pkt_core_reset``, ``pkt_block_reset``
     - ``test-top``
     - a forwarding loop over ten frames, run plain, across two core resets (in the middle of a frame with egress held back, and as a frame ends with the next first beat waiting on the bus), and across ``rst_n`` with the stream peers reset at the same points

Each counterexample of the ring protocol model has a test: ``START_FULL`` in ``pkt_drop`` and ``pkt_rxq_full``, ``RELEASE_ALL`` in the scatter before the drop of ``pkt_drop``, and ``LSU_WAITS`` and ``ENGINE_AGE`` in the two stores of ``pkt_cut_through``. A queue instruction in the first cycle after a core reset is not tested, because the testbench cannot place an instruction in that cycle.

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
