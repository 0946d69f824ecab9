Assembler
=========

The assembler turns a text program into bundles for Bometa-DSP. You write one bundle per line, and the assembler places each syllable in its slot by its mnemonic, so the order of syllables on a line does not matter. The mnemonics, fields and encodings are those of the instruction set specification.

Running it
----------

From the command line, the assembler writes one bundle per line as 32 hexadecimal digits, bundle 0 first:

.. code-block:: sh

   python3 dv/asm/bmt_asm.py prog.s -o prog.hex

Without ``-o`` the bundles go to standard output. On an error the assembler prints the file, line and reason (``prog.s:12: error: operand 3: 40000 is outside -32768 to 32767``), writes nothing and exits with status 1. It never emits an encoding that differs from what you wrote.

From Python, import ``dv/asm/bmt_asm.py`` as a module:

.. code-block:: python

   import bmt_asm
   bundles = bmt_asm.assemble(text)            # list of 128-bit integers
   bundles = bmt_asm.assemble_file("prog.s")
   print(bmt_asm.disassemble(bundles[3], pc=3))

Syllable *i* of a bundle occupies bits ``32*i+31`` to ``32*i`` of the integer. ``assemble`` and ``assemble_file`` raise ``bmt_asm.AsmError`` with ``filename``, ``line`` and ``reason`` attributes. ``disassemble`` returns the text of a bundle in the form the assembler reads and raises ``ValueError`` for an encoding that is not an instruction.

Lines and bundles
-----------------

A line holds one bundle. Syllables are separated by ``|``:

.. code-block:: none

   loop_top: lw r3, 4(r1) | vadd.8 v1, v2, v3, m1 | addi r1, r1, 4 | ccrc r4, r5, r6, ctx0

Every mnemonic belongs to exactly one slot. A slot that no syllable names holds a NOP, and a line with two syllables for the same slot is an error. The word ``nop`` alone is an empty bundle. A comment starts with ``;`` or ``#`` and runs to the end of the line. Mnemonics and register names are not case sensitive; labels and symbols are.

A label is a name followed by a colon at the start of a line. It names the PC of the bundle on that line, or of the next bundle when it stands alone. Names are made of letters, digits, ``_`` and ``.``, do not start with a digit and cannot be register names.

Operands
--------

.. list-table::
   :header-rows: 1

   * - Operand
     - Written as
   * - scalar register
     - ``r0`` to ``r31``
   * - vector register
     - ``v0`` to ``v31``
   * - mask register
     - ``m0`` to ``m7``
   * - CRC context
     - ``ctx0`` to ``ctx3``
   * - immediate
     - decimal or ``0x`` hexadecimal, with a leading ``-`` where the field is signed, or a symbol
   * - memory operand
     - ``offset(rN)``, where the offset can be left out for zero
   * - target
     - a label or a bundle number from 0 to 4095
   * - DMA tag
     - ``t0`` to ``t7``

Every immediate is checked against its field, including the field width of ``vxtr`` and ``vins``, so a width of 0 or above 32 can only be written with ``.raw``. Signed fields (``addi``, ``slti``, ``sltiu``, loads and stores) take -32,768 to 32,767, and the vector memory offset takes -4,096 to 4,095. Zero-extended fields (``andi``, ``ori``, ``xori``, ``lui``) take 0 to 65,535. A value outside the field is an error, never truncated.

For a branch, ``jmp`` or ``jal`` the assembler computes the 15-bit offset from the bundle that holds it to the target. The trailing mask operand of a vector syllable can be left out and then defaults to ``m0`` (all bytes).

Instruction forms
-----------------

The forms follow the assembler column of the instruction set specification. The table lists the suffixes and the operand order where the specification leaves a choice.

