Instruction set
===============

Bometa-DSP issues one bundle per cycle. A bundle is 128 bits and holds four 32-bit syllables. Syllable *i* occupies bits ``32*i+31`` to ``32*i`` and goes to slot *i*. The program counter (PC) counts bundles, is 12 bits wide and wraps modulo 4,096. An all-zero syllable is a NOP in every slot.

Architectural state
-------------------

.. list-table::
   :header-rows: 1

   * - State
     - Size
     - Notes
   * - ``r0`` to ``r31``
     - 32 bits each
     - ``r0`` reads as zero and writes to it are discarded
   * - ``v0`` to ``v31``
     - 512 bits each
     - byte *j* is bits ``8j+7:8j``, lane *i* is bits ``32i+31:32i``
   * - ``m0`` to ``m7``
     - 64 bits each
     - bit *j* belongs to vector byte *j*; ``m0`` reads as all ones and writes to it are discarded
   * - ``EXEC``
     - 16 bits
     - execution mask, one bit per lane, all ones after reset
   * - loop stack
     - 2 entries
     - start PC, end PC and remaining count of each active loop
   * - CRC contexts
     - 4 x 16 fields of 64 bits
     - written by ``cctx``
   * - data memory
     - ``DMEM_BYTES`` bytes
     - little-endian, byte addressed from 0
   * - doorbells
     - 32 bits each way
     - see the interface specification

After either reset the scalar and mask registers are zero (``m0`` still reads as all ones), ``EXEC`` is all ones, no loop is active and the CRC contexts are zero. Vector registers hold unknown values until written.

Every syllable of a bundle reads its registers before any syllable of the bundle writes. All memory accesses of the program are performed in program order, and within a bundle the slot-1 access comes before the slot-3 command, so a CRC or guard command issued beside a store sees the stored bytes. The bundle that follows a write of ``EXEC`` is the first to use the new value.

Elements and masks
------------------

Vector syllables carry an element size ``sz`` (0 = 8 bits, 1 = 16 bits, 2 = 32 bits, 3 is illegal where the size is used) and a mask register ``mk``. Element *e* of size *s* bytes covers bytes ``e*s`` to ``e*s+s-1``. The element is *active* when bit ``e*s`` of ``mk`` is set and lane ``(e*s)/4`` is set in ``EXEC``. A syllable changes only active elements of its destination. Inactive elements, inactive lanes and masked-off bytes keep their value in registers and in memory. Masks written by a compare set or clear every bit of an element.

Syllable fields
---------------

.. list-table::
   :header-rows: 1

   * - Bits
     - 31:26
     - 25:21
     - 20:16
     - 15:11
     - 10:0
   * - Field
     - ``op``
     - ``rd`` / ``vd``
     - ``ra`` / ``va``
     - ``rb`` / ``vb``
     - format specific

Bits that a format does not use are ignored and written as zero by the assembler. A 3-bit mask index in bits 23:21 (destination) or 18:16 and 13:11 (sources) uses the low bits of the 5-bit field. Offsets are two's complement. An unknown ``op``, an unknown function code or an illegal size raises ``ILLEGAL``.

