Interface
=========

Bometa-DSP comes in two builds with one instruction set. ``bmt_dsp_inline`` takes frames on an AXI4-Stream ingress port and sends them on an egress port. ``bmt_dsp_lookaside`` has no stream ports and moves jobs through host memory. Both have one clock, an AXI4 host slave, an AXI4 memory master and one interrupt. The instruction set is described in the instruction set specification.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Layout size
     - Meaning
   * - ``DMEM_BYTES``
     - 262,144
     - 65,536
     - data memory size, a power of two
   * - ``RING_BYTES``
     - 131,072
     - 32,768
     - ingress ring at the top of data memory (inline build)

Instruction memory is 4,096 bundles (64 KB) in both sizes. The layout size is the one that ``make pnr`` lays out. In the lookaside build the job DMA's packet port takes the top half of data memory as its ring in both sizes, 32,768 bytes at the layout size.

Ports
-----

All ports are synchronous to ``clk``. AXI signals follow the AXI4 and AXI4-Stream protocols. Signals that the table does not list (``awlock``, ``awcache``, ``awprot``, ``awqos``, their read counterparts, ``tstrb``, ``tid`` and ``tdest``) are not present. A port marked "inline" exists only in the inline build.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - block reset, asserted asynchronously, released synchronously inside
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of enabled causes
   * - ``host_awid``, ``host_awaddr``, ``host_awlen``, ``host_awsize``, ``host_awburst``, ``host_awvalid``, ``host_awready``
     - in/out
     - 4, 16, 8, 3, 2, 1, 1
     - host write address
   * - ``host_wdata``, ``host_wstrb``, ``host_wlast``, ``host_wvalid``, ``host_wready``
     - in/out
     - 64, 8, 1, 1, 1
     - host write data
   * - ``host_bid``, ``host_bresp``, ``host_bvalid``, ``host_bready``
     - out/in
     - 4, 2, 1, 1
     - host write response
   * - ``host_arid``, ``host_araddr``, ``host_arlen``, ``host_arsize``, ``host_arburst``, ``host_arvalid``, ``host_arready``
     - in/out
     - 4, 16, 8, 3, 2, 1, 1
     - host read address
   * - ``host_rid``, ``host_rdata``, ``host_rresp``, ``host_rlast``, ``host_rvalid``, ``host_rready``
     - out/in
     - 4, 64, 2, 1, 1, 1
     - host read data
   * - ``mem_awid``, ``mem_awaddr``, ``mem_awlen``, ``mem_awsize``, ``mem_awburst``, ``mem_awvalid``, ``mem_awready``
     - out/in
     - 6, 64, 8, 3, 2, 1, 1
     - memory master write address
   * - ``mem_wdata``, ``mem_wstrb``, ``mem_wlast``, ``mem_wvalid``, ``mem_wready``
     - out/in
     - 512, 64, 1, 1, 1
     - memory master write data
   * - ``mem_bid``, ``mem_bresp``, ``mem_bvalid``, ``mem_bready``
     - in/out
     - 6, 2, 1, 1
     - memory master write response
   * - ``mem_arid``, ``mem_araddr``, ``mem_arlen``, ``mem_arsize``, ``mem_arburst``, ``mem_arvalid``, ``mem_arready``
     - out/in
     - 6, 64, 8, 3, 2, 1, 1
     - memory master read address
   * - ``mem_rid``, ``mem_rdata``, ``mem_rresp``, ``mem_rlast``, ``mem_rvalid``, ``mem_rready``
     - in/out
     - 6, 512, 2, 1, 1, 1
     - memory master read data
   * - ``rx_tdata``, ``rx_tkeep``, ``rx_tlast``, ``rx_tuser``, ``rx_tvalid``, ``rx_tready``
     - in/out
     - 512, 64, 1, 64, 1, 1
     - ingress stream (inline)
   * - ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``, ``tx_tuser``, ``tx_tvalid``, ``tx_tready``
     - out/in
     - 512, 64, 1, 64, 1, 1
     - egress stream (inline)

On both streams ``tuser`` carries the 64-bit frame metadata on the first beat of a frame and, on the last beat, an error flag in bit 0. A beat that is both first and last carries the metadata in bits 63:1 and the error flag in bit 0. Byte 0 of a beat is ``tdata[7:0]``, and ``tkeep`` is contiguous from byte 0.

Resets
------

``rst_n`` resets the whole block. The AXI and AXI4-Stream peers of the block must be reset together with it. While ``rst_n`` is low and for the two cycles of its internal release, every ready output is low and no valid output is asserted.

The core reset is started by writing ``CTRL.CORE_RESET``. It resets everything behind the host port (fetch, issue, the slots, the CRC unit, the data memory arbiter and the queues) for 16 cycles and then releases the core in the halted state with PC 0. The host port, its registers and buffers, and the contents of instruction and data memory are kept. The bit reads as ``STATUS.CORE_RESET`` while the reset lasts. Host data accesses issued during the core reset wait, and are performed once it ends. Register accesses are served throughout.

Host register map
-----------------

