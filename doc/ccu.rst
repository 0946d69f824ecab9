CRC and checksum unit
=====================

The CRC and checksum unit executes the slot-3 instructions ``ccrc``, ``csum``, ``ccrcsum``, ``vguard``, ``cctx`` and ``vcupd``. A CRC or checksum command reads its region of data memory as a stream of 64-byte blocks, one block per cycle, and computes a CRC of any width from 1 to 64 bits, the Internet checksum, or both in the same pass. ``vguard`` computes the CRCs of up to eight logical blocks in one command and writes them to a vector register. Results return to the registers through the scoreboard, so your program never needs to know the unit's latency.

The unit is ``bmt_ccu``. It is built from a command queue, a stream reader with a reorder buffer, a preparation stage, the fold accumulator with the checksum accumulator beside it, a reduction pipeline, the guard collector and the context registers. ``vcupd`` has a short path of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bmt_ccu``
     - EX1 register, fault checks, commit, ``vcupd`` write, busy
   * - ``bmt_ccu_cmdq``
     - four-entry command queue and the unread ranges
   * - ``bmt_ccu_reader``
     - block generation, ordering and ring checks, block request, reorder buffer
   * - ``bmt_ccu_prep``
     - byte masking, reflection, initial value, checksum tree
   * - ``bmt_ccu_accum``
     - fold accumulator and checksum accumulator
   * - ``bmt_ccu_reduce``
     - tail fold, 512 to 128 bits, Barrett reduction, result formatting
   * - ``bmt_ccu_guard``
     - guard collector, guard write and its notice
   * - ``bmt_ccu_ctx``
     - context registers and their use counts
   * - ``bmt_ccu_fold``, ``bmt_ccu_clmul``
     - fold of four 128-bit lanes, 64 x 64 carry-less multiplier
   * - ``bmt_ccu_csum_tree``, ``bmt_ccu_incr``
     - carry-save tree over 32 words, incremental checksum update

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``pipe_ccu_uop``
     - in
     - slot-3 micro-op, valid in the ID cycle the bundle issues
   * - ``vrf_ccu_vd``, ``vrf_ccu_va``
     - in
     - ``vcupd`` operands, read with the micro-op
   * - ``pipe_all_commit``
     - in
     - the bundle in EX1 commits
   * - ``ccu_pipe_ready``
     - out
     - a command may issue now
   * - ``ccu_pipe_ctx_inuse``
     - out
     - a queued or running CRC or guard command uses the context
   * - ``ccu_pipe_ctx_wide``
     - out
     - the context is wider than 32 bits
   * - ``ccu_pipe_fault``
     - out
     - ``COMMAND`` or ``RANGE`` of the command in EX1
   * - ``ccu_pipe_sreg_wr[1:0]``
     - out
     - result writes to ``rd`` and ``rd+1``
   * - ``ccu_vrf_wr``
     - out
     - ``vcupd`` result write and guard write
   * - ``ccu_pipe_vwr_due``
     - out
     - a guard write will be on ``ccu_vrf_wr`` two cycles later
   * - ``ccu_ldm_req_valid``, ``ccu_ldm_req``, ``ldm_ccu_req_ready``
     - out, out, in
     - block reads to data memory
   * - ``ldm_ccu_rsp``
     - in
     - block data with the request's tag
   * - ``lsu_ccu_pending_valid``, ``lsu_ccu_pending_seq``
     - in
     - oldest load-store access not yet in the memory window
   * - ``ccu_lsu_unread[3:0]``
     - out
     - unread byte range of every queued command
   * - ``periph_ccu_ring``
     - in
     - ingress ring write pointer and free end
   * - ``ccu_busy``
     - out
     - a command, block, result, guard write or vector update is in flight

Command flow
------------

The unit registers the micro-op, and for ``vcupd`` both vector operands, at the end of the ID cycle. In the following cycle, EX1, it reports a fault for a ``ccmd`` whose length is above 65,535 (``COMMAND``) or whose start plus length is above ``DMEM_BYTES`` (``RANGE``). ``COMMAND`` takes precedence. The faults of ``vguard`` are given in its own section below. The pipeline raises the other slot-3 faults itself, using ``ccu_pipe_ctx_wide`` for a ``ccrcsum`` on a wide context.

