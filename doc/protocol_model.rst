Ring protocol model
===================

The ingress ring is shared by the ingress writer, the program's loads and stores, the CRC reader, egress and the release of frame space. Its ordering rules were checked with an explicit-state model (``model/ring.m``) before the packet port is built. You run it with ``make model``, which is not part of CI because it needs the Murphi compiler package and a C compiler.

Model
-----

The ring is four words long and frames are one or two words. This is the smallest size at which a frame's space, a program access, a CRC block, an egress read and a release all meet on one word. Frame identifiers run modulo six. The program takes up to two visible frames as a batch. For each it stores to one word of the frame and starts a CRC over the whole frame, then reads every CRC result of the batch, and then rewrites the header and either sends or drops each frame. The memory window holds three accesses and performs any access that has no older access to the same word, which is how the data memory orders accesses to one address.

The model checks that every access reaches a word written by the frame it was meant for, that egress never sends a header before its rewrite, and that no state is stuck (deadlock, in the stuttering sense). With every rule in place it explores 348,034 states in under a second.

Rules and their counterexamples
-------------------------------

``make model`` also runs the model with each rule switched off and expects a counterexample. Each counterexample is a case for the packet port's tests.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Counterexample found
   * - A frame's first beat is accepted only when a largest frame fits from its start (``START_FULL``)
     - A store to the second word of a frame reaches the older frame that still holds that word. With partial batches closed early the same setting also deadlocks a batch program.
   * - Release waits for every older load-store read and write, not only for reads (``RELEASE_ALL``)
     - A header rewrite of a dropped frame is still queued when its space is released, and lands in the next frame.
   * - A load-store access to unwritten ring bytes waits before the window (``LSU_WAITS``)
     - A store to a word that ingress has not yet written is overwritten by ingress.
   * - An engine reads only after every older load-store access has entered the window (``ENGINE_AGE``)
     - Egress sends a header before the program's rewrite of it is performed.

What the model leaves out
-------------------------

The model works on words, not bytes, so the rule that a segment ending at the frame's end less its FCS stays 4 bytes behind the write pointer is not modelled. It has no FCS, no placement skew, no error frames and no reset. The bank structure of the data memory is abstracted to per-word age order. A second, cycle-by-cycle model of the load-store queue and the window pipeline has not been written.