Every host beat is taken as 8 bytes at the 8-byte aligned address below it, with ``wstrb`` selecting the bytes written, whatever ``awsize`` says. INCR and FIXED bursts are served. A WRAP burst gets ``SLVERR`` on every beat. Registers are 64 bits wide at 8-byte aligned offsets. Within an INCR burst to registers the address advances by 8 per beat. A write updates only the bytes enabled by ``wstrb``. A read or write outside the map, a write to a read-only register, or a refused aperture beat (see Data aperture) gets ``SLVERR``; the write has no effect and the read returns zero. Every register write takes effect, and is answered, only after every earlier aperture write has been performed, so a doorbell, a run or a pointer load never overtakes data written before it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 31:0 = 0x424D5444, 32 = lookaside build, 47:40 = log2 of ``DMEM_BYTES``
   * - 0x0008
     - ``CTRL``
     - WO
     - 0 ``RUN``, 1 ``HALT``, 2 ``STEP``, 3 ``CORE_RESET``; writing 1 acts, writing 0 does nothing, reads return 0
   * - 0x0010
     - ``STATUS``
     - RO
     - 0 ``HALTED``, 1 ``BUSY``, 2 ``FAULTED``, 3 ``BP_HIT``, 4 ``CORE_RESET``, 5 ``WBUF_EMPTY``, 7:6 breakpoint that hit; ``FAULTED``, ``BP_HIT`` and bits 7:6 hold until the next ``RUN`` or ``STEP``
   * - 0x0018
     - ``PC``
     - RW
     - 11:0 PC of the next bundle to issue; writable while halted
   * - 0x0020
     - ``FAULT``
     - RO
     - 11:0 PC, 19:16 cause, 25:24 slot, 31 valid; cleared by ``RUN`` and ``STEP``
   * - 0x0028
     - ``BP0``
     - RW
     - 11:0 PC, 16 enable
   * - 0x0030
     - ``BP1``
     - RW
     - 11:0 PC, 16 enable
   * - 0x0038
     - ``IRQ_ENABLE``
     - RW
     - one bit per cause
   * - 0x0040
     - ``IRQ_STATUS``
     - RW1C
     - 0 doorbell (level of ``DB_C2H != 0``, not cleared here), 1 fault, 2 breakpoint, 3 halt, 4 DMA error, 5 job completion
   * - 0x0048
     - ``DB_H2C``
     - RW1S
     - host-to-core doorbell; the host sets bits by writing one, the core clears them with ``dbclr``
   * - 0x0050
     - ``DB_C2H``
     - RW1C
     - core-to-host doorbell; the core sets bits with ``dbset``, the host clears them by writing one
   * - 0x0058
     - ``WPTR``
     - RW
     - 31:0 byte address, a multiple of 8; 32 selects instruction memory
   * - 0x0060
     - ``RPTR``
     - RW
     - as ``WPTR``; a write discards the read buffer and starts prefetching at the new address
   * - 0x0068
     - ``DBG_SEL``
     - RW
     - 2:0 class (0 scalar, 1 vector, 2 mask, 3 ``EXEC``, 4 loop, 5 PC, 6 divergence stack), 12:8 index, 18:16 64-bit word within a vector
   * - 0x0070
     - ``DBG_DATA``
     - RW
     - the selected register; allowed while halted, ``SLVERR`` otherwise
   * - 0x0080
     - ``JQ_BASE``
     - RW
     - 63:6 job ring base address, bits 5:0 read as zero (lookaside)
   * - 0x0088
     - ``JQ_SIZE``
     - RW
     - 3:0 log2 of the job ring entries (lookaside)
   * - 0x0090
     - ``JQ_PROD``
     - RW
     - 15:0 job ring producer index, the job doorbell (lookaside)
   * - 0x0098
     - ``JQ_CONS``
     - RO
     - 15:0 job ring consumer index (lookaside)
   * - 0x00A0
     - ``CQ_BASE``
     - RW
     - 63:6 completion ring base address, bits 5:0 read as zero (lookaside)
   * - 0x00A8
     - ``CQ_SIZE``
     - RW
     - 3:0 log2 of the completion ring entries (lookaside)
   * - 0x00B0
     - ``CQ_HEAD``
     - RW
     - 15:0 completion ring consumer index (lookaside)
   * - 0x00B8
     - ``CQ_TAIL``
     - RO
     - 15:0 completion ring producer index (lookaside)
   * - 0x00C0
     - ``JOB_CTRL``
     - RW
     - 0 ``ENABLE`` (lookaside)
   * - 0x00C8
     - ``JOB_STATUS``
     - RW1C
     - 0 ``DESC_ERROR``, 1 ``MALFORMED``, 2 ``READ_ERROR``, 3 ``WRITE_ERROR``, 4 ``CQ_FULL``, 5 ``CQ_WRITE_ERROR``, 6 ``STRAY``, all sticky; 16 ``BUSY``, read-only, set while a job is in flight (lookaside)
   * - 0x1000 to 0x1FFF
     - ``DATA``
     - RW
     - data aperture

The RW registers read zero after ``rst_n``, except ``DATA`` and ``DBG_DATA``, which read data memory and the selected register. The registers marked lookaside exist only in the lookaside build, and the job DMA section describes them. In the inline build their offsets get ``SLVERR``. A write to a job register waits until a core reset has ended.

A write of ``PC``, ``RUN`` or ``STEP`` while the core runs is answered OKAY and ignored.

``DBG_DATA`` with the mask class and an index above 7 is an error: the read returns zero with ``SLVERR``, and the write gets ``SLVERR`` and changes nothing. Index 0 of the mask class reads as all ones and ignores writes.

``STATUS.BUSY`` is set while any operation of the core is in flight, and also while a host aperture access is being performed in data memory. 

The loop class of ``DBG_SEL`` reads index 0 and 1 as the inner and outer loop: bits 11:0 start, 27:16 end, 63:32 remaining count, and index 2 as the number of active loops. With one loop active, index 0 holds it. A debug read of a register that waits for an earlier result waits for it, so the read data is delayed.

Divergence stack access
~~~~~~~~~~~~~~~~~~~~~~~

The divergence stack class of ``DBG_SEL`` reaches the eight stack entries and the stack depth while the core is halted. Index 0 is the top entry, index 1 the entry below it, and so on to index 7. Index 8 is the depth. Every other index reads as zero and ignores writes.

.. list-table::
   :header-rows: 1

   * - Index
     - Bits
     - Field
   * - 0 to 7
     - 11:0
     - reconvergence PC
   * - 0 to 7
     - 15
     - second path present
   * - 0 to 7
     - 27:16
     - start PC of the second path
   * - 0 to 7
     - 47:32
     - restore mask, bit *i* for lane *i*
   * - 0 to 7
     - 63:48
     - mask of the second path
   * - 8
     - 3:0
     - depth, 0 to 8