The end check is exact for any 32-bit operands, so a start near 2^32 cannot wrap into range. A single term of ``2 * DMEM_BYTES`` or more is out of range by itself, so the unit adds only the low ``log2(DMEM_BYTES) + 1`` bits of each term, in carry-save form for the guard command's five terms, and flags any higher bit separately. One parallel-prefix add of the two carry-save rows gives the end, which the queue keeps as the end of the unread range. The ``RANGE`` check does not wait for the sum. The end is below ``DMEM_BYTES`` when neither row has a bit at or above it and the add carries nothing into that bit, and it equals ``DMEM_BYTES`` when every bit of the rows and the limit matches the carry that the limit needs there, a test without carry propagation.

Nothing changes in the unit unless ``pipe_all_commit`` is set in EX1. On commit a ``ccmd`` or ``vguard`` enters the command queue, a ``cctx`` writes its field, and a ``vcupd`` computes and writes its result in the next cycle. EX1 never stalls.

``ccu_pipe_ready`` is set while the queue has room for the command in EX1 and for one more, that is while the number of queued commands plus one for a command in EX1 is below four. A ``ccmd`` or ``vguard`` must issue only with ``ccu_pipe_ready`` set. ``cctx`` and ``vcupd`` do not need it.

``ccu_pipe_ctx_inuse[c]`` is set from the EX1 cycle of a CRC or guard command on context *c* (before it is known to commit) until its results have been written. A use count per context is incremented on commit and decremented with the result write. The pipeline holds a ``cctx`` to context *c* in ID while the bit is set, so a context never changes under a command that uses it. A checksum-only command does not use its context.

Results
~~~~~~~

Every ``ccmd`` writes its results in one cycle, through ``ccu_pipe_sreg_wr[0]`` for ``rd`` and ``ccu_pipe_sreg_wr[1]`` for ``rd+1``. Each destination register receives exactly one write event. A ``vguard`` writes its vector register instead, as described in its own section. Commands complete in the order they were issued, guard writes included.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``rd``
     - ``rd+1``
   * - CRC, width up to 32
     - CRC, zero-extended
     - not written
   * - CRC, width above 32
     - CRC bits 31:0
     - CRC bits 63:32
   * - checksum
     - checksum, zero-extended
     - not written
   * - both
     - CRC, zero-extended
     - checksum, zero-extended

A write to ``r0`` is presented like any other and discarded by the register file.

Command tracking
~~~~~~~~~~~~~~~~

A command is tracked in three places on its way through the unit:

* The command queue holds up to four commands from commit until the memory has accepted the last block read of the command. Each entry drives one ``ccu_lsu_unread`` range.
* The reorder buffer holds up to 16 blocks between request and fold, each with a copy of its command's destination, mode, context, seed and option.
* The reduction pipeline holds one result per stage, six stages and the result register, each with its own destination tag. A guard command has one result per logical block.

A command leaves the queue as soon as its reads are issued, so the queue never waits for a result, and back-to-back short commands stream without a gap.

Stream reader
-------------

The reader issues block reads in command order at ``start``, ``start + 64``, ``start + 128`` and so on, ``ceil(length / 64)`` blocks per command. Because every block starts at a multiple of 64 bytes from the region's start, byte *j* of block *i* is region byte ``64i + j`` for any start offset, and only the last block can be partial. A command of length zero reads nothing. It passes through the reorder buffer as an empty block so that its result stays in order.

A block goes through three registers before it reaches memory:

#. Generation takes the next block of the oldest command that still has blocks to issue and computes its fill (the number of region bytes in it, 64 except in the last block) and the address of its last region byte.
#. The check stage holds the block until its reads are allowed, the reorder buffer has a free entry and the request register is free. It allocates the reorder entry, whose index is the request tag.
#. The request register drives ``ccu_ldm_req`` (kind ``LDM_BLOCK``, read, ``addr``, ``tag``) and holds it stable until ``ldm_ccu_req_ready``.