Slot 0: scalar ALU, control and lanes
-------------------------------------

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Fields
     - Operation
   * - 0x01
     - ``add rd, ra, rb`` and the other functions
     - ``rd``, ``ra``, ``rb``, ``fn`` in 3:0
     - ``rd = ra fn rb``
   * - 0x02
     - ``addi rd, ra, imm``
     - ``imm`` in 15:0, sign-extended
     - ``rd = ra + imm``
   * - 0x03
     - ``andi rd, ra, imm``
     - ``imm`` in 15:0, zero-extended
     - ``rd = ra & imm``
   * - 0x04
     - ``ori rd, ra, imm``
     - zero-extended
     - ``rd = ra | imm``
   * - 0x05
     - ``xori rd, ra, imm``
     - zero-extended
     - ``rd = ra ^ imm``
   * - 0x06
     - ``slli rd, ra, sh``
     - ``sh`` in 4:0
     - ``rd = ra << sh``
   * - 0x07
     - ``srli rd, ra, sh``
     - ``sh`` in 4:0
     - logical right shift
   * - 0x08
     - ``srai rd, ra, sh``
     - ``sh`` in 4:0
     - arithmetic right shift
   * - 0x09
     - ``slti rd, ra, imm``
     - sign-extended
     - ``rd = (ra < imm)`` signed
   * - 0x0A
     - ``sltiu rd, ra, imm``
     - sign-extended
     - ``rd = (ra < imm)`` unsigned
   * - 0x0B
     - ``lui rd, imm``
     - ``imm`` in 15:0
     - ``rd = imm << 16``
   * - 0x10 to 0x15
     - ``beq``, ``bne``, ``blt``, ``bge``, ``bltu``, ``bgeu`` ``rs, rt, target``
     - ``rs`` in 25:21, ``rt`` in 20:16, hint in 15, offset in 14:0
     - taken when ``rs`` compares true with ``rt``; ``blt`` and ``bge`` are signed
   * - 0x16
     - ``bany mk, target``
     - ``mk`` in 23:21, hint in 15, offset in 14:0
     - taken when some lane set in ``EXEC`` has bit ``4i`` of ``mk`` set
   * - 0x17
     - ``ball mk, target``
     - as ``bany``
     - taken when every lane set in ``EXEC`` has bit ``4i`` of ``mk`` set, so also when ``EXEC`` is zero
   * - 0x18
     - ``jmp target``
     - offset in 14:0
     - always taken
   * - 0x19
     - ``jal rd, target``
     - ``rd``, offset in 14:0
     - ``rd = (PC + 1) mod 4096``, always taken
   * - 0x1A
     - ``jr ra``
     - ``ra``
     - next PC is ``ra[11:0]``
   * - 0x1C
     - ``loop ra, end``
     - ``ra``, end offset in 11:0
     - loop set-up, count from ``ra``
   * - 0x1D
     - ``loopi count, end``
     - count in 25:12, end offset in 11:0
     - loop set-up, count from the immediate
   * - 0x1E
     - ``lbrk``
     - none
     - pops the innermost loop; no effect when none is active
   * - 0x20
     - ``halt``
     - none
     - the core halts after this bundle with PC at the next bundle
   * - 0x21
     - ``dbrd rd``
     - ``rd``
     - ``rd`` = host-to-core doorbell bits
   * - 0x22
     - ``dbclr ra``
     - ``ra``
     - clears the host-to-core doorbell bits set in ``ra``
   * - 0x23
     - ``dbset ra``
     - ``ra``
     - sets the core-to-host doorbell bits set in ``ra``
   * - 0x24
     - ``exset mk``
     - ``mk`` in 23:21
     - ``EXEC[i] = mk[4i]``
   * - 0x25
     - ``exget rd``
     - ``rd``
     - ``rd = EXEC``, zero-extended
   * - 0x26
     - ``exsetr ra``
     - ``ra``
     - ``EXEC = ra[15:0]``
   * - 0x28
     - ``dbany mk, target, join``
     - ``mk`` in 23:21, hint in 24, join offset in 20:11, target offset in 10:0
     - divergent branch: lane *i* takes it when any of bits ``4i`` to ``4i+3`` of ``mk`` is set
   * - 0x29
     - ``dball mk, target, join``
     - as ``dbany``
     - divergent branch: lane *i* takes it when all of bits ``4i`` to ``4i+3`` of ``mk`` are set
   * - 0x2A
     - ``dpop``
     - none
     - pops the divergence stack: ``EXEC`` = the entry's restore mask and its pending path is dropped

ALU function codes are 0 ``add``, 1 ``sub``, 2 ``and``, 3 ``or``, 4 ``xor``, 5 ``sll``, 6 ``srl``, 7 ``sra``, 8 ``slt``, 9 ``sltu``, 10 ``min``, 11 ``max``, 12 ``minu``, 13 ``maxu``. Shifts use ``rb[4:0]``. ``slt`` and ``sltu`` write 0 or 1. Codes 14 and 15 are illegal.

Branch and jump targets are ``PC + offset`` modulo 4,096, where PC is the address of the bundle that holds the branch. The hint bit only affects timing: a branch hinted taken, ``jmp`` and ``jal`` redirect fetch with no lost cycle, and a conditional branch that goes against its hint costs exactly one bundle. ``jr`` and every loop set-up cost one bundle.

Hardware loops
~~~~~~~~~~~~~~

``loop`` and ``loopi`` at PC *p* with count *c* and end offset *e* define a body from ``p+1`` to ``p+e``. The count of ``loop`` is the unsigned value of ``ra``. An end offset of zero is ``ILLEGAL``.

* With *c* = 0 the body is skipped and execution continues at ``p+e+1``.
* Otherwise the loop is pushed with start ``p+1``, end ``p+e`` and count *c*, and execution continues at ``p+1``.
* A set-up while two loops are active raises ``LOOP``. So does a set-up inside a loop whose new end is not before the active loop's end.
* When a bundle at the innermost loop's end completes and the count is above one, the count is decremented and execution continues at the start. With a count of one the loop is popped and execution continues at the next bundle.
* A branch, jump or loop set-up in the bundle at an active innermost loop's end raises ``ILLEGAL``. A branch elsewhere may leave the body. The loop stays active until ``lbrk`` pops it or the end is reached again.
* The ``LOOP`` checks apply to a set-up with a count of zero as well.
* The end compare uses the innermost loop as it stands when the bundle issues. An ``lbrk`` in the bundle at that loop's end pops it, and execution continues at the next bundle. A ``halt`` at a loop end still takes the loop back, so the core halts with PC at the loop start while the count allows.