Bits that the table does not list read as zero and ignore writes. An entry at an index at or above the depth is not part of the stack. It reads as zero, and a write to it is ignored. To load a stack, write the depth first and then the entries.

A write of the depth with a value above 8 is ignored. A write that lowers the depth keeps the entries at the indices below the new depth and clears the others, so the entries removed are those nearest the bottom. A write that raises the depth keeps every entry at its index and adds entries that read as zero at the indices from the old depth up, so the new entries are nearest the bottom. An entry is written whole, and its fields are stored as written. The second path fields of an entry whose bit 15 is clear take no part in execution.

A push moves every entry one index down and writes the new entry at index 0, and a pop moves every entry one index up. The entry that a pop removes is cleared. After either reset the depth is zero and every entry reads as zero.

Data aperture
-------------

Each beat written to the aperture, whatever its address inside the aperture, is stored at ``WPTR`` and advances ``WPTR`` by 8. Each beat read returns the 8 bytes at ``RPTR`` and advances ``RPTR`` by 8. The two pointers move independently. Writes enter an 8-entry posted-write buffer and are answered when they enter it. Reads are served from an 8-entry buffer that prefetches ahead of ``RPTR``. A full write buffer holds ``wready`` low, and an empty read buffer holds ``rvalid`` low; neither condition is an error. An aperture write discards read-buffer entries that it overlaps, so a read after a write to the same address returns the written data.

Pointer bit 32 selects instruction memory, where bundle *p* occupies bytes ``16p`` to ``16p+15`` and syllable 0 is the low word. A beat whose pointer is at or beyond ``DMEM_BYTES``, or in instruction memory at or beyond 65,536 or while the core runs, gets ``SLVERR``, is not performed and leaves its pointer unchanged. The other beats of its burst are performed. In a read burst they get OKAY, and a write burst with such a beat gets ``SLVERR``.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Program loads and stores, CRC and guard reads, to the same bytes
     - program order; in one bundle slot 1 before slot 3
   * - Host aperture access and program access to the same bytes
     - the order is free; each access is performed whole, as if in one of the two orders
   * - Two host aperture writes
     - in the order written
   * - Host aperture write, then host aperture read of the same bytes
     - the read returns the written data
   * - Host aperture write, then any register write
     - the register write acts after the aperture write is performed
   * - Program stores, then ``dbset``
     - the doorbell is set after the stores are performed, and the read buffer is discarded then
   * - ``CTRL.HALT`` while bundles wait for results
     - issue stops at once and ``HALTED`` is set; a bundle that issued in the cycle the halt took effect still completes, and ``PC`` names the bundle after it; ``BUSY`` stays set until the results are written
   * - ``CTRL.RUN`` on a PC with an enabled breakpoint
     - the first bundle executes; the breakpoint is taken the next time that PC issues
   * - Two scatter lanes to the same word
     - the highest lane wins
   * - ``cctx`` behind a command that uses the context
     - the ``cctx`` waits until that command has finished
   * - A younger store into a ``vguard``'s range, from its first unread byte to the end of its last block, gaps between blocks included
     - the store waits until the command has read those bytes
   * - A ``vguard`` and a younger ``vcupd``
     - a ``vcupd`` of the guard's ``vd`` waits for the guard write, and one of another register may write first
   * - A ``vguard`` and younger CRC commands
     - the guard write and the scalar results leave the CRC unit in issue order
   * - A DMA command and older program accesses to its data memory bytes
     - the older accesses first
   * - A DMA command and younger program accesses to its destination bytes, before ``dmwait``
     - each byte is either the old or the new value; a younger store may be overwritten
   * - A younger store to the unread source of a ``dmwr`` or ``dmtwr``
     - the store waits until the DMA has read those bytes
   * - Two DMA commands on the same bytes, in either memory
     - the order is free unless the program waits on the first tag

Interrupt causes
----------------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, and follows a change of either one cycle later. Every cause has its bit in ``IRQ_ENABLE`` and in ``IRQ_STATUS``. Bits 1 to 5 of ``IRQ_STATUS`` are set by their events, stay set until you write one to them, and a set in the cycle of the clear wins. Bit 0 follows ``DB_C2H``, so you clear it by writing one to the ``DB_C2H`` bits that are set, and writing to bit 0 of ``IRQ_STATUS`` does nothing. Both builds have every cause. In the inline build bit 5 is never set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - doorbell
     - ``DB_C2H`` is not zero
   * - 1
     - fault
     - a bundle faults
   * - 2
     - breakpoint
     - a breakpoint halts the core
   * - 3
     - halt
     - a ``halt`` bundle completes, or a ``STEP`` ends
   * - 4
     - DMA error
     - a DMA command with an error response completes, or the job DMA sets a sticky bit of ``JOB_STATUS`` (lookaside build)
   * - 5
     - job completion
     - ``CQ_TAIL`` advances (lookaside build)

Memory master
-------------

The DMA drives the memory master. Every request is an INCR burst of 64-byte beats (``arsize`` and ``awsize`` 6) at a 64-byte aligned address. A burst has 1 to 16 beats and never crosses a 1 KB boundary, so it never crosses a 4 KB boundary. A transfer that starts or ends inside a beat reads the whole beat, and writes it with ``wstrb`` set only for its own bytes. A command is cut into bursts from its start address upwards, and a table command lane by lane from lane 0 upwards.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Read IDs
     - 0 to 31, one per outstanding read burst, so at most 32 reads are outstanding
   * - Write IDs
     - 32 to 39, one per outstanding write burst, so at most 8 writes are outstanding
   * - ID reuse
     - an ID is issued again only after the last beat of its read or the response of its write has been accepted
   * - Read data
     - accepted in any order across IDs, beats of different IDs interleaved
   * - Write data
     - in the order of the write addresses, never interleaved; ``awvalid`` is not held back for data
   * - Request order
     - the read bursts of the read commands are issued in command order, and likewise the write bursts of the write commands