One block per cycle moves through the three registers when the memory is always ready. The data memory keeps three window slots for the reader, so a block that waits a cycle for a sub-bank (for example behind a scalar load or store of the same loop) does not stop the stream. With the loop's descriptor loads and result stores, ``make test-crc`` measures 63.47 bytes per cycle at 512 bytes (``crc.rate_512``) and 62.00 at 1,500 bytes (``crc.rate_1500``).

Ordering with the load-store unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command with sequence number *s* may issue a block read only while ``!lsu_ccu_pending_valid || seq_older(s, lsu_ccu_pending_seq)``. Every older load-store access, including a slot-1 access in the same bundle, has then entered the memory window, so the read sees the stored bytes. The check stage tests the condition for every block.

``ccu_lsu_unread[k]`` reports queue entry *k*. ``lo`` is the address of the first block that the memory has not yet accepted and ``hi`` is ``start + length``. The range is valid while the entry is occupied and the command is not empty. The load-store unit holds a younger write that overlaps ``[lo, hi)`` until the unit has read those bytes.

Ingress ring
~~~~~~~~~~~~

While ``periph_ccu_ring.active`` is set, the check stage holds a block whose region bytes reach ring bytes not yet written. The ring is the top half of data memory. Bytes from ``wr_ptr`` forward up to ``free_end`` (excluded), circularly within the ring, are not yet written, and equal pointers mean that every byte is written. With offsets taken modulo the ring size from ``wr_ptr``, a block waits when its first ring byte has an offset below ``free_end - wr_ptr`` or when its bytes wrap past ``wr_ptr``. Bytes below the ring base and bytes past the region's end are not checked. Only the waiting block and the blocks behind it wait, outside the memory window. ``DMEM_BYTES`` must be a power of two for this check.

Reorder buffer
~~~~~~~~~~~~~~

The memory may return the responses of the unit's requests in any order. A response writes the entry named by its tag and marks it filled. The oldest entry moves to the preparation stage as soon as it is filled, one per cycle, so the fold sees blocks in request order. An entry is held from the check stage until the cycle after its block leaves, that is for the memory latency plus three cycles. Sixteen entries therefore keep one block per cycle for a memory latency (from acceptance to response) of up to 13 cycles. Beyond that the rate falls to 16 blocks per latency plus three cycles.

CRC arithmetic
--------------

The unit computes every CRC in one internal domain, so that the same multipliers and constants serve every width and both bit orders.

Message polynomial
~~~~~~~~~~~~~~~~~~

Let *n* be the width from ``CONFIG`` and ``P(x) = x^n + POLY(x)``, where bit *i* of ``POLY`` is the coefficient of ``x^i``. The unit reduces by the degree-64 polynomial

``P'(x) = P(x) * x^(64-n)``

which is ``x^64`` plus ``POLY`` shifted left by ``64 - n`` bits. The message of *L* bytes becomes the polynomial ``M(x)`` of degree below ``8L`` in which byte 0 is most significant and, within a byte, bit 7 comes first. For a reflected context every byte is bit-reversed before it enters the fold, so bit 0 comes first.

The CRC of the parametrized model is the register value after the message, ``R = (INIT * x^(8L) + M * x^n) mod P``, reflected over *n* bits when the context is reflected, and XORed with ``XOROUT``. ``INIT`` is the register value before the first bit, in the unreflected register. Scaled to the internal domain this is

``R * x^(64-n) = (INIT' * x^(8L) + M * x^64) mod P'``, with ``INIT' = INIT * x^(64-n)``.

The unit therefore XORs the 64-bit ``INIT'`` onto the first eight message bytes, where ``INIT' * x^(8L)`` lands. When the message is shorter than eight bytes, the part of ``INIT'`` that falls below the message, ``(INIT' * x^(8L)) mod x^64``, is XORed onto the remainder instead. A region of length zero returns ``INIT`` after reflection and final XOR.

Context fields
~~~~~~~~~~~~~~

All constants are remainders of degree below 64 and are held with the coefficient of ``x^i`` in bit *i*. The reflection of the context changes only ``K11``, because the fold works in the normal bit order for every context.