Slot 1: load-store
------------------

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Fields
     - Operation
   * - 0x01 to 0x05
     - ``lb``, ``lbu``, ``lh``, ``lhu``, ``lw`` ``rd, imm(ra)``
     - ``rd``, ``ra``, ``imm`` in 15:0
     - load of 8, 16 or 32 bits at ``ra + imm``; ``lb`` and ``lh`` sign-extend
   * - 0x06 to 0x08
     - ``sb``, ``sh``, ``sw`` ``rs, imm(ra)``
     - ``rs`` in 25:21, ``ra``, ``imm`` in 15:0
     - store of the low 8, 16 or 32 bits of ``rs``
   * - 0x09
     - ``vld vd, imm(ra), mk``
     - ``vd``, ``ra``, ``mk`` in 15:13, ``imm`` in 12:0
     - active bytes *j* of ``vd`` are loaded from ``ra + imm + j``
   * - 0x0A
     - ``vst vs, imm(ra), mk``
     - ``vs`` in 25:21, as ``vld``
     - active bytes *j* of ``vs`` are stored to ``ra + imm + j``
   * - 0x0B
     - ``vldg vd, ra, vb, mk``
     - ``vd``, ``ra``, ``vb``, ``mk`` in 10:8
     - gather: active lane *i* of ``vd`` is loaded from ``ra + vb.lane[i]``
   * - 0x0C
     - ``vsts vs, ra, vb, mk``
     - ``vs`` in 25:21, as ``vldg``
     - scatter: active lane *i* of ``vs`` is stored to ``ra + vb.lane[i]``
   * - 0x0D
     - ``vxtr vd, vb, pos, w, mk``
     - ``vd`` in 25:21, ``vb`` in 20:16, ``mk`` in 15:13, ``w`` in 12:7, ``pos`` in 6:0
     - field extract: active lane *i* of ``vd`` = the ``w``-bit field at bit ``pos`` from byte ``vb.lane[i]``, zero-extended
   * - 0x0E
     - ``vins vs, vb, pos, w, mk``
     - ``vs`` in 25:21, as ``vxtr``
     - field insert: the low ``w`` bits of active lane *i* of ``vs`` are written to that field

Addresses are 32-bit sums. Scalar accesses are unmasked. ``vld`` and ``vst`` take bytes at any alignment, and byte *j* is active when bit *j* of ``mk`` and lane ``j/4`` of ``EXEC`` are set. A gather or scatter lane is active when bit ``4i`` of ``mk`` and lane *i* of ``EXEC`` are set, and accesses one 32-bit word. When several active scatter lanes write the same word, the highest lane wins. Opcodes 0x10 to 0x15 are the packet queue instructions described below, and 0x16 and 0x17 are reserved. Opcodes 0x18 to 0x1C are the DMA commands described below, and 0x1D to 0x1F are reserved and raise ``ILLEGAL``.

Field extract and insert
~~~~~~~~~~~~~~~~~~~~~~~~

Fields are numbered in network order. Bit 0 of a byte is its most significant bit, and a field continues from bit 7 of one byte into bit 0 of the next, so header fields extract with the offsets that the standards draw. For lane *i*, the field starts at bit ``pos[2:0]`` of the byte at ``A = vb.lane[i] + pos[6:3]`` and is ``w`` bits long, with ``w`` from 1 to 32. It covers the ``ceil((pos[2:0] + w) / 8)`` bytes from ``A``, at most five, which always lie in two consecutive words. The first bit of the field is the most significant bit of the value. ``vxtr`` writes the value to lane *i* of ``vd`` zero-extended to 32 bits. ``vins`` writes the low ``w`` bits of lane *i* of ``vs`` into the field and leaves every other bit of the touched bytes unchanged.

For example, with ``vb.lane[i]`` at the start of an IPv4 header, ``vxtr vd, vb, 4, 4, mk`` extracts the IHL, ``vxtr vd, vb, 64, 8, mk`` the TTL, and with ``vb.lane[i]`` at an 802.1Q tag's TCI, ``vxtr vd, vb, 4, 12, mk`` extracts the VLAN ID.

A lane is active when bit ``4i`` of ``mk`` and lane *i* of ``EXEC`` are set. Inactive lanes of ``vd`` keep their value, and an inactive lane of ``vins`` writes nothing. When fields of several active lanes of one ``vins`` overlap, the highest lane wins every bit it writes. An insert reads and writes its words as one operation, so a younger access to the same words, including a second insert into the same byte, sees the inserted bits.

