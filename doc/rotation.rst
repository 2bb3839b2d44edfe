Rotation engine interface specification
=======================================

The rotation engine ``sm_rot_top`` applies a Galois automorphism to a BFV
ciphertext and switches the result back to the original secret key. It shares
its ports, build parameters, reset behaviour, registers, command ring,
completion records, error handling and halting with the multiply engine, so
this page gives only what differs from ``doc/interface.rst``. Everything there
that this page does not contradict holds for ``sm_rot_top`` as well.

Automorphism
------------

For an odd Galois element g with ``1 <= g < 2N``, sigma_g maps a(X) to
a(X^g) mod X^N + 1. In coefficient form it is a signed permutation. Let
``h = g^-1 mod 2N``. Output coefficient r (0 to N-1) is taken from input
index ``e = r h mod 2N``:

- ``out[r] = a[e]`` when ``e < N``,
- ``out[r] = (p - a[e - N]) mod p`` when ``e >= N``, so a zero stays zero.

For example at N = 8 and g = 3 we have h = 11, and output coefficient 1 is
``-a[3]``, because 11 mod 16 is 11 and 11 - 8 = 3.

A command computes, for a ciphertext (c0, c1) over q,

  out = ( sigma_g(c0) + ks0 , ks1 ) mod q,  (ks0, ks1) = KeySwitch(sigma_g(c1)),

where KeySwitch is the hybrid key switching of the multiply engine with the
Galois key of g in place of the relinearization key. The Galois key of g
switches from sigma_g(s) to s.

Slots
-----

With a plaintext prime t = 1 mod 2N, a plaintext holds N slots in two rows of
N/2. Slot i of row 0 is the value of the plaintext polynomial at
``psi^(5^i mod 2N)`` mod t, and slot i of row 1 its value at
``psi^(-5^i mod 2N)``, where psi is a fixed primitive 2N-th root of unity mod
t. sigma_g with ``g = 5^s mod 2N`` therefore rotates both rows left by s:
after it, slot i of a row holds what slot ``(i + s) mod N/2`` of the same row
held. ``g = 2N - 1`` swaps the two rows.

The model takes ``psi = 3^((t - 1) / 2N) mod t``, since 3 is the smallest
primitive root of 65,537. At N = 8 this gives psi = 64, and the plaintext X
has the slots (64, 49153, 65473, 16384) in row 0 and (64513, 4, 1024, 65533)
in row 1. ROTATE by 1 (g = 5) turns X into X^5, whose row 0 is
(49153, 65473, 16384, 64).

Every odd g equals ``5^s`` or ``-5^s mod 2N`` for exactly one s below N/2. The
first rotates both rows left by s, and the second rotates them and then swaps
them. For example g = 3 at N = 8 is ``-5^3 mod 16``, a rotation by 3 with the
rows swapped.

Commands
--------

======== ====== ==================================================================
Opcode   Value  Galois element
======== ====== ==================================================================
ROTATE   3      ``g = 5^s mod 2N`` for the signed step s, with a negative s taken
                as ``N/2 + s`` (5 has order N/2 modulo 2N)
CONJ     4      ``g = 2N - 1``
GALOIS   5      g as given by the host
======== ====== ==================================================================

For example the step -1 is written as 0xFFFFFFFF. At N = 2^12 it gives
``g = 5^2047 mod 8192 = 3277``, which rotates left by 2047, that is right by
one, and its inverse is h = 5.

The multiply opcodes 1 and 2 are invalid on this engine, and 3 to 5 are
invalid on the multiply engine. An invalid opcode ends the command with
``BAD_PARAM``.

The descriptor is that of the multiply engine with one more field. ``ADDR_B``
is not used.

