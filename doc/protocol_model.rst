Ring protocol model
===================

The ingress ring is shared by the ingress writer, the program's loads and stores, the CRC reader, the DMA, egress and the release of frame space. Its ordering rules are checked with an explicit-state model (``model/ring.m``) that follows the ring state, the release condition and the ring hold of the interface specification, sections Ring state for the core, Egress and Ordering where requests meet. You run it with ``make model``, which is not part of CI because it needs the Murphi compiler (rumur) and a C compiler. Set ``BUILD_DIR`` to keep its files in your own build folder.

Model
-----

The ring is four words long and frames are one or two words. This is the smallest size at which a frame's space, a program access, a CRC block, a DMA read, an egress read and a release all meet on one word. Frame identifiers run modulo six. A frame starts at the end of the one before it. When a largest frame would not fit before the end of the ring, it starts at the ring base plus a skew of one word for an odd frame number and none for an even one, so the next frame's start can lie inside a frame that is still held, as the 128-byte rounding and the skew make it do in the design. The first beat waits until a largest frame fits from the start.

The program takes up to two visible frames as a batch. For each it stores to one word of the frame, starts a CRC over the whole frame and, when the DMA is idle, may start a block write that copies the frame's first word to the host. It then rewrites each header and either sends the frame, once its CRC result is read, or drops it without waiting for the CRC. Every descriptor releases its own frame. The load-store queue holds two accesses and the memory window three, and the window performs any access that has no older access to the same word, which is how the data memory orders accesses to one address.

The core sees the ring through the write pointer and the free end as the interface specification defines them, so a load-store access or a CRC block waits while its word lies between the two. While ingress waits to start a frame whose start lies inside a frame not yet released, the ring hold is asserted and no word counts as unwritten.

Every access and command carries an age. A release takes effect once the descriptor's reads are answered, the frame's ``tlast`` is taken, and no load-store access, CRC block, unread CRC command or DMA read older than the ``txpush`` is left unperformed. Ages run modulo 16. After every performed access and every release the model subtracts the oldest age still held from all ages, so that two states that differ only by that offset are one state. The program stops issuing while the oldest age lags five behind, which stands for the design's hold at 64 bundles. Five is the largest lag for which ages modulo 16 stay within the range of the compare, and it is tighter than the design's hold, because it stops the second descriptor of a batch while an access of the batch's first frame is outstanding. A single run with ages modulo 32 and the hold at a lag of nine, in which a whole batch can issue behind an outstanding access, explored 5,653,414 states in 104 s on two threads and found no error. It is not part of ``make model``, because it would take most of the five minutes that the target is allowed.