A ``w`` of 0 or above 32 raises ``ILLEGAL``. An active lane whose touched bytes reach ``DMEM_BYTES`` or beyond raises ``RANGE``. There is no alignment fault. Bytes of the ingress ring that are not yet written make an extract or insert wait, as loads do.

Faults of slot 1 are ``MISALIGNED`` for a halfword at an odd address, a word or an active gather or scatter lane at an address that is not a multiple of 4, and ``RANGE`` for any active byte at or beyond ``DMEM_BYTES``. Masked-off bytes and lanes are not checked. A vector access with no active byte performs no access.

Packet queue instructions
~~~~~~~~~~~~~~~~~~~~~~~~~

Slot-1 opcodes 0x10 to 0x17 move descriptors between vector registers and the packet port, one frame per lane, so that one bundle takes or sends up to 16 frames. A lane is active when lane *i* of ``EXEC`` and bit ``4i`` of ``mk`` are set. The word formats and what the port does with them are in the interface specification, section Packet port. The queue instructions raise no fault of their own, and a bundle that faults in any slot sends nothing to the port.

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Fields
     - Operation
   * - 0x10
     - ``rxpop vd, mk``
     - ``vd``, ``mk`` in 10:8
     - active lanes of ``vd`` get the rx words of the next visible frames, lowest lane first, and zero when no frame is left
   * - 0x11
     - ``rxstat vd, va, mk``
     - ``vd``, ``va``, ``mk`` in 10:8
     - active lane *i* of ``vd`` gets the status word of the frame named by the rx word in ``va.lane[i]``
   * - 0x12
     - ``rxmeta vd, va, h, mk``
     - ``vd``, ``va``, ``mk`` in 10:8, ``h`` in 0
     - active lane *i* of ``vd`` gets metadata bits 31:0 (``h`` = 0) or 63:32 (``h`` = 1) of the frame named by ``va.lane[i]``
   * - 0x13
     - ``txseg va, mk``
     - ``va``, ``mk`` in 10:8
     - stages ``va.lane[i]`` as the second segment of lane *i*
   * - 0x14
     - ``txmeta va, vb, mk``
     - ``va``, ``vb``, ``mk`` in 10:8
     - stages ``{vb.lane[i], va.lane[i]}`` as the egress metadata of lane *i*
   * - 0x15
     - ``txpush va, vb, mk``
     - ``va``, ``vb``, ``mk`` in 10:8
     - queues one tx descriptor per active lane from words A (``va``) and B (``vb``), lowest lane first
   * - 0x16, 0x17
     - none
     - none
     - reserved, ``ILLEGAL``

``rxpop``, ``rxstat`` and ``rxmeta`` write ``vd`` through the scoreboard like a load. A ``txpush`` takes its age at issue like an engine command: egress reads its bytes only after every older store has entered the memory window, and a release that it carries waits for every older load-store and CRC access. A ``txpush`` waits while the tx queue lacks room for its active lanes, and the queue instructions behind it wait too. Loads, stores, extracts and inserts younger than a waiting ``txpush`` go ahead of it.

The queue instructions reach the port in program order, one per cycle. An ``rxpop``, ``rxstat`` or ``rxmeta`` writes ``vd`` five cycles after it issues, and the next of these three is sent to the port only after that write, so they run at one every three cycles. The pipeline specification gives the stalls.

DMA commands
~~~~~~~~~~~~

The DMA moves data between data memory and host memory over the AXI4 memory master. A command names one of eight tags (``t0`` to ``t7``) in bits 2:0. Each tag has a scoreboard bit, which the command sets when it issues and clears when it completes. A command whose tag is pending waits in ID, as a bundle waits for a pending destination register, and ``dmwait`` waits for the tag as for a source.

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Fields
     - Operation
   * - 0x18
     - ``dmrd tag, ra, rb, rc``
     - ``ra`` 20:16, ``rb`` 15:11, ``rc`` 10:6, tag 2:0
     - block read: ``rc`` bytes from host address ``H`` to data memory from ``rb``
   * - 0x19
     - ``dmwr tag, ra, rb, rc``
     - as ``dmrd``
     - block write: ``rc`` bytes from data memory at ``rb`` to host address ``H``
   * - 0x1A
     - ``dmtrd tag, ra, va, vb, mk``
     - ``ra`` 20:16, ``va`` 15:11, ``vb`` 10:6, ``mk`` 5:3, tag 2:0
     - table read: for every active lane *i*, the 64 bytes at host address ``H + va.lane[i]`` go to data memory from ``vb.lane[i]``
   * - 0x1B
     - ``dmtwr tag, ra, va, vb, mk``
     - as ``dmtrd``
     - table write: for every active lane *i*, the 64 bytes of data memory from ``vb.lane[i]`` go to host address ``H + va.lane[i]``
   * - 0x1C
     - ``dmwait rd, tag``
     - ``rd`` 25:21, tag 2:0
     - waits until the tag has completed, then ``rd`` = the tag's status