======= ============ =============================================================
Bytes   Field        Description
======= ============ =============================================================
0-3     ``OP``       ``[7:0]`` opcode (3, 4 or 5), ``[10:8]`` parameter set
4-7     ``TAG``      Host tag, copied to the record
8-15    ``ADDR_A``   Input ciphertext: c0 limbs, then c1 limbs
16-23   ``ADDR_B``   Ignored
24-31   ``ADDR_KEY`` Galois key of g
32-39   ``ADDR_OUT`` Result, two polynomials over q (``2 l`` limbs)
40-43   ``GALOIS``   ROTATE: the step s as a 32-bit two's complement number.
                     GALOIS: g as an unsigned 32-bit number. CONJ: ignored
44-63   reserved     Ignored
======= ============ =============================================================

The Galois key has the layout of the relinearization key. For digit d (0 to
dnum-1) and polynomial m (0 or 1) it holds the ``l + alpha`` limbs over q then
P, at limb index ``(2 d + m)(l + alpha) + i`` from ``ADDR_KEY``.

Validation
----------

The rotation engine ends a command with ``BAD_PARAM`` when any of these holds,
and then issues no memory traffic beyond the descriptor fetch and the record:

- the opcode is not 3, 4 or 5,
- ``VALID`` of the parameter set is clear,
- log2 N is outside 12 to ``LOGN_MAX``,
- l is outside 1 to ``L_MAX``, or dnum is outside 1 to l,
- the run of q or P entries passes entry 31,
- the directory (``4 + dnum`` words from ``CONSTS``) passes word 8191,
- ``ADDR_A``, ``ADDR_KEY`` or ``ADDR_OUT`` is not 4 KiB aligned,
- ROTATE: ``|s| >= N/2``,
- GALOIS: g is even, or ``g >= 2N`` (g = 0 is even).

The parameter set's t and k are not used and not checked, and neither is its
B run. The directory words that the rotation engine reads are the ``PCONV``
word and the ``MODUP`` word of each digit.

Workspace
---------

Regions follow each other from ``WS_BASE`` in this order, counted in limbs:

========= ========================= ============================================
Region    Limbs                     Content
========= ========================= ============================================
``AC1``   ``l``                     sigma_g(c1) in q
``AC0``   ``l``                     sigma_g(c0) in q
``EXT``   ``dnum (l + alpha)``      Extended digits of sigma_g(c1), q then P
``ACCP``  ``2 alpha``               P limbs of acc0 and acc1
``CONV``  ``2 l``                   conv0 and conv1 in q
========= ========================= ============================================

The workspace size is ``(4 l + dnum (l + alpha) + 2 alpha) LB`` bytes, with
``LB = 4 N``. At N = 2^12, l = 8 and dnum = 2 it holds 64 limbs, or 1 MiB.

The output may overlap ``ADDR_A`` in any way, including the in-place case.
Every limb of the input is read, and its automorphism stored in ``AC1`` or
``AC0``, before the first write to the output is issued.

Registers
---------

The register map is that of the multiply engine. ``ID`` reads ``0x53520100``
on the rotation engine. ``BUILD`` and every other register have the same
fields and behaviour.

Example: summing the slots
--------------------------

A common use of rotations is the sum of an encrypted vector. Let x0 encrypt N
slot values. For k = 0 to log2 N - 2 we rotate x_k by 2^k and add the result
to x_k, which gives x_(k+1). After step k, slot i of a row holds the sum of
the 2^(k+1) slots from slot i on in that row (indices mod N/2). After the last
step, a rotation by N/4, every slot of a row holds the sum of its row. A CONJ
of that ciphertext swaps the rows, and adding it back leaves the sum of all N
slots mod t in every slot.

At N = 2^12 this is eleven ROTATE commands (steps 1, 2, 4 up to 1,024), one
CONJ and twelve additions, and every command needs the Galois key of its own
g. Each command reads the sum that the addition before it wrote, so the host
submits it only after that addition. For example with row sums 40,000 and
30,000 at t = 65,537, every slot of the result holds 70,000 - 65,537 = 4,463.