.. list-table::
   :header-rows: 1

   * - Field
     - Name
     - Value
     - Used by
   * - 0
     - ``CONFIG``
     - bits 6:0 width *n*, bit 8 reflect
     - everywhere
   * - 1
     - ``POLY``
     - polynomial without ``x^n``, normal form
     - not read by the unit
   * - 2
     - ``INIT``
     - initial register value
     - not read by the unit
   * - 3
     - ``XOROUT``
     - final XOR
     - not read by the unit
   * - 4
     - ``K0``
     - ``x^576 mod P'``
     - fold, high half of a lane
   * - 5
     - ``K1``
     - ``x^512 mod P'``
     - fold, low half of a lane
   * - 6
     - ``K2``
     - ``x^448 mod P'``
     - 512 to 128 bits, lane 3 high
   * - 7
     - ``K3``
     - ``x^384 mod P'``
     - 512 to 128 bits, lane 3 low
   * - 8
     - ``K4``
     - ``x^320 mod P'``
     - 512 to 128 bits, lane 2 high
   * - 9
     - ``K5``
     - ``x^256 mod P'``
     - 512 to 128 bits, lane 2 low
   * - 10
     - ``K6``
     - ``x^192 mod P'``
     - 512 to 128 bits, lane 1 high
   * - 11
     - ``K7``
     - ``x^128 mod P'``
     - 512 to 128 bits, lane 1 low, and the product by ``x^64``
   * - 12
     - ``K8``
     - ``floor(x^128 / P') - x^64``
     - Barrett quotient
   * - 13
     - ``K9``
     - ``P' - x^64``, that is ``POLY * x^(64-n)``
     - Barrett product
   * - 14
     - ``K10``
     - ``INIT * x^(64-n)``
     - initial accumulator
   * - 15
     - ``K11``
     - ``XOROUT * x^(64-n)``, or for a reflected context ``XOROUT`` bit-reversed over 64 bits
     - final XOR

Fields 1 to 3 belong to the architectural context and are written by ``cctx`` like the others, but the unit takes everything it needs from ``CONFIG`` and ``K0`` to ``K11`` and does not store them. The assembler's library (``bmt_crcctx``) computes all sixteen fields with carry-less polynomial arithmetic. Running the library as a script checks its folded arithmetic against a bitwise CRC and against the catalogue check values of CRC-32, CRC-32C, CRC-64/NVME, CRC-64/ECMA-182, CRC-64/WE and four narrower CRCs.

A context that was never loaded is all zeros after reset. Its width of zero is not a valid CRC, and a command that uses it raises ``COMMAND``.

Preparation
~~~~~~~~~~~

The preparation stage zeroes the bytes of a block past its fill, bit-reverses every byte for a reflected context, XORs ``K10`` onto bytes 0 to 7 of the first block (only those inside the region), and places byte 0 in bits 511:504 of the block polynomial. It also selects ``K0`` and ``K1`` of the block's context into registers, so the fold reads its constants from flops.

Fold
~~~~

The 512-bit accumulator ``A`` is four 128-bit lanes, lane *j* holding the coefficients of ``x^(128j)`` to ``x^(128j+127)``. A lane with 64-bit halves ``H`` and ``L`` stands for ``H * x^64 + L``, so one fold step computes for every lane

``lane' = H * K0 + L * K1``

which is congruent to ``lane * x^512`` modulo ``P'``. The eight products use eight 64 x 64 carry-less multipliers. A full block of 64 bytes gives ``A' = fold(A) + B``, and the first block of a command starts from a zero accumulator, so the next command follows with no gap.

The feedback loop runs from the accumulator flops through the first-block clear, the partial-product AND, the 64-input XOR tree of the multiplier (six levels), and two XOR levels that add the other product and the block, back to the flops. Each accumulator bit drives 64 AND gates, which costs a buffer tree of two or three levels. About twelve gate levels fit comfortably in 2.5 ns. Everything else (byte masking and reflection, constant selection, the tail shift, the reduction) sits in other stages. A generic two-input gate mapping of ``bmt_ccu_fold`` alone, run by hand and not by a make target, gives nine gate levels from accumulator to result before fanout buffering. The loop was not timed by synthesis at the slow corner.

Tail and reduction
~~~~~~~~~~~~~~~~~~

When a command's last block holds only *t* bytes (1 to 63), the fold stage does not fold it. It passes the accumulator and the block to the reduction pipeline, which shifts the accumulator and the *t* tail bytes together as one ``512 + 8t``-bit value. That value is ``H' * x^512 + L'``, with ``H'`` the top ``8t`` bits of the accumulator, and one ordinary fold of ``H'`` with ``K0`` and ``K1`` onto ``L'`` gives a 512-bit value congruent to the whole message. Only the fixed distances ``x^576`` and ``x^512`` are needed for any tail length. A full last block is folded in the fold stage and passes with a shift of zero.

The reduction pipeline has its own 17 multipliers and six stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Multipliers
   * - 1
     - shift accumulator and tail together, add the seed halves to the checksum
     - none
   * - 2
     - fold the shifted-out bits with ``K0``, ``K1``, fold the checksum sum to 17 bits
     - 8
   * - 3
     - fold lanes 3, 2 and 1 onto lane 0 with ``K2`` to ``K7``, giving 128 bits ``Y``, add the end-around carry
     - 6
   * - 4
     - ``Z = Y_high * K7 + Y_low * x^64``, the product by ``x^64`` modulo ``P'``
     - 1
   * - 5
     - Barrett quotient ``q = Z_high + (Z_high * K8) / x^64``
     - 1
   * - 6
     - remainder ``R' = Z_low + (q * K9) mod x^64``, plus the short-message part of ``INIT'`` and ``K11``
     - 1

The Barrett step is exact because ``Z`` has degree below 128. The result register then bit-reverses all 64 bits for a reflected context, which places the reflected *n*-bit CRC in the low bits, or shifts right by ``64 - n`` bits for a normal context. Each stage reads the constants of its command's context by the context number that travels with the command.

Checksum
--------

Beside the fold, a carry-save tree adds the 32 big-endian 16-bit words of each block (bytes ``2w`` and ``2w+1``, masked bytes counted as zero, so an odd length is padded with a zero byte). The fold stage adds the tree's two outputs to a 32-bit running sum of the command, which cannot overflow for 65,535 bytes. Because blocks start at the region's start, words are always counted from the start of the region, and a region that starts on an odd address needs no byte swap.

The reduction pipeline adds both 16-bit halves of the seed, folds the sum twice with end-around carry, and complements it. With the zero option a result of 0x0000 is returned as 0xFFFF.

Incremental update
------------------

``vcupd`` computes, for every lane, ``~(~HC + ~m + m')`` with a three-input 18-bit add and two end-around folds, where ``HC`` is bits 15:0 of the ``vd`` lane, ``m`` bits 15:0 and ``m'`` bits 31:16 of the ``va`` lane. The write in the cycle after EX1 enables bytes 0 and 1 of every active lane (lane *i* active when ``exec[i]`` and ``mask[4i]`` are set), so bits 31:16 and inactive lanes keep their value. The write is presented once even when no lane is active.

Guard command
-------------

``vguard vd, ra, rb, rc, ctxC, n`` computes the CRCs of *N* logical blocks with context *C* and writes them to the vector register ``vd`` in one write. Block *k* holds the *S* bytes from ``A + k * D``, where ``A``, ``S`` and ``D`` are the values of ``ra``, ``rb`` and ``rc`` and *N* is the count field. Each block is a message of its own, so CRC *k* equals the result of a ``ccrc`` of block *k* with the same context. For NVMe protection information you load CRC-64/NVME into the context, and ``D`` is ``S + 16`` for the extended layout or ``S`` when the tuples sit in a separate buffer.

.. list-table::
   :header-rows: 1

   * - Fault
     - Condition
   * - ``COMMAND``
     - *N* is 0 or above 8, *S* is 0 or above 65,535, ``D`` is below *S*, or the context width is 0 or above 64
   * - ``RANGE``
     - ``A + (N - 1) * D + S`` is above ``DMEM_BYTES``

``COMMAND`` takes precedence, and a block that ends exactly at ``DMEM_BYTES`` is in range. The command takes one queue entry and needs ``ccu_pipe_ready`` like a ``ccmd``.

Block walk
~~~~~~~~~~

The reader walks the blocks in order. Block *k* is read at ``A + k * D``, ``A + k * D + 64`` and so on, ``ceil(S / 64)`` reads, and the first read of block *k + 1* follows the last read of block *k* in the next cycle. Every block gets the first-block clear, the initial value and, when *S* is not a multiple of 64, the tail path, exactly as a ``ccrc`` of the block would. A run of guard commands therefore streams one 64-byte read per cycle across block and command boundaries.

The load-store order check and the ring check apply to every read, as for ``ccrc``. The unread range of the command runs from the first read that the memory has not yet accepted to ``A + (N - 1) * D + S``. Each read carries the start of the next block from the reader's walk, and after the last read of a block is accepted, ``lo`` moves to that start. The gaps between later blocks stay inside the range, so a younger store into a gap also waits until the run has been read.

Collector
~~~~~~~~~

The reduction pipeline returns one result per block, in order, with the element number *k* and a flag on the last block. Guard results go to the collector instead of the scalar write ports. The collector holds eight 64-bit elements, element *k* being bytes ``8k`` to ``8k + 7`` of ``vd``. With *w* the context width, it places CRC *k* zero-extended and big-endian in the first ``ceil(w / 8)`` bytes of element *k* and sets the other bytes of the element to zero. The reduction pipeline hands it the CRC of the result register masked to *w* bits, so the collector only moves bytes. Element 0 also clears elements 1 to 7, so elements *N* to 7 are zero.

.. list-table::
   :header-rows: 1

   * - CRC
     - Value
     - Bytes ``8k`` to ``8k + 7``
   * - CRC-64/NVME
     - 0x1122334455667788
     - 11 22 33 44 55 66 77 88
   * - CRC-32C
     - 0xE3069283
     - E3 06 92 83 00 00 00 00
   * - CRC-16/T10-DIF
     - 0xD0DB
     - D0 DB 00 00 00 00 00 00

In the cycle after the last block's result the collector writes ``vd`` on ``ccu_vrf_wr`` with all 64 byte enables. This is the cycle in which a ``ccmd`` result would have been written, so guard writes and scalar results leave the unit in issue order. The context stays in use and ``ccu_busy`` stays set until the write.

Sharing the vector write port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Guard writes share ``ccu_vrf_wr`` with ``vcupd``, which writes two cycles after its ID cycle. A guard write never waits. Instead ``ccu_pipe_vwr_due`` is set in cycle *t* exactly when a guard write will be on ``ccu_vrf_wr`` in cycle *t + 2*, and the pipeline must hold a bundle with ``vcupd`` in ID while it is set. The notice comes from a flop, loaded from the reduction stage that is three cycles ahead of the write. If a ``vcupd`` write met a guard write, the guard write would be presented and the ``vcupd`` write lost. The bound checker reports that case as an error.

Latency and throughput
----------------------

The figures below were measured by ``make test-ccu`` with a memory that accepts every request and returns each block five cycles after it accepts it. Latency counts from the ID cycle of the command to the cycle of its result write.

.. list-table::
   :header-rows: 1

   * - Length in bytes
     - Latency in cycles
   * - 0
     - 14
   * - 1 to 64
     - 20
   * - 65 to 128
     - 21
   * - 512
     - 27
   * - 1,500
     - 43

In general a command of *b* blocks takes ``14 + b`` cycles plus the memory latency, while a command of length zero takes 14 cycles.

Back-to-back CRC-32C and checksum commands (mode both) stream one block per cycle. The rates below count every byte of the run over the cycles from the first issue to the last result write, so they include one latency. The target is 60 bytes per cycle at 512, 1,500, 4,096 and 9,216 bytes and for a uniform mix.

.. list-table::
   :header-rows: 1

   * - Length in bytes
     - Bytes per cycle
     - One block per cycle
   * - 512
     - 63.66
     - 64.00
   * - 1,500
     - 62.18
     - 62.50
   * - 4,096
     - 63.66
     - 64.00
   * - 9,216
     - 63.66
     - 64.00
   * - uniform 512 to 9,216
     - 63.34
     - 63.59
   * - 513
     - 56.73
     - 57.00
   * - 520
     - 57.50
     - 57.78
   * - 528
     - 58.38
     - 58.67
   * - 544
     - 60.14
     - 60.44
   * - 576
     - 63.66
     - 64.00

A command pays for its partly filled last block, so a stream of one length just above a multiple of 64 bytes stays below 60 bytes per cycle even at one block per cycle.

A guard command of *N* blocks of *S* bytes takes ``14 + N * ceil(S / 64)`` cycles plus the memory latency, counted from its ID cycle to its write. The table gives the figures of ``make test-ccu`` with the memory described above (``ccu_guard_rate_512`` and ``ccu_guard_rate_4096``). Their rates count the block data of back-to-back runs of eight blocks, placed 16 bytes more than their size apart, and their latencies are those of the first run, which finds the unit idle. The target is 60 bytes per cycle. One block of 64 bytes takes 20 cycles, like a ``ccrc`` of the same length. That figure comes from a unit simulation outside the suite.

.. list-table::
   :header-rows: 1

   * - Blocks
     - Latency in cycles
     - Bytes per cycle
   * - 8 of 512 bytes
     - 83
     - 63.50
   * - 8 of 4,096 bytes
     - 531
     - 63.69

Verification
------------

The unit testbench (``make test-ccu``) drives the unit alone. Its expected CRCs are zlib's for CRC-32 and the reference model's for the others. The generator computes them with a byte-wise table CRC written for the testbench, and the testbench recomputes every one with the model's bitwise CRC before the simulation starts and fails the test on any difference. The expected checksums come from a plain checksum written for the testbench. It covers CRC-32, CRC-32C, reflected CRC-64 (NVMe), two non-reflected 64-bit CRCs, random polynomials of width 1 to 64 with random initial value, final XOR and reflection, every length 0 to 2,051 at every start offset 0 to 63 for CRC-32, CRC-32C and both 64-bit CRCs, lengths up to 9,216 and 65,535, back-to-back short commands, random memory stalls with responses out of order and up to 60 cycles late, a full queue, checksums with odd start and length, seeds and the zero option, ``vcupd``, faults and killed bundles, held load-store accesses and an ingress ring that fills while commands wait. The testbench also checks every block address, the load-store ordering of every read, the ring check and the exact unread ranges in every cycle. The guard tests compare every guard CRC with the model's bitwise CRC before the run starts. They cover every count from 1 to 8, widths from 1 to 64, each fault condition with ``COMMAND`` ahead of ``RANGE``, killed bundles and core resets at each stage of a command, ring waits, the exact unread ranges, and ``vcupd`` bundles offered in every cycle from three before to three after a guard write. The guard sweep runs every block size from 1 to 4,160 bytes at every start offset. Each test runs in a simulation of its own, and ``make test-ccu`` runs ``CCU_JOBS`` of them at a time. ``CCU_SWEEP=0`` leaves out both sweeps, which take most of the suite's time. The Verification guide, section CRC sweeps, gives the sweep's runs and memory settings.

The bound checker ``bmt_ccu_chk`` asserts that the command queue never overflows or underflows, that a waiting request stays stable, that no read issues before the load-store condition holds, that every response matches an outstanding tag, that every command produces its result events exactly once, and that every fold step gives the same bitwise remainder as the two blocks it combines. For guard commands it counts scalar and guard commands apart and asserts that the block results arrive with elements 0 to *N - 1* in order, that the last flag comes with element *N - 1*, that every command is written once in the cycle after its last result, that the context is in use meanwhile, that ``ccu_pipe_vwr_due`` is set exactly two cycles before every guard write, that no ``vcupd`` issues while it is set, and that a guard write and a ``vcupd`` write never fall in the same cycle.

``make formal-ccu`` proves with SymbiYosys that one fold step equals the bitwise CRC for every accumulator, block and polynomial at two small sizes of the same RTL modules (``HALF_W`` of 4 with two lanes, and 3 with four lanes), with the constants computed in the proof harness. The property has no state, so the proof by induction at depth 1 is complete for those sizes. Both tasks ran in parallel and took 3 minutes 7 seconds on an eight-core machine. The proof is not part of the regular test run. The full-size fold module is checked only by simulation, through the same property in the bound checker.