The host address ``H`` is the 64-bit value ``{r(ra+1), ra}``: ``ra`` holds bits 31:0 and the next register bits 63:32. The lane offsets ``va.lane[i]`` are unsigned. Both sides may start at any byte, and a block length is 0 to 65,535 bytes. A block of length zero and a table command with no active lane complete without a transfer. A lane is active when bit ``4i`` of ``mk`` and lane *i* of ``EXEC`` are set. When the destinations of two active lanes overlap, each shared byte receives the data of one of the two lanes.

The status that ``dmwait`` returns is 0 when every response of the command was OKAY. Bit 0 is set when some response was SLVERR and bit 1 when some response was DECERR. An error response does not stop the command. The rest of its transfers are performed, its tag completes, and interrupt cause 4 (DMA error) is raised, but the core does not fault. A read beat that gets an error response writes nothing to data memory, so those destination bytes keep their old value. Writes that get an error response leave the host bytes of their burst undefined.

A DMA command takes its age when it issues. It reads and writes data memory only after every older load-store access has entered the memory window, so a block write sends bytes that older stores wrote, and an older load of a destination returns the old value. Until its tag completes, a load or CRC read of a destination byte returns either the old or the new value, and a store to a destination byte may be overwritten by the command. A younger store that overlaps the part of a write command's source that the DMA has not read yet waits until it has been read. Two DMA commands are not ordered with each other in either memory, and a program that needs an order waits on the first command's tag. A DMA read or write of ingress ring bytes that are not yet written waits until ingress has written them, as loads and CRC reads do, so a block write of a frame can be issued at its first beat (Interface, Packet port).