Frame numbers are renumbered in the same way. After every release, when the oldest frame held is frame 2 or later, the model subtracts the largest even number not above it from every frame number it holds (the frame records, the owner of every held word, the accesses in the queue and the window, the DMA command and the program's, CRC reader's and egress's next frame), so the oldest frame is always 0 or 1. The offset is even because the skew follows the parity of the frame number, which six frame numbers keep. A renumbered state behaves exactly as the state it stands for, so the renumbering drops no behaviour and only merges states. It brought the model from 1,684,414 states to 561,480.

Checks and results
------------------

The model checks that every access reaches a word written by the frame it was meant for, that egress never sends a header before its rewrite, that every age lies within the range of the sequence compare, that the queues stay within their depths, and that no state is stuck (deadlock, in the stuttering sense). It does not check that a release ever takes effect while the program keeps issuing (livelock).

``make model`` builds each verifier on one thread and gives the whole target 300 s. Each run gets what is left of that time, and the target fails on a run that times out, a result that the script cannot read, a verifier that does not build or a missing tool, and on a ``DMA_AGE`` counterexample that is not a DMA read reaching another frame's bytes. In ``make model`` on an 8-core machine whose load average stood at about 15 from other work, the model with every rule explored 561,480 states and fired 3,784,480 rules in 59 s, the seven runs with a rule switched off found their counterexamples in 8 s or less each, and the whole target took 131 s, about half of it in the model generator and the C compiler. Before the renumbering the same model explored 1,684,414 states and fired 11,353,300 rules in 85 s on one thread, in a run made by hand with a load average of about 12, and found no error. Earlier runs of the target that stopped at the limit after about 1,250,000 states ran a verifier with a thread for every core, because the script then passed the thread count to the verifier, which ignores it, instead of to the model generator.

On one thread the search order is the same in every run, so a run with a rule switched off reports the same counterexample each time. A verifier built for several threads can report either of the counterexamples given below for a rule.

Rules and their counterexamples
-------------------------------

``make model`` also runs the model with each rule switched off and expects a counterexample. Each counterexample is a case for a top-level test (``make test-top``, and ``make test-fwd`` for ``fwd_ring_full``). The tests named for the four older rules were chosen from their descriptions, and the design cannot switch a rule off, so no test has been seen to fail without its rule.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Counterexample found
     - Test
   * - A frame's first beat is accepted only when a largest frame fits from its start (``START_FULL``)
     - A store to the second word of a frame reaches the older frame that still holds that word.
     - ``pkt_drop`` (frame 14 waits for the space of frames 0 and 1)
   * - The perform age covers load-store writes as well as reads (``RELEASE_ALL``)
     - The header rewrite of a dropped frame is still in the window when its space is released, and lands in the next frame.
     - ``pkt_drop`` (a scatter into frame 0 just ahead of its drop)
   * - A load-store access to unwritten ring bytes waits before the window (``LSU_WAITS``)
     - A store to a word that ingress has not yet written is overwritten by ingress.
     - ``pkt_cut_through`` (stores into bytes not yet received)
   * - An engine reads only after every older load-store access has entered the window (``ENGINE_AGE``)
     - Egress sends a header before the program's rewrite of it is performed.
     - ``pkt_cut_through`` (a header rewrite just ahead of the descriptor)
   * - The perform age covers CRC blocks in flight and CRC commands with bytes left to read (``PERFORM_CRC``)
     - A frame dropped ahead of its CRC is released while its CRC has not read it. The CRC then waits for ingress to write the space again, and the issue hold stops the program, which deadlocks. When the space is written first, the CRC reads the next frame.
     - ``pkt_dr03`` (a CRC of a held frame ahead of its drop)
   * - The perform age covers the DMA's data memory reads (``DMA_AGE``)
     - A DMA block write that copies a frame to the host reads it after a drop has released its space. The model reports this as a DMA read that reaches another frame's bytes, and ``make model`` requires that message.
     - ``pkt_dma_drain`` (new, below)
   * - The port asserts the ring hold while the next frame's start lies inside held frames (``RING_HOLD``)
     - Three one-word frames fill words 0 to 2 and the next frame belongs at word 1, inside a held frame. The write pointer moves there at ``tlast`` while the free end stays at word 0, so the held words 1 and 2 count as unwritten. A store to frame 1 waits for ingress, and ingress waits for frame 1's space, which deadlocks.
     - ``pkt_drop`` and ``fwd_ring_full``

The tests ``pkt_release_dmwr_*`` (Verification, section Packet port) place the copy and the drop in adjacent bundles and up to three bundles apart, with the memory holding off every write until 600 cycles after the drop. The test ``pkt_dma_drain`` fills the ring with 14 frames of 9,000 bytes, so frame 14 waits for the space of frames 0 and 1. The program copies frame 0 to the host with a block write over a slow memory master profile, and drops frames 0 and 1 in the next bundles. Frame 14 arrives over frame 0 once the release takes effect, and at the end the host must hold frame 0 as received, and data memory and egress must hold frame 14.

Choices made in the model
-------------------------

* The skew is applied only when a frame goes back to the ring base, because a skew on every frame would need a larger ring to leave room for a second frame.
* A dropped frame does not wait for its CRC result, because a program that waits would hide the CRC part of the perform age.
* The DMA reads only the first word of a frame, which is written with the first beat, so the DMA's wait for unwritten ring bytes is not exercised by the model. Its age leaves the perform age when its read is performed, as the age of a write command does in the design once its last data memory read is answered.
* A CRC command completes when its last block is performed, and its age leaves the perform age when its last block has been read and performed.
* The ring hold is taken as a function of the port's state in the same step as the pointers, which matches the rule that the pointers change in the cycle the write is presented.

What the model leaves out
-------------------------

The model works on words, not bytes, so the rule that a segment ending at the frame's end less its FCS stays 4 bytes behind the write pointer is not modelled. It has no FCS, no error frames, no rx queue limit and no reset. A descriptor always releases exactly its own frame, so a release through several frames, and two descriptors naming one frame, are not modelled. Loads are not modelled apart from the CRC and DMA reads, because stores exercise the same queue and window. The DMA has one command and one read, and its write to the host is not modelled. DMA read commands, which write data memory and whose age a release does not wait for, are not modelled. The bank structure of the data memory is abstracted to per-word age order, and the wrap of the 8-bit sequence numbers is abstracted by the rebase of ages described above. Livelock, such as a release that never finds the perform age clear while the program keeps issuing, is not checked. A cycle-by-cycle model of the load-store queue and the window pipeline has not been written, so the cycle in which a DMA command sits in EX1 without an age, and the DMA's view of the ring one cycle late, are outside the model. The renumbering of frames leaves nothing out.