.. list-table::
   :header-rows: 1

   * - Form
     - Example
     - Notes
   * - scalar ALU
     - ``add r1, r2, r3``, ``addi r1, r2, -4``, ``slli r1, r2, 3``, ``lui r1, 0x1234``
     - functions ``add`` to ``maxu`` as register forms
   * - branch
     - ``beq.t r1, r2, top``, ``bne r1, r2, 12``, ``bany.t m1, done``
     - ``.t`` sets the hint bit (hinted taken); without it the branch is hinted not taken
   * - jump
     - ``jmp top``, ``jal r31, sub``, ``jr r31``
     -
   * - loop
     - ``loop r5, body_end``, ``loopi 100, body_end``
     - see below
   * - control and lanes
     - ``lbrk``, ``halt``, ``dbrd r1``, ``dbclr r1``, ``dbset r1``, ``exset m2``, ``exget r1``, ``exsetr r1``, ``dpop``
     -
   * - divergent branch
     - ``dbany m1, then``, ``dball.t m2, top``, ``dbany m1, then, join``
     - ``.t`` sets the hint bit; the join is computed unless you name it, see below
   * - scalar memory
     - ``lw r3, 4(r1)``, ``sb r2, -1(r1)``
     - the first register is the destination of a load and the data of a store
   * - vector memory
     - ``vld v1, 64(r2), m1``, ``vst v1, 0(r2)``
     -
   * - gather and scatter
     - ``vldg v1, r2, v3, m1``, ``vsts v1, r2, v3``
     -
   * - field extract and insert
     - ``vxtr v1, v2, 72, 8, m1``, ``vins v3, v2, 64, 32``
     - operands are the destination (or the data), the base vector, the bit position 0 to 127 and the width 1 to 32; the base vector goes in bits 20:16, because bits 15:0 hold the mask, width and position
   * - vector ALU
     - ``vadd.8 v1, v2, v3, m1``, ``vandn.32 v1, v2, v3``
     - size suffix ``.8``, ``.16`` or ``.32`` is required
   * - vector ALU immediate
     - ``vaddi.32 v1, v2, 5``, ``vsrli.16 v1, v2, 3, m2``
     - the function name followed by ``i``, immediate 0 to 31
   * - vector compare
     - ``vcmp.eq.16 m1, v2, v3, m0``
     - ``vcmp.fn.sz`` with ``fn`` one of ``eq``, ``ne``, ``lt``, ``le``, ``ltu``, ``leu``
   * - permute
     - ``vsel v1, v2, v3, m1``, ``vbcst.32 v1, r2``, ``vshuf.8 v1, v2, v3``, ``vcomp.16 v1, v2, m3``, ``viota.8 v1``
     - ``vsel`` takes no size
   * - funnel shift
     - ``vfsh v1, v2, v3, r4, m1``, ``vfshi v1, v2, v3, 14``
     - shift 0 to 63
   * - lane moves
     - ``vext r1, v2, 15``, ``msetl m1, r2``, ``mgetl r1, m2``
     - lane 0 to 15
   * - mask logic
     - ``mand m1, m2, m3``, ``mandn m1, m2, m3``, ``mnot m1, m2``
     - also ``mor`` and ``mxor``
   * - CRC and checksum
     - ``ccrc r4, r1, r2, ctx1``, ``csum r4, r1, r2, r3``, ``csum.z r4, r1, r2, r3``, ``ccrcsum r4, r1, r2, r3, ctx0``
     - operands are destination, start, length, seed and context; ``.z`` sets the zero option, which affects only the checksum
   * - context and update
     - ``cctx ctx0, 5, r1, r2``, ``vcupd v1, v2, m1``
     - ``cctx`` loads field 0 to 15 with ``{r2, r1}``
   * - guards
     - ``vguard v3, r1, r2, r3, ctx2, 8``
     - operands are destination, address of block 0, block size, distance between block starts, context and block count

The block count of ``vguard`` takes 0 to 15, because every value of the field encodes. A count of 0 or above 8 assembles and raises ``COMMAND`` when the bundle executes. The example above assembles to 0x106110E8.

Hardware loops
--------------

``loop ra, end`` and ``loopi count, end`` name the last bundle of the body, usually with a label. The assembler encodes ``end`` minus the PC of the set-up as the end offset and reports an error when it is zero, negative or above 4,095. The ``loopi`` count takes 0 to 16,383.

.. code-block:: none

           loopi 16, sum_end
           lw r3, 0(r1)
   sum_end: add r2, r2, r3 | addi r1, r1, 4

Divergent branches
------------------

``dbany`` and ``dball`` take a mask register, a target and an optional join. The target must lie within -1,024 to 1,023 bundles of the branch and the join within -512 to 511, counted modulo 4,096. When you leave the join out, the assembler places it at the branch's immediate post-dominator, the first bundle that every path from the branch passes through on its way to the end of the program.

The assembler finds it on the control-flow graph of the assembled bundles, after every pseudo-instruction has been expanded. Each bundle is a node, and its edges follow its slot-0 syllable:

.. list-table::
   :header-rows: 1

   * - Syllable
     - Successors
   * - conditional, mask and divergent branches
     - the target and the next bundle
   * - ``jmp``
     - the target
   * - ``jal``
     - the next bundle, because the call is taken to return there
   * - ``jr``, ``halt``
     - the end of the program
   * - ``loop``
     - the next bundle and the bundle after the loop end
   * - ``loopi``
     - the bundle after the loop end for a count of zero, otherwise the next bundle
   * - any other bundle
     - the next bundle