Faults, in this order: ``COMMAND`` for ``ra`` = ``r31``, a block length above 65,535, or a host range that passes the top of the 64-bit address space (a block ``H + rc`` above 2\ :sup:`64`, or an active lane's ``H + va.lane[i] + 64`` above it); ``RANGE`` when a block's ``rb + rc`` or an active lane's ``vb.lane[i] + 64`` exceeds ``DMEM_BYTES``. Inactive lanes are not checked.

``dmwait`` writes ``rd`` through the scoreboard. A tag that no command has used since the last reset has status 0, so a ``dmwait`` on it returns 0 at once.

Slot 2: vector ALU and permute
------------------------------

Slot-2 syllables have ``vd`` in 25:21, ``va`` in 20:16, ``vb`` in 15:11, ``mk`` in 10:8, ``sz`` in 7:6 and ``fn`` in 5:0, except where the table says otherwise.

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Operation on every active element *e*
   * - 0x01
     - ``vadd.sz vd, va, vb, mk`` and the other functions
     - ``vd.e = va.e fn vb.e``
   * - 0x02
     - ``vaddi.sz vd, va, imm, mk`` and the other functions
     - as 0x01 with every element of ``vb`` replaced by the 5-bit ``imm`` in 15:11, zero-extended
   * - 0x03
     - ``vcmp.fn.sz md, va, vb, mk``
     - every bit of element *e* of ``md`` (23:21) is ``va.e fn vb.e``
   * - 0x04
     - ``vsel vd, va, vb, mk``
     - for every byte *j* of a lane set in ``EXEC``: ``vd.j = mk[j] ? va.j : vb.j``
   * - 0x05
     - ``vbcst.sz vd, ra, mk``
     - ``vd.e`` = low bits of scalar ``ra`` (20:16)
   * - 0x06
     - ``vshuf.sz vd, va, vb, mk``
     - ``vd.e = va.(vb.e mod N)``, where N = 64 / s
   * - 0x07
     - ``vcomp.sz vd, va, mk``
     - see below
   * - 0x08
     - ``vfsh vd, va, vb, rc, mk``
     - byte funnel shift by ``rc[5:0]``, with the scalar index ``rc`` in 4:0
   * - 0x09
     - ``vfshi vd, va, vb, n, mk``
     - byte funnel shift by ``n`` in 5:0
   * - 0x0A
     - ``viota.sz vd, mk``
     - ``vd.e = e``
   * - 0x0B
     - ``vext rd, va, lane``
     - scalar ``rd = va.lane[lane]``, lane in 3:0, unmasked
   * - 0x0C
     - ``mand``, ``mor``, ``mxor``, ``mandn``, ``mnot`` ``md, ma, mb``
     - ``md`` in 23:21, ``ma`` in 18:16, ``mb`` in 13:11; for every bit of a lane set in ``EXEC``: ``md = ma fn mb``
   * - 0x0D
     - ``msetl md, ra``
     - for every lane *i* set in ``EXEC``: bits ``4i`` to ``4i+3`` of ``md`` = ``ra[i]``
   * - 0x0E
     - ``mgetl rd, ma``
     - scalar ``rd[i] = ma[4i]`` for *i* < 16, upper bits zero, unmasked

Vector functions are 0 ``add``, 1 ``sub``, 2 ``and``, 3 ``or``, 4 ``xor``, 5 ``andn`` (``va & ~vb``), 6 ``sll``, 7 ``srl``, 8 ``sra``, 9 ``min``, 10 ``max``, 11 ``minu``, 12 ``maxu``. Shifts take the shift amount modulo the element width. Compare functions are 0 ``eq``, 1 ``ne``, 2 ``lt``, 3 ``le``, 4 ``ltu``, 5 ``leu``. Mask functions are 0 ``and``, 1 ``or``, 2 ``xor``, 3 ``andn`` (``ma & ~mb``), 4 ``not`` (of ``ma``).

The byte funnel shift takes the 128-byte value whose bytes 0 to 63 are ``va`` and 64 to 127 are ``vb``, and writes each active byte *j* of ``vd`` with its byte ``j + n``. With ``va`` holding the block at address A and ``vb`` the block at A + 64, ``vfsh`` yields the 64 bytes from A + n, which realigns a packet that starts at any byte.

``vcomp`` collects, in ascending order, the elements of ``va`` whose bit ``e*s`` of ``mk`` is set and whose lane is set in ``EXEC``. Element *i* of ``vd`` receives the *i*-th collected element, or zero past the last one, and only elements whose lane is set in ``EXEC`` are written. ``mk`` selects sources here and does not mask the destination.

Slot 3: CRC and checksum
------------------------

.. list-table::
   :header-rows: 1

   * - op
     - Assembler
     - Fields
     - Operation
   * - 0x01
     - ``ccrc rd, ra, rb, ctx``, ``csum rd, ra, rb, rc``, ``ccrcsum rd, ra, rb, rc, ctx``, with ``.z`` for the zero option
     - ``rd``, ``ra`` (start), ``rb`` (length), ``rc`` in 10:6 (seed), ``ctx`` in 5:4, ``mode`` in 3:2, zero option in 1
     - CRC, checksum or both over ``ra`` to ``ra + rb - 1``
   * - 0x02
     - ``cctx ctx, field, ra, rb``
     - field in 24:21, ``ra``, ``rb``, ``ctx`` in 5:4
     - context field = ``{rb, ra}``
   * - 0x03
     - ``vcupd vd, va, mk``
     - ``vd``, ``va``, ``mk`` in 10:8
     - incremental checksum update of 16 lanes
   * - 0x04
     - ``vguard vd, ra, rb, rc, ctx, n``
     - ``vd``, ``ra`` (address of block 0), ``rb`` (block size), ``rc`` in 10:6 (distance between block starts), ``ctx`` in 5:4, ``n`` in 3:0 (block count)
     - CRC of each of ``n`` blocks into the elements of ``vd``

The command ``mode`` is 1 for the CRC, 2 for the checksum and 3 for both. Mode 0 is ``ILLEGAL``. A CRC of width up to 32 is written to ``rd`` zero-extended, and a wider one to ``rd`` (bits 31:0) and ``rd+1`` (bits 63:32). The checksum alone goes to ``rd``. With both, the CRC goes to ``rd`` and the checksum to ``rd+1``, and the context must be 32 bits wide or less. The results are written when the command completes, and a later reader waits for them through the scoreboard.

The checksum treats the region as big-endian 16-bit words counted from its start, pads an odd length with a zero byte, and adds the words and the two halves of the seed ``rc`` with end-around carry. The result is the complement of that sum, zero-extended. With the zero option a result of 0x0000 is returned as 0xFFFF, as UDP requires. Use ``r0`` as the seed for no seed.

The CRC follows the usual parametrized model with the same reflection on input and output. A context holds these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Name
     - Contents
   * - 0
     - ``CONFIG``
     - bits 6:0 width *n* (1 to 64), bit 8 reflect
   * - 1
     - ``POLY``
     - the polynomial without its ``x^n`` term, in normal (not reversed) form
   * - 2
     - ``INIT``
     - initial register value
   * - 3
     - ``XOROUT``
     - value XORed onto the final register
   * - 4 to 15
     - ``K0`` to ``K11``
     - fold and reduction constants, defined in the CRC unit specification

The assembler's library computes all sixteen fields from the polynomial, width, reflection, initial value and final XOR.

``vcupd`` updates, for every active lane *i* (lane set in ``EXEC`` and bit ``4i`` of ``mk`` set), the checksum ``HC = vd.lane[i][15:0]`` after a 16-bit field changed from ``m = va.lane[i][15:0]`` to ``m' = va.lane[i][31:16]``: ``HC' = ~(~HC + ~m + m')`` with one's complement addition (RFC 1624, section 3, equation 3). Bits 31:16 of the lane are kept. A 32-bit field is updated with two ``vcupd``.

``vguard`` computes the guards of NVMe protection information for up to eight logical blocks with one command. Block *k*, for *k* from 0 to ``n-1``, covers the ``rb`` bytes from address ``ra + k*rc``. The CRC of each block is computed with context ``ctx`` over that block alone, with the context's initial value, final XOR and reflection, and equals what a ``ccrc`` over the block would return. With the separate metadata layout ``rc`` equals the block size, and with the extended layout it is the block size plus 16.

The results are placed in the eight 8-byte elements of ``vd``, element *k* in bytes ``8k`` to ``8k+7``. For a context of width ``w``, let ``B`` be ``w/8`` rounded up. The CRC of block *k*, zero-extended to ``8*B`` bits, is placed big-endian in bytes ``8k`` to ``8k+B-1``, so that its most significant byte is byte ``8k``. Bytes ``8k+B`` to ``8k+7`` and the elements from ``n`` up are zero. A ``vst`` of the register therefore stores each guard in the byte order of the protection information tuple.

.. list-table::
   :header-rows: 1

   * - CRC of block 0
     - Bytes 0 to 7 of ``vd``
   * - CRC-64/NVME, 0x1122334455667788
     - 11 22 33 44 55 66 77 88
   * - CRC-32C, 0xE3069283
     - E3 06 92 83 00 00 00 00
   * - CRC-16/T10-DIF, 0xD0DB
     - D0 DB 00 00 00 00 00 00

All 64 bytes of ``vd`` are written, once, after the last block. Neither ``EXEC`` nor a mask applies. A later reader or writer of ``vd`` waits for the write through the scoreboard. The blocks are read in program order like the source of ``ccrc``, so a younger store anywhere from the first unread byte up to ``ra + (n-1)*rc + rb``, the gaps between blocks included, waits until the command has read it.

Slot-3 faults: ``COMMAND`` for a length above 65,535, for a CRC with a context width of 0 or above 64, for both results with a context wider than 32 bits, or for a second result register beyond ``r31``; ``RANGE`` when ``ra + rb`` exceeds ``DMEM_BYTES``. ``vguard`` raises ``COMMAND`` when ``n`` is 0 or above 8, ``rb`` is 0 or above 65,535, ``rc`` is below ``rb``, or the context width is 0 or above 64, and otherwise ``RANGE`` when ``ra + (n-1)*rc + rb`` exceeds ``DMEM_BYTES``. That end is formed on 36 bits, so it never wraps, and a last block that ends exactly at ``DMEM_BYTES`` is in range. A ``vguard`` writes only a vector register, so its ``vd`` takes part in a ``CONFLICT`` with the vector destination of slot 1 or slot 2 only. A ``cctx`` waits until no earlier command that uses the context is in flight, and a ``vguard`` uses its context until its write of ``vd``.

Bundle rules and faults
-----------------------

Two syllables of one bundle that write the same register (other than ``r0`` and ``m0``) raise ``CONFLICT``. This counts both results of a CRC command. A bundle issues only when none of its source or destination registers is waiting for an earlier result, so programs need no knowledge of latencies.

A fault leaves the whole bundle uncommitted: no register, memory, loop, mask, doorbell or engine state changes. The core records the PC, the cause and the slot, and halts with PC at the faulting bundle. When several syllables fault, the lowest slot is recorded. Within one slot ``ILLEGAL`` comes first, then ``CONFLICT``, then the slot's own checks in this order: ``LOOP`` in slot 0, ``MISALIGNED`` before ``RANGE`` in slot 1 (``COMMAND`` before ``RANGE`` for a DMA command), and ``COMMAND`` before ``RANGE`` in slot 3. A ``CONFLICT`` belongs to the lower of the two slots that write the register. An illegal syllable writes no register, so it never takes part in a ``CONFLICT``.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Raised by
   * - 1
     - ``ILLEGAL``
     - unknown opcode, function or size, reserved opcode, end offset zero, control transfer at a loop end
   * - 2
     - ``CONFLICT``
     - two writes to one register in a bundle
   * - 3
     - ``RANGE``
     - data memory access outside ``DMEM_BYTES``
   * - 4
     - ``MISALIGNED``
     - scalar or lane access off its natural alignment
   * - 5
     - ``LOOP``
     - third nested loop, or an inner loop that does not end before its outer loop
   * - 6
     - ``STACK``
     - a divergent branch with the stack full, ``dpop`` of an empty stack
   * - 7
     - ``COMMAND``
     - bad CRC, checksum, guard or DMA command

Doorbells
---------

``dbset`` takes effect only after every store of earlier bundles has been performed in data memory (a store in the same bundle is not waited for), and at that moment the host port discards its read buffer. A host that reads after the doorbell therefore sees the stored data.

Divergence
----------

A divergent branch splits the active lanes into those that take it and those that do not, runs the two groups one after the other, and joins them again at its reconvergence PC, which the assembler places at the branch's immediate post-dominator. The branch at PC *p* has the target ``T = p + target offset`` (11-bit two's complement), the fall-through ``F = p + 1`` and the join ``J = p + join offset`` (10-bit two's complement), all modulo 4,096. The hint bit only affects timing, as for the other branches.

The divergence stack holds up to eight entries. An entry holds the reconvergence PC, the mask to restore there, and, when the branch left a second path to run, that path's start PC and mask. The stack is empty after either reset.

Let *A* be ``EXEC``, *Tk* the lanes of *A* that take the branch and *Nt* the rest of *A*. The branch takes the first of these rules that applies:

* When *A* is zero, neither path has an active lane and execution continues at ``J``.
* When *Nt* is zero, execution continues at ``T`` and the stack is unchanged. When *Tk* is zero, execution continues at ``F`` and the stack is unchanged. The same holds when ``T`` equals ``F``, which then takes every lane.
* When ``T`` or ``F`` equals ``J`` and ``J`` equals the reconvergence PC of the top entry, nothing is pushed. The lanes that go to ``J`` are parked by ORing them into the top entry's restore mask, ``EXEC`` becomes the other lanes and execution continues at the other target.
* When ``T`` or ``F`` equals ``J`` otherwise, an entry is pushed with reconvergence PC ``J``, restore mask *A* and no second path. ``EXEC`` becomes the lanes of the other target and execution continues there.
* Otherwise an entry is pushed with reconvergence PC ``J``, restore mask *A* and second path (``F``, *Nt*). ``EXEC`` becomes *Tk* and execution continues at ``T``.

Whenever execution arrives at the reconvergence PC of the top entry, by any sequential step, branch, jump, loop return or path switch, the bundle there does not issue yet. If the top entry has a second path, ``EXEC`` becomes that path's mask, the path is removed from the entry and execution continues at its start PC. Otherwise the entry is popped and ``EXEC`` becomes its restore mask, and the new top entry is checked against the same PC in the same way. The bundle at ``J`` issues once no top entry has ``J`` as its reconvergence PC.

``dpop`` pops the top entry, sets ``EXEC`` to its restore mask and drops its second path, and execution continues at the next bundle. A divergent branch that needs a ninth entry and a ``dpop`` of an empty stack raise ``STACK``. A faulting bundle leaves the stack unchanged. A divergent branch in the bundle at an active loop's end raises ``ILLEGAL``, as other control transfers there do. A write of ``EXEC`` by ``exset`` or ``exsetr`` inside a divergent region is allowed, and the pop still restores the mask that was pushed.

For the hint, a divergent branch counts as taken when execution continues at ``T`` and as not taken when it continues at ``F``. A branch that splits the lanes therefore counts as taken, except when ``T`` is the join, where the lanes of ``F`` run first. A branch with no active lane continues at ``J`` and counts as mispredicted whatever its hint.

The steps taken at a reconvergence PC (a switch to the second path or a pop) belong to no bundle. A bundle whose execution arrives at a reconvergence PC reports that PC as its next PC in the trace, and the steps are taken one at a time before the bundle there issues. A ``halt`` or a single step therefore leaves the core halted with the PC at the reconvergence PC and with ``EXEC`` and the stack as they were before the steps, and the steps are taken when execution resumes. A breakpoint is checked only on the bundle that issues once no step is left, so a breakpoint at a reconvergence PC is taken after the pops that precede the bundle there, and not while a switch sends execution to a second path. A halt requested by the host takes effect between two steps as it does between two bundles, and each step is taken whole or not at all. The first bundle that issues after a start or a step is the one exempt from the breakpoints, whatever steps precede it.

An entry runs its second path when its second-path bit is set, as the stack's debug register map gives it, and never creates a second path without an active lane. ``dpop`` is a slot-0 instruction like the others and may sit at a loop end.

A per-lane loop whose back edge is a divergent branch with the exit as its join uses one stack entry for all of its iterations, because every later iteration finds its join at the top entry and parks its leaving lanes there.
