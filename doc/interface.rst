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

Instruction memory is 4,096 bundles (64 KB) in both sizes.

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

Every host beat is taken as 8 bytes at the 8-byte aligned address below it, with ``wstrb`` selecting the bytes written, whatever ``awsize`` says. INCR and FIXED bursts are served. A WRAP burst gets ``SLVERR`` on every beat. Registers are 64 bits wide at 8-byte aligned offsets. Within an INCR burst to registers the address advances by 8 per beat. A write updates only the bytes enabled by ``wstrb``. A read or write outside the map, a write to a read-only register, or an aperture access to instruction memory while the core runs gets ``SLVERR``; the write has no effect and the read returns zero. Every register write takes effect, and is answered, only after every earlier aperture write has been performed, so a doorbell, a run or a pointer load never overtakes data written before it.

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
     - 0 ``HALTED``, 1 ``BUSY``, 2 ``FAULTED``, 3 ``BP_HIT``, 4 ``CORE_RESET``, 5 ``WBUF_EMPTY``, 7:6 breakpoint that hit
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
     - 2:0 class (0 scalar, 1 vector, 2 mask, 3 ``EXEC``, 4 loop, 5 PC), 12:8 index, 18:16 64-bit word within a vector
   * - 0x0070
     - ``DBG_DATA``
     - RW
     - the selected register; allowed while halted, ``SLVERR`` otherwise
   * - 0x1000 to 0x1FFF
     - ``DATA``
     - RW
     - data aperture

``STATUS.BUSY`` is set while any operation of the core is in flight, and also while a host aperture access is being performed in data memory. ``IRQ_STATUS`` bits 1 to 5 are set by their events and stay set until written with one. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

The loop class of ``DBG_SEL`` reads index 0 and 1 as the inner and outer loop: bits 11:0 start, 27:16 end, 63:32 remaining count, and index 2 as the number of active loops. A debug read of a register that waits for an earlier result waits for it, so the read data is delayed.

Data aperture
-------------

Each beat written to the aperture, whatever its address inside the aperture, is stored at ``WPTR`` and advances ``WPTR`` by 8. Each beat read returns the 8 bytes at ``RPTR`` and advances ``RPTR`` by 8. The two pointers move independently. Writes enter an 8-entry posted-write buffer and are answered when they enter it. Reads are served from an 8-entry buffer that prefetches ahead of ``RPTR``. A full write buffer holds ``wready`` low, and an empty read buffer holds ``rvalid`` low; neither condition is an error. An aperture write discards read-buffer entries that it overlaps, so a read after a write to the same address returns the written data.

Pointer bit 32 selects instruction memory, where bundle *p* occupies bytes ``16p`` to ``16p+15`` and syllable 0 is the low word. Instruction memory is reachable only while the core is halted. A data pointer beyond ``DMEM_BYTES`` makes the access get ``SLVERR``.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Program loads and stores, CRC reads, to the same bytes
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
     - a DMA command with an error response completes
   * - 5
     - job completion
     - a completion entry is posted (lookaside build)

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

The core reset drops every DMA command without completing it. Bytes in data memory that a dropped read command was writing may be partly written. The memory master itself is reset only by ``rst_n``, and behaves as follows through a core reset:

* A request whose valid is already asserted stays asserted, with its payload, until it is accepted.
* Every write burst whose address has been issued gets all its remaining beats, with ``wstrb`` zero, and ``wlast`` on its last beat.
* Read data and write responses of requests issued before the reset are accepted and dropped.
* No new request is issued until every request issued before the reset has been answered, even when the core reset has ended.

``rst_n`` resets the master with no regard to open bursts, so the memory and its interconnect must be reset with the block, as for the other AXI ports.

Ingress ring rules
------------------

The packet port is not built in this release, and its ports are tied off as the README lists. The following rules of the ring are fixed now, because the load-store unit, the CRC reader and the data memory already follow them.

* Ingress accepts the first beat of a frame only when the free ring space from the frame's start address holds a largest frame (9,216 bytes plus the placement skew). Every frame whose descriptor the program can see is therefore able to finish.
* Ring space is released in frame order, and only when egress has read the frame and every older load-store read and write and every older CRC and DMA access to the released frames has been performed.
* A load-store access or a CRC block that touches ring bytes not yet written waits until ingress has written them. Load-store accesses wait before the memory window with younger accesses behind them, while a CRC block waits alone.
* Until tlast has arrived, a transmit segment that ends at the frame's end less its FCS uses only bytes at least 4 behind the write pointer.