The last bundle of every loop body also leads back to the body start, and a bundle that leads past the last bundle of the program, or to a target beyond it, leads to the end of the program. A path that can never reach the end (``spin: jmp spin``) does not constrain the join.

The assembler reports an error when no bundle of the program post-dominates the branch, that is, when its paths meet only at the end of the program, and when no path from the branch reaches the end at all. A ``halt`` ends a path, so a branch whose paths only meet after a ``halt`` that merely pauses the program needs its join named. Name the join also when you want another reconvergence point than the post-dominator. The assembler then encodes the join you wrote without checking it.

.. code-block:: none

           dbany m1, then          ; join computed: done
           vaddi.32 v1, v1, 1
           jmp done
   then:   vaddi.32 v1, v1, 2
   done:   vst v1, 0(r2)

Pseudo-instructions
-------------------

.. list-table::
   :header-rows: 1

   * - Pseudo-instruction
     - Expansion
   * - ``li rd, value``
     - ``addi rd, r0, value`` when the value is a sign-extended 16-bit number, ``ori rd, r0, value`` when it fits 16 bits unsigned, otherwise ``lui`` followed by ``ori`` in the next bundle (``ori`` is left out when the low half is zero)
   * - ``mov rd, ra``
     - ``or rd, ra, r0``
   * - ``crcctx ctxN, width, poly, init, xorout, reflect, rlo, rhi``
     - for each of the 16 context fields, ``li rlo`` with the low half, ``li rhi`` with the high half and ``cctx ctxN, field, rlo, rhi``, each in a bundle of its own

``li`` takes any value from -2,147,483,648 to 4,294,967,295. An expansion of one syllable can share its line with syllables of other slots. An expansion of several bundles must stand alone on its line, and a label on that line names its first bundle.

``crcctx`` takes the CRC width (1 to 64), the polynomial in normal form without its top term, the initial value, the final XOR and the reflect flag (0 or 1), and computes the fields with the CRC context library (``dv/asm/bmt_crcctx.py``). The two scratch registers must differ and cannot be ``r0``, and they are left holding the last field. For example, CRC-32 as used by Ethernet is loaded into context 0 with:

.. code-block:: none

   crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21

Directives
----------

.. list-table::
   :header-rows: 1

   * - Directive
     - Effect
   * - ``.equ NAME, value``
     - defines a symbol for immediates and targets
   * - ``.org pc``
     - pads with empty bundles up to bundle ``pc``; it cannot move backwards
   * - ``.raw s0, s1, s2, s3``
     - emits one bundle with the four syllable values given, slot 0 first, without checking them

A symbol must be defined by ``.equ`` before a line that uses it. Labels can be used before they are defined. ``.raw`` is meant for tests of unknown opcodes and illegal fields, which the instruction forms cannot express.

Running a program on the model
------------------------------

The reference model's runner executes an assembled program and prints one line per bundle with its PC, the next PC and every register write. Build it with ``make model-run`` and run it on the hex file:

.. code-block:: sh

   build/model/bmt_run prog.hex --dmem data.hex --dump 0x400:64

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--dmem FILE``
     - data memory image of hexadecimal bytes separated by white space, where ``@addr`` sets the address of the next byte
   * - ``--dmem-bytes N``
     - data memory size, 262,144 unless given
   * - ``--max-steps N``
     - bundle limit, 1,000,000 unless given
   * - ``--pc N``
     - first PC
   * - ``--db-h2c BITS``
     - host-to-core doorbell bits set before the run
   * - ``--dump ADDR:LEN``
     - data memory bytes to print after the run
   * - ``--quiet``
     - prints only the final line

A trace line reads ``12 pc 004 next 003 r3=00000002``, where vector writes print 128 digits with byte 63 first. A bundle that changes ``EXEC`` or the depth of the divergence stack, including the path switches and pops taken before it issues, ends its line with both (``exec=00f0 depth=2``). The runner exits with status 0 after a ``halt``, 1 after a fault (``7 pc 010 fault RANGE slot 1``), 2 at the bundle limit and 3 when it cannot read its input.

Self-test
---------

``make test-model`` runs ``dv/asm/test_bmt_asm.py`` along with the model's self-tests. It checks encodings worked out by hand from the field tables of the instruction set specification, assembles random syllables of every mnemonic and compares them after a trip through the disassembler, and checks the error messages, the ``li`` and ``crcctx`` expansions and the command line. It checks the computed joins on nested if-else regions, loops with a divergent exit or back edge, branches whose one target is the join, hardware loops, calls and eight nested branches. It then runs a few assembled programs on the model's runner and checks that random syllables the assembler cannot express are exactly those the model rejects as ``ILLEGAL``.
