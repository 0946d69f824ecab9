CRC and checksum unit
=====================

The CRC and checksum unit executes the slot-3 instructions ``ccrc``, ``csum``, ``ccrcsum``, ``cctx`` and ``vcupd``. A CRC or checksum command reads its region of data memory as a stream of 64-byte blocks, one block per cycle, and computes a CRC of any width from 1 to 64 bits, the Internet checksum, or both in the same pass. Results return to the scalar registers through the scoreboard, so a program never needs to know the unit's latency.

The unit is ``bmt_ccu``. It is built from a command queue, a stream reader with a reorder buffer, a fold stage, a reduction pipeline, a checksum path beside the fold and the context registers.

CRC arithmetic
--------------

The unit computes every CRC in one internal domain, so that the same multipliers and constants serve every width and both bit orders.

Message polynomial
~~~~~~~~~~~~~~~~~~

Let *n* be the width from ``CONFIG`` and ``P(x) = x^n + POLY(x)``, where bit *i* of ``POLY`` is the coefficient of ``x^i``. The unit reduces by the degree-64 polynomial

``P'(x) = P(x) * x^(64-n)``

which is ``x^64`` plus ``POLY`` shifted left by ``64 - n`` bits. The message of *L* bytes becomes the polynomial ``M(x)`` of degree below ``8L`` in which byte 0 is most significant and, within a byte, bit 7 comes first. For a reflected context every byte is bit-reversed before it enters the fold, so bit 0 comes first.

The CRC of the parametrized model is the register value after the message, ``R = (INIT * x^(8L) + M * x^n) mod P``, reflected over *n* bits when the context is reflected, and XORed with ``XOROUT``. Scaled to the internal domain this is

``R * x^(64-n) = (INIT' * x^(8L) + M * x^64) mod P'``, with ``INIT' = INIT * x^(64-n)``.

The unit therefore XORs the 64-bit ``INIT'`` onto the first eight message bytes, where ``INIT' * x^(8L)`` lands. When the message is shorter than eight bytes, the part of ``INIT'`` that falls below the message, ``(INIT' * x^(8L)) mod x^64``, is XORed onto the remainder instead. A region of length zero returns ``INIT`` after reflection and final XOR.

Context fields
~~~~~~~~~~~~~~

All constants are remainders of degree below 64 and are held with the coefficient of ``x^i`` in bit *i*. The reflection of the context changes only ``K11``; the fold works in the normal bit order for every context.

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
     - 512 to 128 bits, lane 1 low, and 128 to 64 bits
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

Fields 1 to 3 are part of the architectural context and are written by ``cctx`` like the others, but the unit takes everything it needs from ``CONFIG`` and ``K0`` to ``K11``. The assembler's library (``bmt_crcctx``) computes all sixteen fields with carry-less polynomial arithmetic. Running the library as a script checks its folded arithmetic against a bitwise CRC and against the catalogue check values of CRC-32, CRC-32C, CRC-64/NVME, CRC-64/ECMA-182, CRC-64/WE and four narrower CRCs.

A context that was never loaded is all zeros after reset. Its width of zero is not a valid CRC, and a command that uses it returns an unspecified value without a fault.

Fold and reduction
~~~~~~~~~~~~~~~~~~

The 512-bit accumulator ``A`` is four 128-bit lanes, lane *j* holding the coefficients of ``x^(128j)`` to ``x^(128j+127)``. A lane with 64-bit halves ``H`` and ``L`` stands for ``H * x^64 + L``, so one fold step computes for every lane

``lane' = H * K0 + L * K1``

which is congruent to ``lane * x^512`` modulo ``P'``, and XORs the next block onto the result. A full block of 64 bytes is ``A' = fold(A) + B``. The first block of a command starts from a zero accumulator.

A command whose last block holds only *t* bytes (1 to 63) passes the accumulator and the block to the reduction pipeline unfolded. The pipeline shifts the accumulator and the *t* tail bytes together as one ``512 + 8t``-bit value, which is ``H' * x^512 + L'`` with ``H'`` the top ``8t`` bits of the accumulator, and applies one ordinary fold to ``H'``. Only the fixed distances ``x^576`` and ``x^512`` are needed for any tail length.

The pipeline then folds lanes 3, 2 and 1 onto lane 0 with ``K2`` to ``K7``, giving a 128-bit value ``Y``. It multiplies by ``x^64`` modulo ``P'`` in the form ``Z = Y_high * K7 + Y_low * x^64`` and reduces ``Z`` by Barrett: ``q = Z_high + (Z_high * K8) / x^64`` and ``R' = Z_low + (q * K9) mod x^64``. The reduction is exact because ``Z`` has degree below 128.

The last step adds the short-message part of ``INIT'`` and ``K11`` to ``R'``. A reflected context then bit-reverses all 64 bits, which places the reflected *n*-bit CRC in the low bits. A normal context shifts right by ``64 - n`` bits.