Responses other than OKAY (SLVERR, DECERR) are taken as described for the DMA commands in the instruction set specification. EXOKAY is not expected and counts as OKAY.

The core reset drops every DMA command without completing it, and clears every tag and its status, so a ``dmwait`` after the reset returns 0 at once. Bytes in data memory that a dropped read command was writing may be partly written.

The memory master itself is reset only by ``rst_n``. The first cycle of a core reset is the first cycle in which the core reset is asserted at the units, and a request is issued when its ``arvalid`` or ``awvalid`` is asserted on the port. A request passes the register stages below on its way to the port.

.. list-table::
   :header-rows: 1

   * - Stage
     - Build
     - At a core reset
   * - Command, walker and result writer stages of the DMA and the job DMA
     - both
     - reset with the core; the request is lost
   * - Address registers of the DMA's port
     - inline
     - drive the port; a request held there is issued
   * - Address registers of the DMA's port and of the job DMA
     - lookaside
     - dropped in the first cycle of the reset
   * - Write data register of the DMA's port
     - both
     - kept; it holds only beats of bursts whose address has been issued
   * - Address registers of the arbiter
     - lookaside
     - drive the port; a request held there is issued

Through a core reset the master behaves as follows:

* A request valid on the port in the first cycle of the core reset stays asserted, with its payload, until it is accepted. The register that drives the port took it in the cycle before the reset, when the reset was not yet visible, so a request can rise no later than that first cycle.
* A request that has not reached the port in the first cycle of the core reset is dropped. It is never issued, its ID is free again and it does not count toward the 32 reads.
* No ``arvalid`` or ``awvalid`` rises after the first cycle of the core reset until every request issued before the reset has been answered, even when the core reset has ended. A request is answered when its last read beat or its write response has been accepted, and a new request is valid no earlier than the third cycle after the cycle in which the last answer is accepted.
* Every write burst whose address has been issued gets all its remaining beats, with ``wstrb`` zero, and ``wlast`` on its last beat. A beat that is already valid on the port, or already in the write data register, keeps its data and strobes.
* A burst whose address is dropped sends no beat, because the arbiter takes no beat of a burst it has not granted, and the write data register loads no beat of a burst whose address is still held ahead of the arbiter.
* Read data and write responses of requests issued before the reset are accepted and dropped.

``rst_n`` resets the master with no regard to open bursts, so the memory and its interconnect must be reset with the block, as for the other AXI ports.

Packet port
-----------

The packet port (``bmt_pkt_port``, inline build) writes every frame it receives into the ingress ring, keeps a record of the frame in the rx queue, and sends the frames that tx descriptors name on the egress stream with a new FCS. The ring is the top ``RING_BYTES`` of data memory, which must be half of ``DMEM_BYTES``. Frames are numbered modulo 256 from 0 after either reset.

Ingress and placement
~~~~~~~~~~~~~~~~~~~~~

Frame *k* starts at the first 128-byte boundary at or above the end of frame *k-1*, rounded up to a word, plus a skew of 64 x ((*k* / 8) mod 2) + 8 x (*k* mod 8) bytes. Frame 0 starts at the ring base. When fewer than 9,216 bytes would remain from that start to the end of the ring, the frame starts at the ring base plus its skew instead, so a frame never wraps. Beat *j* of a frame is written at its start plus 64 *j*, and every word that holds a kept byte is written whole.

Ingress holds ``rx_tready`` low before the first beat of a frame while the rx queue holds 64 frames, or while the 9,216 bytes from the frame's start hold a byte of a frame that is not yet released. Once a first beat is taken, ``rx_tready`` stays high up to ``tlast``, except during a core reset and the cycle after it. Every frame that the program can see can therefore finish.

The FCS is checked in line with CRC-32 over every byte of the frame, the FCS included. A frame longer than 9,216 bytes keeps its first 9,216 bytes, and the rest is not written. The record of a frame holds the following.

.. list-table::
   :header-rows: 1

   * - Field
     - Set when
     - Value
   * - start
     - first beat taken
     - byte address of the frame in data memory
   * - metadata
     - first beat taken
     - ``tuser`` of the first beat, with bit 0 read as zero when that beat is also the last
   * - length
     - ``tlast`` taken
     - bytes kept, FCS included, at most 9,216
   * - ``FCS_BAD``
     - ``tlast`` taken
     - the CRC-32 residue of the whole frame is not 0xDEBB20E3
   * - ``UPSTREAM``
     - ``tlast`` taken
     - bit 0 of ``tuser`` on the last beat
   * - ``TRUNCATED``
     - ``tlast`` taken
     - the frame was longer than 9,216 bytes

A frame is *bad* when any of the three status bits is set.

Ring state for the core
~~~~~~~~~~~~~~~~~~~~~~~

The load-store unit, the CRC reader and the DMA see the ring through ``ring_state_t``, which the port drives. The bytes from ``wr_ptr`` up to ``free_end``, circularly within the ring, are not yet written, and equal pointers mean that no byte is.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``active``
     - set except during the core reset and the cycle after it
   * - ``wr_ptr``
     - inside a frame, its start plus 64 times the beats written; between frames, the start of the next frame, or ``free_end`` while ingress holds off the next frame
   * - ``free_end``
     - the start of the oldest frame not yet released, or ``wr_ptr`` when every frame is released

