Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan later added the cases marked R2. Each row gives the failing case, its severity, the fix now in the specification and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A frame of length 1 to 3 modulo 64 is forwarded cut-through, and bytes of the old FCS leave as payload under the new FCS.
     - high
     - Until tlast, a segment that ends at the frame end less its FCS uses only bytes at least 4 behind the write pointer.
     - ``make test-pkt`` (``pkt_dr01_cut_through``: a segment ending at the frame end less its FCS uses only bytes 4 behind the write pointer until tlast); ``make test-fwd`` (``fwd_corpus``: frames ending 1 to 5 bytes into a beat forwarded cut-through by the whole inline build, egress equal to scapy's and the model's, and tshark finds no bad FCS or checksum)
   * - DR-02
     - A frame with a bad FCS or an upstream error known only at tlast leaves with a good FCS.
     - high
     - Ingress checks the FCS in line, tuser carries an error flag on the last beat, egress inverts the FCS of a bad frame.
     - ``make test-pkt`` (``pkt_status``: bad FCS, upstream error and truncation recorded at tlast; ``pkt_stomp``: bad frames sent with an inverted FCS and the error flag); ``make test-top`` (``pkt_bad``: status words and egress of bad, overlong and 9,216-byte frames against the model)
   * - DR-03
     - A queued CRC over frame N still has to read it when N's tx descriptor releases its space, and ingress overwrites it.
     - high
     - Ring space is released only when every core read older than the releasing descriptor is performed.
     - ``make test-pkt`` (``pkt_release_order``: release in frame order, held while an older core access is not performed); ``make test-top`` (``pkt_dr03``: two 9,000-byte CRCs and a CRC of a held frame ahead of its drop, with the next frames waiting for its space)
   * - DR-04
     - A load waits for ingress while a younger store to the same frame proceeds, or a store to unwritten bytes is later overwritten by ingress.
     - high
     - Load-store requests enter the memory window in program order, and a request that touches unwritten ring bytes waits before the window with younger ones behind it.
     - ``make test-top`` (``pkt_cut_through``: a load of a beat not yet received beside a younger store into it, and a store to bytes not yet received, while the frame arrives)
   * - DR-05
     - The host writes a program or a job through the posted-write buffer, then writes RUN or a doorbell, and the core reads stale words.
     - high
     - Every register write acts, and is answered, only after all earlier aperture writes are performed.
     - ``make test-top`` (``dr05``)
   * - DR-06
     - A reset of the block alone in mid-traffic lets the upstream's frame tail, an open AXI burst or old read responses be taken as new.
     - high
     - A core reset behind the host port, and trackers on ``rst_n`` for ingress, egress and the memory master.
     - core reset and block reset in mid-program and mid-burst: ``make test-top`` (``core_reset``, ``block_reset``); packet port trackers: ``make test-pkt`` (``pkt_core_reset``, ``pkt_block_reset``); forwarding through a core reset and then ``rst_n`` in mid-traffic, with a register read, an ingress beat and egress ready in the first cycle after each: ``make test-fwd`` (``fwd_resets``); memory master drain: ``make test-dma`` (``dma_core_reset_traffic``, ``dma_rst_n_traffic``); memory master in the whole build: ``make test-top`` (``dma_resets``: a core reset with bursts open, RUN in the first cycle after it and a request during the drain, then ``rst_n`` with bursts open and the memory slave reset with it); job DMA: ``make test-job`` (``job_core_reset``, ``job_rst_n``, each followed by a transfer in the first cycle after it) and ``make test-top-lookaside`` (``job_host``: core reset and ``rst_n`` with jobs in flight)
   * - DR-07
     - Back-to-back 128-byte frames at line rate with a copied header need more data memory accesses than 4.74 cycles allow.
     - high
     - Rewrite in place is the usual transmit form, and the line-rate test uses a forwarding program at Ethernet line rate.
     - ``make test-fwd`` (``fwd_line_rate``, ``fwd_backpressure``: 10,000 frames of 128 bytes, one every 4.74 cycles, through the forwarding program, egress always ready or ready in 80 % of the cycles)
   * - DR-08
     - Byte-wide columns for 256 KB need 512 macros, and the plan gave no count.
     - high
     - Byte columns kept for single-cycle unaligned stores, and the count stated (128 macros at the 64 KB layout size).
     - memory guide; ``make pnr-core-pipe`` placed and routed the 128 instruction memory macros of the layout size with every net routed and no rule violation; ``make pnr-core-ldm``, which lays out the 128 data memory macros, has not finished a run
   * - DR-09
     - The bank arbiter's grant loop is about 23 logic levels, more than 2.5 ns.
     - high
     - Fixed window slots ordered by an age matrix, candidate sets and same-word groups computed before the window.
     - implemented in the data memory; ``make synth-inline`` gives the data memory, with its 16 window slots, a worst slack of +218.2 ps at the slow corner, and the whole inline build +24.3 ps
   * - DR-10
     - With a 4-byte skew, same-offset fields of consecutive frames share sub-banks and each extract takes two cycles.
     - medium
     - Frame k starts at a 128-byte boundary plus 64 x ((k / 8) mod 2) + 8 x (k mod 8) bytes.
     - ``make test-pkt`` (``pkt_placement``: placement with the skew and no wrap); ``make test-parse`` (``extract_ring``: 16-lane extracts at the ring placement, one per cycle)
   * - DR-11
     - A CRC queue of two at 512-byte packets completes one command every 9 cycles, 56.9 bytes per cycle.
     - medium
     - The unit tracks at least four commands, and the reducer carries destination tags.
     - ``make test-ccu`` (``ccu_rate_*``) and ``make test-crc`` (``crc.rate_*``)
   * - DR-12
     - A per-lane header walk with a divergent back edge pushes on each iteration and overflows the stack at depth one.
     - medium
     - A stack entry holds the reconvergence PC, the restore mask and the pending path, and a branch that reconverges at the top entry's PC parks its leaving lanes.
     - ``make test-top`` (``div_dr12``: 16 distinct trip counts, stack depth at most one at every iteration)
   * - DR-13
     - A slot-1 store and a slot-3 CRC over the same bytes in one bundle give a result that depends on the CRC queue.
     - medium
     - Within a bundle, slot 1 is older than slot 3.
     - ``make test-top`` (``dr13``)
   * - DR-14
     - Halt waits for operations that may wait on ingress or egress, so it can hang.
     - medium
     - Halt stops issue and reports halted at once, a busy bit shows work in flight, and a debug read of a pending register waits.
     - ``make test-top`` (``halt_busy``, ``debug``)
   * - R2-1
     - ``if (a) { if (b) Y else Z } else X`` joining at R: the inner branch has the same reconvergence PC as the outer entry, is not pushed, and lanes bound for Z resume at R without running Z.
     - high
     - A divergent branch skips the push only when one of its two targets is the reconvergence PC. Otherwise it pushes. After a pop the new top entry is checked against the same PC.
     - ``make test-top`` (``div_r2_1``: each lane records its path, and the inner branch that targets R parks its lanes)
   * - R2-2
     - The host sets the core reset, writes data, then clears the reset: the data writes wait for the reset to end and the clearing write waits for the data writes, so the block hangs.
     - high
     - The core reset clears itself after 16 cycles and leaves the core halted, so waiting host accesses proceed.
     - ``make test-top`` (``core_reset``: aperture writes issued during the core reset complete after it)
   * - R2-3
     - The ring fills in mid-frame: a frame whose first beat was accepted cannot finish because the space it needs is held by frames that the program releases only after that frame's CRC.
     - high
     - Ingress accepts a frame's first beat only when the free ring space at its start holds a largest frame, so every frame with a visible descriptor can finish.
     - ``make model`` (counterexample with the rule off); ``make test-fwd`` (``fwd_ring_full``: frames of 4,097 to 9,216 bytes fill the ring while egress is held, ingress stops only between frames, and every frame leaves)
   * - R2-4
     - A scatter to a frame that a segment-less descriptor then drops is still in the memory window when the frame's space is released, and lands in the next frame.
     - high
     - Ring space is released only when every older load-store read and write, and every older CRC and DMA access to the released frames, has been performed.
     - ``make model`` (counterexample with the rule off); ``make test-top`` (``pkt_drop``: a scatter with all lanes in one sub-bank into the oldest frame, then its drop, with the next frame waiting for the space)
   * - R2-5
     - Two bit-field inserts into one byte in consecutive bundles both read the old byte, and the first update is lost.
     - medium
     - A field insert's write counts as pending from the moment the insert enters the window, and the insert keeps the sub-banks of its merged words from its read to its write, so younger accesses to its words wait until that write is granted.
     - ``make test-ldm`` (``ldm_field_race``: two inserts into one byte in consecutive cycles, then a younger extract, load, scatter and insert of the same words, beside host accesses); ``make test-top`` (``field_r2_5``: DSCP then ECN into one byte in consecutive bundles, eight one-bit inserts into one byte back to back, and inserts followed at once by loads, stores, gathers, scatters and extracts of their words); the model's rule in ``make test-model`` (``field_insert_merge_r2_5``)
   * - R2-6
     - The host's read buffer has prefetched a result area before the core stores new results and rings the doorbell, and the host reads stale data.
     - medium
     - ``dbset`` acts only after every earlier store is performed, and the host port discards its read buffer then.
     - ``make test-top`` (``doorbell``: the read buffer is filled before the stores and read after ``dbset``)