A read of a finished frame past its end does not wait, because ``wr_ptr`` moves to the next frame's start at ``tlast``. The next frame's start may lie inside frames that are still held, while ingress waits for room there or for the rx queue. In that state the port drives ``wr_ptr`` equal to ``free_end``, so that no byte counts as unwritten. Every frame that a program can name is complete then. The port enters this state one cycle after ingress first refuses the next first beat, and leaves it once that beat is taken. The pointers change in the same cycle as the ring write is presented to data memory, so an access that sees a byte as written is ordered after the write. The DMA registers the ring state and so sees it one cycle late. A DMA beat therefore waits one cycle longer for bytes just written, and sees space that a release has just freed as written for one more cycle, which no legal command reaches.

Queue instructions
~~~~~~~~~~~~~~~~~~

The load-store unit hands the queue instructions of slot 1 to the port as a ``pktq_cmd_t`` with a valid/ready handshake. The port holds one command at a time. A command acts in the cycle after it is taken, and a ``TXPUSH`` waits longer while the tx queue lacks room for all its active lanes. In the cycle after it acts, the port answers with a ``pktq_rsp_t`` that carries the command's tag and one 32-bit word per lane. A lane that is off in ``lane_en`` gets zero and changes nothing. No command is taken during the core reset or in the cycle after it.

.. list-table::
   :header-rows: 1

   * - Command
     - Operands per lane
     - Action
     - Answer per lane
   * - ``RXPOP``
     - none
     - active lanes take the next frames whose first beat has been taken, in lane order
     - rx word, or zero when no frame is left
   * - ``RXSTAT``
     - ``word_a``: rx word
     - none
     - status word of the named frame
   * - ``RXMETA``
     - ``word_a``: rx word, ``high`` selects bits 63:32
     - none
     - half of the frame's metadata
   * - ``TXSEG``
     - ``word_a``: segment word
     - stages the lane's second segment
     - zero
   * - ``TXMETA``
     - ``word_a``, ``word_b``: metadata bits 31:0 and 63:32
     - stages the lane's egress metadata
     - zero
   * - ``TXPUSH``
     - ``word_a``, ``word_b``: tx words A and B
     - queues one tx descriptor per active lane, lower lanes first
     - zero

``RXSTAT`` and ``RXMETA`` return zero for a frame that is released or has not arrived. A staged segment or metadata word stays until the same lane stages another one, and neither the core reset nor ``rst_n`` clears it. After power-up the staged words of a lane are undefined until the lane stages them.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - rx word
     - 17:0, 25:18, 31
     - start address, frame number, valid
   * - status word
     - 13:0, 14, 15, 16, 25:18, 31
     - length, ``FCS_BAD``, ``UPSTREAM``, ``TRUNCATED``, frame number, ``tlast`` taken (the other fields are zero until then)
   * - tx word A
     - 17:0, 25:18, 27:26, 28, 29, 30, 31
     - ring segment start, frame number *N*, end kind, append FCS, release through *N*, use the staged metadata (else *N*'s), add the staged segment
   * - tx word B
     - 13:0, 14
     - ring segment length for end kind 0, staged segment goes first
   * - segment word
     - 17:0, 31:18
     - start address, length

.. list-table::
   :header-rows: 1

   * - End kind
     - The ring segment ends at
   * - 0
     - its start plus the length in word B
   * - 1
     - the end of frame *N* less its 4 FCS bytes
   * - 2
     - the end of frame *N*
   * - 3
     - no ring segment

The rx queue holds each frame from its first beat until its release, 64 frames at most, and the tx queue 32 descriptors.

Egress
~~~~~~

Egress takes tx descriptors in the order they were queued. It sends the ring segment and the staged segment joined at byte granularity, the staged one first when word B bit 14 is set, and a descriptor whose segments hold no byte sends nothing. ``tuser`` of the first beat carries the metadata. When word A bit 28 is set, the CRC-32 of the bytes sent is appended, least significant byte first, and a last beat of more than 60 bytes spills the FCS into one more beat. When frame *N* is bad and the descriptor has a ring segment, the appended FCS is inverted, and bit 0 of ``tuser`` on the last beat is set whether or not an FCS is appended. A descriptor without a ring segment sends no byte of frame *N*, does not wait for its ``tlast`` and is sent as good whatever its status.

Egress reads ring bytes only once they are written, so a frame can leave while it still arrives. Until ``tlast`` of frame *N* is taken, a segment with end kind 1 uses only bytes at least 4 behind ``wr_ptr``, so that no byte of the received FCS is sent as payload. The last beat of a descriptor that has a ring segment waits until ``tlast`` of frame *N* is taken, because it carries the status. Egress reads a descriptor's bytes only after every load-store request older than the ``TXPUSH`` has entered the memory window (``pkt_order_t.enter``).

A descriptor with word A bit 29 set releases the ring through frame *N*, that is frame *N* and every older frame. The release takes effect once every read of the descriptor is answered, ``tlast`` of frame *N* is taken, and no load-store access, CRC read or DMA data memory read older than the ``TXPUSH`` is left unperformed (``pkt_order_t.perform``). The core reports the age of the oldest of these through ``perform``. For the DMA that is the oldest ``dmwr`` or ``dmtwr`` whose data memory reads are not all answered, so a release never waits for a younger DMA command, for the host side of a write command, or for a read command (``dmrd``, ``dmtrd``). Releases take effect in descriptor order. The port reports the age of its oldest ``TXPUSH`` that is waiting for room, queued, being read or waiting for its release (``pkt_core_age_valid``, ``pkt_core_age_seq``), so that the core keeps its ages within the range of the sequence compare. A descriptor with end kind 3 and no staged segment sends nothing and only releases, which drops frames. Place the release on the last descriptor that names a frame, because a descriptor must never name a released frame.

Ordering where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A load-store access or a CRC block and ring bytes not yet written
     - the access waits until ingress has written them; load-store accesses wait before the memory window with younger ones behind them, a CRC block waits alone
   * - A ``dmwr`` or ``dmtwr`` whose source holds ring bytes not yet written
     - each beat waits until ingress has written its ring bytes, so a frame can be moved to the host from its first beat on; later beats of the write path wait behind it, and a source in free ring space waits until a frame arrives there
   * - A ``dmrd`` or ``dmtrd`` whose destination holds ring bytes not yet written
     - each beat waits until ingress has written the ring bytes under it, so the DMA's bytes are the ones left; read beats of every command wait behind it, and a destination in free ring space waits until a frame arrives there
   * - A ``dmwr`` or ``dmtwr`` older than a releasing ``TXPUSH``
     - the release waits until the command's data memory reads are answered, not for its host writes
   * - A ``dmrd`` or ``dmtrd`` into frames that a release frees
     - not ordered: the release does not wait for DMA writes into data memory, so wait on the command's tag with ``dmwait`` before you queue the release; a later write may otherwise land in a later frame
   * - A DMA command younger than a releasing ``TXPUSH``
     - the release does not wait for it; as for other accesses, it must not name the released frames
   * - ``RXPOP`` that acts in the cycle a first beat is taken
     - the frame is seen by the next ``RXPOP``
   * - A store older than a ``TXPUSH`` to bytes the descriptor sends
     - the stored bytes are sent
   * - A store younger than a ``TXPUSH`` to bytes the descriptor sends
     - not ordered in this release: egress may send the old or the new bytes, so rewrite a frame before you queue its descriptor
   * - A CRC or load-store access older than a releasing ``TXPUSH``, to the released frames
     - performed before the release, so ingress never overwrites it
   * - A CRC or load-store access younger than a releasing ``TXPUSH``, to the released frames
     - not allowed; the access may read bytes of a later frame, or wait until ingress writes the space again, which holds issue once the access lags 64 bundles behind, so take every CRC of a frame before you queue its release
   * - Egress of frame *N* before its ``tlast``, end kind 1
     - bytes at least 4 behind ``wr_ptr`` only; the rest and the last beat after ``tlast``
   * - Two descriptors that name one frame
     - both are sent, in order; only the last may release it
   * - A release through a frame that a later descriptor names
     - not allowed; the later descriptor reads released space
   * - ``RXPOP`` with more active lanes than visible frames
     - the lowest active lanes get the frames in order, the others get zero
   * - ``TXPUSH`` with several active lanes
     - queued and sent in lane order

Resets
~~~~~~

The core reset empties both queues, resets the ring to frame 0 at the ring base and drops every read in flight. Two trackers and the egress output register run on ``rst_n`` only. The ingress tracker remembers whether the upstream is inside a frame. ``rx_tready`` is low during the core reset and the cycle after it, also inside a frame. When the reset hits a frame, ingress then keeps ``rx_tready`` high and drops the frame's remaining beats up to its ``tlast``. The egress tracker remembers whether a frame is open on ``tx``; a beat already valid on ``tx`` is held until it is taken. When that beat is the frame's last, the frame ends whole. Otherwise the frame is closed after the reset with a last beat of one zero byte (``tkeep`` 0x1) and bit 0 of ``tuser`` set. ``rst_n`` resets the trackers too, and the stream peers must be reset with it.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Core reset with ingress inside a frame
     - the frame is lost, its remaining beats are taken and dropped, and the next frame is frame 0
   * - Core reset with egress inside a frame
     - the frame is closed by a one-byte error beat before any new frame
   * - Beat offered in the first cycle after the core reset ends
     - ``rx_tready`` is low in that cycle and the beat is taken in the next
   * - Queue instruction in the first cycle after the core reset ends
     - taken in the next cycle

Checker
~~~~~~~

``bmt_pkt_chk`` is bound into ``bmt_pkt_port`` by ``rtl/check/bmt_pkt_bind.sv`` and listed in ``rtl/check/pkt_chk.f``. It checks that both stream beats and the egress read are held until taken, that tkeep is full before ``tlast``, that no stream transfer happens in reset, that ingress stays ready inside a frame, that every command is answered in the cycle after it acts, that ring writes and ring pointers stay in the ring and the write pointer never moves back inside a frame, and that the queue and buffer levels stay within their depths.

Job DMA
-------

In the lookaside build the job DMA (``bmt_job_dma``) takes the place of the packet port. It reads job descriptors from a job ring in host memory, reads the packet of each job over the memory master and writes it into the ingress ring of data memory as one frame. The program sees these frames through the same queue instructions, ring state, words and ordering as in the inline build, so the packet port sections above hold for the lookaside build with the differences given here. Every frame that the program sends is the result of a job. The job DMA writes it to the result buffer of its job in host memory and then posts a completion entry to a completion ring.

Rings
~~~~~

The job ring and the completion ring each hold 2\ :sup:`n` entries at a 64-byte aligned base address in host memory, with *n* from 0 to 15 set in ``JQ_SIZE`` and ``CQ_SIZE``. An index is a 16-bit counter that wraps at 65,536, and the entry of index *i* lies at the base plus the entry size times (*i* mod 2\ :sup:`n`). Job descriptors are 64 bytes and completion entries 16 bytes.

.. list-table::
   :header-rows: 1

   * - Index
     - Written by
     - Meaning
   * - ``JQ_PROD``
     - host
     - one past the last job the host has written
   * - ``JQ_CONS``
     - job DMA
     - one past the last descriptor read; the host may reuse its ring entry, but not its buffers
   * - ``CQ_TAIL``
     - job DMA
     - one past the last completion entry written and answered by the memory
   * - ``CQ_HEAD``
     - host
     - one past the last completion entry the host has read

To submit jobs, you write their descriptors to the job ring and then write the new producer index to ``JQ_PROD``, which acts as the doorbell. While ``JOB_CTRL.ENABLE`` is set the job DMA reads descriptors while (``JQ_PROD`` - fetched) mod 65,536 is not zero. A difference (``JQ_PROD`` - ``JQ_CONS``) mod 65,536 above 2\ :sup:`n` is taken as an empty ring, so a producer index written behind the descriptors already read starts no job. ``JQ_PROD`` can be written at any time, also while jobs are in flight. Descriptors are read in bursts of up to 16, and clearing ``ENABLE`` stops new reads while jobs already read go on. Change a base or a size only while ``ENABLE`` is clear and ``JOB_STATUS.BUSY`` is clear.

The completion ring is full when ``CQ_TAIL`` - ``CQ_HEAD`` equals 2\ :sup:`n`. Read the entries up to ``CQ_TAIL``, or poll the phase bit of the next entry, and then write ``CQ_HEAD``.

Job descriptor
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 63:0
     - packet address, a multiple of 64
   * - 8
     - 63:0
     - result buffer address, a multiple of 64
   * - 16
     - 13:0
     - packet length in bytes, 1 to 9,216
   * - 16
     - 29:16
     - result buffer size in bytes, 0 to 16,383
   * - 24
     - 63:16
     - metadata handed to the program

Other bits and bytes 32 to 63 are ignored. A descriptor is *malformed* when its packet length is 0 or above 9,216, or an address has one of its low six bits set. A malformed job, and a job whose descriptor read got an error response, does not reach the program. It takes no slot and gets a completion entry with ``MALFORMED`` or ``DESC_ERROR`` once the jobs read before it have been handed on.

Jobs as frames
~~~~~~~~~~~~~~

The job DMA holds up to 64 jobs in flight, each in a slot numbered 0 to 63. A job takes a free slot when the reads of its packet are issued and frees it when it ends, which is when its completion entry is due. Each slot also counts the jobs that have taken it, modulo 4, as its generation, so the first job in a slot after a reset has generation 1. The slot and the generation together form the job's tag. Jobs become frames in job ring order, and the frame numbers, placement and queues are those of the packet port.

.. list-table::
   :header-rows: 1

   * - Frame field
     - Value in the lookaside build
   * - metadata
     - bits 63:16 from the descriptor, bits 15:8 the tag of the job (15:14 the generation, 13:8 the slot), the other bits zero
   * - length
     - the packet length; a job packet carries no FCS
   * - ``FCS_BAD``, ``TRUNCATED``
     - never set
   * - ``UPSTREAM``
     - a read of the packet got an error response

With no FCS on a job packet, end kind 2 sends the whole packet, and end kind 1 leaves out its last four bytes.

Results
~~~~~~~

Every job ends exactly once, either with its result frame or with the release of its frame, and each end posts one completion entry. The job DMA takes the frames of the egress stream in the order the tx descriptors were queued, and bits 15:8 of the frame's egress metadata carry the tag of the job that receives it. With word A bit 30 clear the egress metadata is that of frame *N*, so a result for frame *N* reaches its job with no further step. A program that stages metadata with ``TXMETA`` must copy bits 15:8 from the rx metadata of the job's frame. Bits 63:16 of the egress metadata are free, and are the usual place to return CRC and checksum values with the result.

The frame's bytes are written to the result buffer from its start, whole 64-byte beats with ``wstrb`` for the bytes sent. Bytes beyond the buffer size are not written and set ``OVERFLOW``. An appended FCS is part of the result.

A job whose frame is released without a result ends with ``NO_RESULT``. A result counts for this when its descriptor was queued before the descriptor whose release takes in the job's frame, or is that descriptor, so the usual forwarding descriptor that sends frame *N* and releases it ends its job with a result. To drop a job, queue a descriptor with end kind 3, no staged segment and a release. Because a release through frame *N* also releases every older frame, a job that the program neither answers nor releases holds its slot and its ring space only until a younger frame is released. The jobs behind it run and complete meanwhile.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Result frame for a job that is in flight and has no result yet
     - written to the job's result buffer; the job ends when every write is answered
   * - Release of a job's frame, no result queued up to the releasing descriptor
     - the job ends with ``NO_RESULT``, zero metadata and zero bytes written; its slot is freed, and ``READ_ERROR`` is also set when a read of its packet got an error response
   * - Second result frame for one job
     - dropped, ``JOB_STATUS.STRAY`` set; the first result stands
   * - Result frame queued after the descriptor that released the job's frame
     - dropped, ``JOB_STATUS.STRAY`` set
   * - Result frame whose tag names a free slot, or a slot of another generation
     - dropped, ``JOB_STATUS.STRAY`` set

The generation has two bits, so a result frame held back while its slot passes through four more jobs would be taken as a later job's result. A program that sends a result no later than the release of its frame never meets this.

Completion entry
~~~~~~~~~~~~~~~~

The completion entry of a job is written once every write of its result has been answered. Entries are posted in the order the jobs finish, which can differ from job ring order when the program sends results out of order. ``CQ_TAIL`` advances, and ``IRQ_STATUS`` bit 5 is set, when the write of the entry has been answered.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 63:0
     - egress metadata of the result, or zero for a job that did not reach the program
   * - 8
     - 15:0
     - job index, the index of the job's descriptor in the job ring
   * - 8
     - 31:16
     - bytes written to the result buffer
   * - 8
     - 39:32
     - status, below
   * - 8
     - 63
     - phase, bit *n* of the completion index inverted, so the first pass writes one

.. list-table::
   :header-rows: 1

   * - Status bit
     - Name
     - Set when
   * - 0
     - ``DESC_ERROR``
     - the descriptor read got an error response; the job did not run
   * - 1
     - ``MALFORMED``
     - the descriptor is malformed; the job did not run
   * - 2
     - ``READ_ERROR``
     - a read of the packet got an error response; the frame ran with ``UPSTREAM`` set
   * - 3
     - ``WRITE_ERROR``
     - a write of the result got an error response
   * - 4
     - ``OVERFLOW``
     - the result was longer than the buffer and was cut at its size
   * - 5
     - ``FLAGGED``
     - the last beat of the result carried the error flag, because frame *N* was bad
   * - 6
     - ``NO_RESULT``
     - the job's frame was released without a result; no byte was written

Errors
~~~~~~

No error stops the job DMA or holds up the core. Each status bit 0 to 3, a dropped completion and a stray result also set the matching sticky bit of ``JOB_STATUS`` and ``IRQ_STATUS`` bit 4 (DMA error).

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Error response on a descriptor read
     - a completion entry with ``DESC_ERROR`` for each descriptor of the failed beats; ``JQ_CONS`` advances past them
   * - Malformed descriptor
     - a completion entry with ``MALFORMED``
   * - Error response on a packet read
     - the frame is delivered whole with ``UPSTREAM`` set, the failed beats with the data returned; the entry carries ``READ_ERROR``
   * - Error response on a result write
     - the other beats are written; the entry carries ``WRITE_ERROR``
   * - Completion ring full when an entry is due
     - the entry is dropped, ``CQ_TAIL`` does not advance, ``JOB_STATUS.CQ_FULL`` is set and the slot is freed
   * - Error response on a completion write
     - ``CQ_TAIL`` advances and ``JOB_STATUS.CQ_WRITE_ERROR`` is set
   * - Result frame for no job in flight, or a second result (see Results)
     - dropped, ``JOB_STATUS.STRAY`` set

Memory master
~~~~~~~~~~~~~

The job DMA follows the burst rules of the memory master section and uses the IDs below. Each ID has many bursts outstanding, so the memory must return the read data and the write responses of one ID in the order of its requests, as AXI4 requires. The job DMA never holds ``rready`` or ``bready`` low, because it issues a read only when its buffer has room for the whole burst. The buffers below bound what it has outstanding on each channel.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Entries
     - Holds
   * - descriptor buffer
     - 33
     - descriptors read or requested and not yet started as jobs
   * - packet beat buffer
     - 65
     - packet beats read or requested and not yet taken into the ring
   * - write order
     - 16
     - write bursts issued whose data is not yet sent, so at most 16 write addresses run ahead of their data
   * - write response queue
     - 33
     - result write bursts issued and not yet answered

The descriptor and packet beat buffers keep their 33rd and 65th entry in the register that holds the next entry to be read.

.. list-table::
   :header-rows: 1

   * - ID
     - Use
   * - 40
     - result writes
   * - 41
     - completion writes, one beat with ``wstrb`` set for the 16 bytes of the entry
   * - 42
     - descriptor reads, up to 16 beats, one descriptor per beat
   * - 43
     - packet reads

The table DMA and the job DMA share the master through an arbiter. Each address channel grants the two in turn when both request, and a granted request is held in a register, which drives the port, until the memory takes it. A read is granted only while fewer than 32 read bursts of both are outstanding. Write data follows the order of the write addresses, and read data and write responses go to the owner of their ID. From the first cycle of a core reset the arbiter grants nothing until every request issued on the port before the reset has been answered, so a master whose own requests are answered first waits for those of the other.

Resets
~~~~~~

The core reset drops every job in flight without a completion entry, clears ``JOB_CTRL.ENABLE``, sets ``JQ_PROD``, ``JQ_CONS``, ``CQ_HEAD`` and ``CQ_TAIL`` to zero and clears the generation of every slot, so the first job in each slot after it has generation 1. The bases, the sizes and the sticky bits of ``JOB_STATUS`` are kept. Result bytes and completion entries of dropped jobs may be partly written. The memory side of the job DMA runs on ``rst_n`` and keeps the rules of the memory master section through the core reset. A descriptor, packet, result or completion request held in the job DMA's address registers, which the arbiter has not taken, is dropped in the first cycle of the reset and never issued, and a request in the arbiter's register is issued. A write burst already issued gets its remaining beats with ``wstrb`` zero, the responses of earlier requests are taken and dropped, and no new request is issued until every earlier one has been answered. A host write to a job register waits until the core reset has ended. ``rst_n`` resets the job DMA and the arbiter with no regard to open bursts.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Core reset with jobs in flight
     - the jobs are dropped; resubmit them after setting up the rings again
   * - Write to ``JQ_PROD`` in the first cycle after the core reset ends
     - taken; descriptor reads start once ``ENABLE`` is set and the earlier requests are answered
   * - Memory transfer in the first cycle after the core reset ends
     - the job DMA issues no request while responses to its requests from before the reset are due

Checker
~~~~~~~

``bmt_job_chk`` is bound into ``bmt_job_dma`` and ``bmt_arb_chk`` into the arbiter ``bmt_mem_arb``. Both are listed in ``rtl/check/job_chk.f``, which belongs to the lookaside build only. They check that memory requests, write data and stream beats are held until taken, that every burst of the job DMA keeps the burst rules and its own IDs, that the job DMA never holds ``rready`` or ``bready`` low, that no buffer overflows, that slots are taken only when free, that the ring indices move forward by one at a time and stay within their rings, that at most 32 reads are outstanding, that the job DMA takes no new request while responses from before a core reset are due, that the job DMA offers the arbiter no request and the arbiter grants none in a core reset, and that the master is quiet in reset. ``bmt_mem_id_chk``, bound into the arbiter and into the DMA's port, checks that no request rises on the port after the first cycle of a core reset until every request issued before it is answered. For the ends of jobs, ``bmt_job_chk`` checks that a job ended by a release holds its slot and has no result, that a release and a result never end the same slot in one cycle, that every job without a result still has its frame in the frame-order queue, that the queues of jobs and releases stay within their depths, that a taken release names a queued frame, and that ``STRAY`` is set exactly for a first beat that names no job. A release that the port takes must name a frame after the last one it released and of a job already started, so the release queue, which has an entry for each of the 64 jobs of the frame-order queue, never holds more entries than jobs not yet reached by a release. Outside a core reset drain, the write length queue of the memory side holds exactly the write order entries whose address has left the result writer, so it never refuses an address.
