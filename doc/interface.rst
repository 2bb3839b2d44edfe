Sulmona-FHE interface specification
===================================

Sulmona-FHE multiplies two BFV ciphertexts held in memory in RNS coefficient
form and writes back the relinearized product (``MUL_RELIN``) or the
three-polynomial tensor product scaled by t/q (``MUL``). Software places
commands in a ring in memory and the engine reports each result with a
completion record in a second ring.

Parameters
----------

=============== ======= =========================================================
Parameter       Default Meaning
=============== ======= =========================================================
``BUTTERFLIES`` 16      Radix-2 butterflies in the NTT (4, 8 or 16)
``LOGN_MAX``    14      Largest log2 N supported (12, 13 or 14)
``L_MAX``       8       Largest number of q primes (2 to 8)
``AXI_DATA_W``  256     AXI4 master data width (128 or 256)
``AXI_ADDR_W``  40      AXI4 master address width
``AXI_ID_W``    5       AXI4 master ID width (32 IDs per direction)
=============== ======= =========================================================

Derived sizes: ``K_MAX = L_MAX + 2`` B primes, 32 prime-table entries, eight
parameter sets, a constant RAM of 8,192 words of 32 bits, and a scratchpad of
16 slots of ``2^LOGN_MAX`` coefficients.

Ports
-----

The block has one clock and one synchronous active-low reset.

======================= ====== ============ ==================================================
Port                    Dir    Width        Description
======================= ====== ============ ==================================================
``clk``                 in     1            Clock for the datapath and both AXI interfaces
``rst_n``               in     1            Synchronous reset, active low
``irq``                 out    1            Interrupt, level, active high
``s_axil_awaddr``       in     16           AXI4-Lite write address (byte address)
``s_axil_awvalid``      in     1
``s_axil_awready``      out    1
``s_axil_wdata``        in     32
``s_axil_wstrb``        in     4            Ignored, every write is a full word
``s_axil_wvalid``       in     1
``s_axil_wready``       out    1
``s_axil_bresp``        out    2            OKAY or SLVERR
``s_axil_bvalid``       out    1
``s_axil_bready``       in     1
``s_axil_araddr``       in     16
``s_axil_arvalid``      in     1
``s_axil_arready``      out    1
``s_axil_rdata``        out    32
``s_axil_rresp``        out    2            OKAY or SLVERR
``s_axil_rvalid``       out    1
``s_axil_rready``       in     1
``m_axi_awid``          out    AXI_ID_W
``m_axi_awaddr``        out    AXI_ADDR_W
``m_axi_awlen``         out    8            Beats minus one, at most 15
``m_axi_awsize``        out    3            Always log2(AXI_DATA_W/8)
``m_axi_awburst``       out    2            Always INCR (1)
``m_axi_awvalid``       out    1
``m_axi_awready``       in     1
``m_axi_wdata``         out    AXI_DATA_W
``m_axi_wstrb``         out    AXI_DATA_W/8 Always all ones
``m_axi_wlast``         out    1
``m_axi_wvalid``        out    1
``m_axi_wready``        in     1
``m_axi_bid``           in     AXI_ID_W
``m_axi_bresp``         in     2
``m_axi_bvalid``        in     1
``m_axi_bready``        out    1
``m_axi_arid``          out    AXI_ID_W
``m_axi_araddr``        out    AXI_ADDR_W
``m_axi_arlen``         out    8            Beats minus one, at most 15
``m_axi_arsize``        out    3            Always log2(AXI_DATA_W/8)
``m_axi_arburst``       out    2            Always INCR (1)
``m_axi_arvalid``       out    1
``m_axi_arready``       in     1
``m_axi_rid``           in     AXI_ID_W
``m_axi_rdata``         in     AXI_DATA_W
``m_axi_rresp``         in     2
``m_axi_rlast``         in     1
``m_axi_rvalid``        in     1
``m_axi_rready``        out    1
======================= ====== ============ ==================================================

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk`` and resets the whole block,
both AXI interfaces included. It has the meaning of AXI ``ARESETn`` for both
interfaces. The other end of each interface must be reset in the same cycles.
From the first rising edge of ``clk`` that samples ``rst_n`` low, every
``VALID`` and every ``READY`` that the block drives is low until the edge that
samples it high. Transfers in flight when reset is asserted are dropped on both
sides, so a memory or host that is not reset with the block may see a burst cut
short. The first cycle with ``rst_n`` high may carry a new transfer on any
interface, and the block accepts it.

After reset every register reads as its reset value in the register map, the
rings are empty, no parameter set is valid and the prime table and constant RAM
contents are undefined. The constant RAM is a RAM macro that reset does not
clear.

Register map
------------

All registers are 32 bits wide at word-aligned byte offsets. Reads of unmapped
offsets return zero with OKAY, and writes to them are ignored with OKAY. Access
types: RO read only, RW read/write, W1C write one to clear, W1S write one to
trigger (reads zero).

The slave decodes address bits 15:2 and ignores bits 1:0, as it ignores the
write strobes. An access at an offset that is not word aligned therefore acts
exactly like the access to the word that contains it, with the same data,
effect and response. For example a read at 0x0016 returns ``IRQ_ENABLE``, and
a write to 0x0403 writes the whole ``P`` word of prime-table entry 0 (or is
refused with SLVERR while the tables are locked).

=========== ================== ====== ========== =============================================
Offset      Name               Access Reset      Description
=========== ================== ====== ========== =============================================
0x0000      ``ID``             RO     0x534D0100 Block identifier and version
0x0004      ``BUILD``          RO     build      ``[7:0]`` BUTTERFLIES, ``[11:8]`` LOGN_MAX,
                                                 ``[15:12]`` L_MAX, ``[23:16]`` AXI_DATA_W/8
0x0008      ``CTRL``           RW/W1S 0          ``[0]`` ENABLE (RW), ``[1]`` RESUME (W1S),
                                                 ``[2]`` FATAL_CLEAR (W1S)
0x000C      ``STATUS``         RO     0          ``[0]`` ACTIVE, ``[1]`` RUNNING, ``[2]`` HALTED,
                                                 ``[3]`` FATAL
0x0010      ``IRQ_STATUS``     W1C    0          ``[0]`` RECORD, ``[1]`` HALT, ``[2]`` FATAL
0x0014      ``IRQ_ENABLE``     RW     0          Same bits as ``IRQ_STATUS``
0x0018      ``ERR_INFO``       RO     0          ``[1:0]`` response (2 SLVERR, 3 DECERR),
                                                 ``[4]`` write channel, ``[8]`` valid
0x0020      ``ERR_ADDR_LO``    RO     0          Address of the first failing burst, bits 31:0
0x0024      ``ERR_ADDR_HI``    RO     0          Bits AXI_ADDR_W-1:32
0x0040      ``CMD_BASE_LO``    RW     0          Command ring base, bits 31:0
0x0044      ``CMD_BASE_HI``    RW     0          Command ring base, upper bits
0x0048      ``CMD_LOG2SIZE``   RW     0          ``[3:0]`` log2 of the ring's entry count, 0 to 12
0x004C      ``CMD_TAIL``       RW     0          Producer index, written by the host (doorbell)
0x0050      ``CMD_HEAD``       RO     0          Consumer index of the engine
0x0060      ``CPL_BASE_LO``    RW     0          Completion ring base, bits 31:0
0x0064      ``CPL_BASE_HI``    RW     0          Completion ring base, upper bits
0x0068      ``CPL_LOG2SIZE``   RW     0          ``[3:0]`` log2 of the ring's entry count, 1 to 12
0x006C      ``CPL_HEAD``       RW     0          Consumer index, written by the host
0x0070      ``CPL_TAIL``       RO     0          Producer index of the engine
0x0080      ``WS_BASE_LO``     RW     0          Workspace base, bits 31:0
0x0084      ``WS_BASE_HI``     RW     0          Workspace base, upper bits
0x0100      ``SET[s]``         RW     0          Parameter set s (0 to 7) at 0x0100 + 32 s
0x0400      ``PRIME[e]``       RW     undef      Prime table entry e (0 to 31) at 0x0400 + 32 e
0x8000      ``CONST[i]``       RW     undef      Constant RAM word i (0 to 8191) at 0x8000 + 4 i
=========== ================== ====== ========== =============================================

Index registers hold ``log2size`` bits. The upper bits of a written index are
ignored and read as zero. A write to a ``*_LOG2SIZE`` clears the bits of both
indices of that ring at and above the new size. Ring base registers take effect
when the ring is next accessed. They must not be changed while the engine is
active.

``STATUS.ACTIVE`` is set while any submitted command has no completion record
written: from the cycle after a ``CMD_TAIL`` write that makes ``CMD_HEAD`` and
``CMD_TAIL`` differ, until the record of the last command has its write
response and ``CMD_HEAD`` equals ``CMD_TAIL``. ``RUNNING`` is set from the
start of a descriptor fetch until the record's write response, including any
wait for completion-ring room, and is clear while ``FATAL`` is set.

Every write to ``CTRL`` also writes ``ENABLE`` from bit 0, so the host resumes
a halted ring with 0x3. ``RESUME`` and ``FATAL_CLEAR`` are described under
halting and errors below.

``*_BASE_HI`` registers keep ``AXI_ADDR_W - 32`` bits. Parameter-set and
prime-table registers keep only their defined fields, and reserved words read
zero. A ``*_LOG2SIZE`` above 12 reads back as written and acts as 12. The
refusal rule below covers the whole ``SET``, ``PRIME`` and ``CONST`` ranges,
reserved words included. The slave raises ``AWREADY`` and ``WREADY`` together,
in a cycle in which ``AWVALID`` and ``WVALID`` are both high. It handles one
write and one read at a time.

Parameter set registers
~~~~~~~~~~~~~~~~~~~~~~~

====== ============ ============================================================
Offset Name         Fields
====== ============ ============================================================
+0x00  ``CFG``      ``[4:0]`` log2 N, ``[11:8]`` l, ``[15:12]`` k,
                    ``[19:16]`` dnum, ``[31]`` VALID
+0x04  ``T``        ``[17:0]`` plaintext modulus t
+0x08  ``BASES``    ``[4:0]`` first q entry, ``[12:8]`` first B entry,
                    ``[20:16]`` first P entry
+0x0C  ``CONSTS``   ``[12:0]`` constant RAM index of the set's directory
+0x10  reserved     Reads zero
====== ============ ============================================================

The q base is the run of l consecutive prime-table entries starting at the
first q entry, B is the run of k entries starting at the first B entry, and P
is the run of ``alpha = ceil(l / dnum)`` entries starting at the first P entry.
Runs may not overlap, and the host must keep every prime of a set distinct.

Prime table entry
~~~~~~~~~~~~~~~~~

====== ============== =========================================================
Offset Name           Value (every value below p unless noted)
====== ============== =========================================================
+0x00  ``P``          The prime p, ``2^30 < p < 2^31``, ``p = 1 mod 2N``
+0x04  ``MU``         ``floor(2^62 / p)`` (32 bits)
+0x08  ``PSI``        A primitive 2N-th root of unity psi mod p
+0x0C  ``PSI_INV``    ``psi^-1 mod p``
+0x10  ``N_INV``      ``N^-1 mod p``
+0x14  ``P_INV``      ``P^-1 mod p`` (used for q primes)
+0x18  ``HALF_P``     ``floor(P / 2) mod p`` (used for q and P primes)
+0x1C  reserved       Reads zero
====== ============== =========================================================

Each word keeps all 32 bits. Here P is the product of the set's P primes. An
entry therefore belongs to one N and one parameter set. The host gives each set
its own entries where values differ.

Access rules while active
~~~~~~~~~~~~~~~~~~~~~~~~~

A write to a ``SET``, ``PRIME`` or ``CONST`` register while ``STATUS.ACTIVE``
is set and ``STATUS.HALTED`` is clear is refused with SLVERR and changes
nothing. A read of ``CONST`` in the same condition returns zero with SLVERR,
because the engine owns the RAM port. Every other access is accepted at any
time.

Reads that meet a write
~~~~~~~~~~~~~~~~~~~~~~~

The read and write channels of the register slave are independent, so a read
can be taken while a write is in flight, to the same register or to another.
Every write, to a register, a table entry or the constant RAM, takes effect in
the cycle after its B handshake, and a read returns the register as it stands
in the cycle after its AR handshake. A read of the register being written
therefore returns the new value exactly when its AR handshake comes in the
same cycle as the write's B handshake or later:

========================================== ==============
AR handshake of the read                   Value returned
========================================== ==============
Before, or with, the write's AW and W      Old
After AW and W, before B                   Old
With B, or later                           New
========================================== ==============

For example, a read taken in the same cycle as the AW and W handshake of a
write to the same register always returns the old value, because B comes
later. A host that needs the new value waits for the write response before it
issues the read.

The rule covers the side effects that show in other registers too. A
``CMD_TAIL`` write that makes ``CMD_HEAD`` and ``CMD_TAIL`` differ sets
``STATUS.ACTIVE``, ``RESUME`` clears ``STATUS.HALTED`` and ``FATAL_CLEAR``
clears ``STATUS.FATAL`` in the cycle after the B handshake, and a W1C write
clears its ``IRQ_STATUS`` bits then. A ``STATUS`` or ``IRQ_STATUS`` read taken
with that B handshake or later sees the change. Values that the engine moves
on its own, such as ``STATUS.RUNNING``, ``CMD_HEAD``, ``CPL_TAIL``, the error
registers and the ``IRQ_STATUS`` bits it sets, are read as they stand in the
cycle after the AR handshake, with no fixed timing against the write that
started them. Each moves within four cycles of the event that moves it: the
record's write response, the descriptor fetch, or the failing beat or response.

The refusal of a table access while active uses the state seen by a
``STATUS`` read taken with the access. A write is refused when ``ACTIVE`` is
set and ``HALTED`` is clear in the cycle after its AW and W handshake, and a
``CONST`` read when they are so in the cycle after its AR handshake.

Commands
--------

Command ring
~~~~~~~~~~~~

The command ring holds ``2^CMD_LOG2SIZE`` descriptors of 64 bytes at
``CMD_BASE``, which must be aligned to the ring's size in bytes and to 64. The
host writes descriptors, then writes ``CMD_TAIL``. While ``CTRL.ENABLE`` is set
and the ring is neither halted nor fatal, the engine fetches the descriptor at
``CMD_HEAD`` whenever ``CMD_HEAD`` differs from ``CMD_TAIL``, executes it, writes
its completion record, and then advances ``CMD_HEAD``. The host must keep one
entry free, so the ring holds at most ``size - 1`` commands. Commands execute
one at a time and complete in ring order.

A doorbell written while a command runs is taken into account once that
command completes. Writing the same tail value again has no effect. Clearing
``ENABLE`` stops fetching after the running command completes. A descriptor
fetch whose ``ARVALID`` comes within four cycles after the clearing write takes
effect may still be made, and its command runs.

Descriptor
~~~~~~~~~~

======= ============ =============================================================
Bytes   Field        Description
======= ============ =============================================================
0-3     ``OP``       ``[7:0]`` opcode (1 MUL, 2 MUL_RELIN), ``[10:8]`` parameter set,
                     ``[31:11]`` ignored
4-7     ``TAG``      Host tag, copied to the record
8-15    ``ADDR_A``   Ciphertext a: a0 limbs, then a1 limbs
16-23   ``ADDR_B``   Ciphertext b: b0 limbs, then b1 limbs
24-31   ``ADDR_KEY`` Relinearization key (MUL_RELIN only)
32-39   ``ADDR_OUT`` Result
40-63   reserved     Ignored
======= ============ =============================================================

Addresses are byte addresses, little endian, and must be 4 KiB aligned. Bits
above ``AXI_ADDR_W`` are ignored.

The output may overlap ``ADDR_A`` or ``ADDR_B`` in any way, including the
in-place case where ``ADDR_OUT`` equals one of them. Every read of a and b has
returned its data before the first write to the output is issued. That write
(``SCALE_B`` of c0 for ``MUL``, the first finished q limb for ``MUL_RELIN``)
needs every limb of c0 in ``TEN``, which is read only after its writes have
their responses, and the tensor work of each prime has read all four input
polynomials before it stores a limb, directly for q primes and through ``LIFT``
for B primes. After an ``AXI_ERROR`` record an in-place input may be partly
overwritten, so the host cannot simply submit the command again.

The output must not overlap the key, the workspace or either ring, and the
engine does not check this. Key limbs are still read while ``MUL_RELIN`` writes
its first output limbs, for example. Such a command still completes, because no
unit's control depends on the data it moves, but its result and the overlapped
data are undefined.

Completion ring and record
~~~~~~~~~~~~~~~~~~~~~~~~~~

The completion ring holds ``2^CPL_LOG2SIZE`` records of 32 bytes at
``CPL_BASE``, aligned to its size in bytes. The engine writes the record of a
command at ``CPL_TAIL`` only while ``(CPL_TAIL + 1) mod size`` differs from
``CPL_HEAD``, waiting for room otherwise. After the record's write response the
engine advances ``CPL_TAIL``, sets ``IRQ_STATUS.RECORD`` and advances
``CMD_HEAD``.

======= ============ =============================================================
Bytes   Field        Description
======= ============ =============================================================
0-3     ``TAG``      Tag of the descriptor
4-7     ``INFO``     ``[15:0]`` ring index of the command, ``[23:16]`` status,
                     ``[31:24]`` zero
8-11    ``CYCLES``   The cycle of the record's first ``AWVALID`` minus the cycle of
                     the descriptor's first ``ARVALID``, saturating at 2^32 - 1
12-15   ``ERR_LO``   Failing address bits 31:0 (AXI error), else 0
16-19   ``ERR_HI``   Failing address upper bits, else 0
20-23   ``ERR``      ``ERR_INFO`` value for this command, else 0
24-31   reserved     Zero
======= ============ =============================================================

====== ============== ===========================================================
Status Name           Meaning
====== ============== ===========================================================
0      ``DONE``       The result is in memory
1      ``AXI_ERROR``  A read or write of the command got SLVERR or DECERR
2      ``BAD_PARAM``  Invalid parameter set, field out of range, bad opcode or
                      misaligned address. No memory traffic other than the
                      descriptor fetch and the record.
====== ============== ===========================================================

Halting and errors
~~~~~~~~~~~~~~~~~~

A record whose status is not ``DONE`` halts the ring: after writing it the
engine sets ``STATUS.HALTED`` and ``IRQ_STATUS.HALT`` and fetches no descriptor
until the host writes ``CTRL.RESUME``. ``CMD_HEAD`` has already moved past the
failed command, so resuming continues with the next one. A later command may
read the failed command's output, which is why the engine waits for the host.

On SLVERR or DECERR on any beat or write response, the first one since the
command's descriptor fetch started is captured into ``ERR_INFO`` and
``ERR_ADDR`` with the address of the failing burst. A read error and a write
error in the same cycle capture the read. The engine then stops issuing
bursts and cancels every pass that has not finished. Bursts that it queued
before it captured the error, at most three writes and four reads, are still
presented after the handshake of the failing beat or response, and every write
burst sends all its data beats. Those writes carry finished results, so the
output region holds either old data or part of the new result. Once every
outstanding burst has its last read beat or write response and every unit is
idle, the engine writes the ``AXI_ERROR`` record.

An error on a descriptor fetch ends that ring entry with an ``AXI_ERROR`` record
whose tag is zero. An error on a completion record write sets ``STATUS.FATAL``
and ``IRQ_STATUS.FATAL`` and stops the engine, with ``CMD_HEAD`` and
``CPL_TAIL`` left unchanged. Writing ``CTRL.FATAL_CLEAR`` makes the engine
write the same record, ``CYCLES`` included, to the same slot again, whether
``ENABLE`` is set or not. The host must not resume before it has fixed the
cause.

``RESUME`` acts only while ``STATUS.HALTED`` is set and ``FATAL_CLEAR`` only
while ``STATUS.FATAL`` is set. Written in any other state they are ignored and
not remembered. A ``RESUME`` written while a command runs therefore does not
keep that command's failure from halting the ring, and a ``RESUME`` or
``FATAL_CLEAR`` that takes effect in the same cycle as the halt or the fatal
error is ignored too. ``RESUME`` does not clear ``FATAL``, and ``FATAL_CLEAR``
does not clear ``HALTED``.

``ERR_INFO`` and ``ERR_ADDR`` describe the command that runs or ran last. Reset
clears them, and so does the start of every descriptor fetch. No register
write changes them, ``RESUME`` and ``FATAL_CLEAR`` included. Since every
``AXI_ERROR`` record halts the ring, they hold the error of that record until
the host resumes and the next command starts. Only the first error of a command
is captured, so they show a failed record write only when the command had no
earlier error, and a rewrite after ``FATAL_CLEAR`` that fails again leaves them
unchanged.

Interrupt
~~~~~~~~~

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. A status bit set
in the same cycle as a write of one to it stays set.

Parameter-set validation
~~~~~~~~~~~~~~~~~~~~~~~~

At the start of each command the engine latches the parameter set named in the
descriptor and ends the command with ``BAD_PARAM`` if any of these holds:

- the opcode is neither 1 nor 2,
- ``VALID`` is clear,
- log2 N is outside 12 to ``LOGN_MAX``,
- l is outside 1 to ``L_MAX``, or dnum is outside 1 to l,
- k is outside 1 to ``L_MAX + 2``,
- t is outside 2 to 2^17 + 1,
- a run of q, B or P entries passes entry 31,
- the directory (``4 + dnum`` words from ``CONSTS``) passes word 8191,
- an address used by the opcode is not 4 KiB aligned.

The host is responsible for everything the engine does not check: distinct
primes, correct constants, and k large enough (``B >= 2^8 t N q``).

Memory layout
-------------

A limb is N 32-bit coefficients of one residue polynomial, coefficient j at
byte ``4 j``. Its size is ``LB = 4 N`` bytes. A polynomial is a run of limbs in
base order. A ciphertext is its two polynomials back to back (``2 l`` limbs).

The relinearization key holds, for digit d (0 to dnum-1) and polynomial m (0 or
1), the ``l + alpha`` limbs over q then P, at limb index
``(2 d + m)(l + alpha) + i`` from ``ADDR_KEY``.

``MUL_RELIN`` writes two polynomials over q (``2 l`` limbs) at ``ADDR_OUT``.
``MUL`` writes three (``3 l`` limbs).

Workspace
~~~~~~~~~

Intermediate polynomials live in the workspace at ``WS_BASE``, 4 KiB aligned.
Regions follow each other in this order, counted in limbs:

========= ========================= ============================================
Region    Limbs                     Content
========= ========================= ============================================
``LIFT``  ``4 k``                   B limbs of a0, a1, b0, b1 (k each)
``TEN``   ``3 (l + k)``             c0, c1, c2 in coefficient form, q then B
``Z``     ``3 k``                   Scaled c0, c1, c2 in B
``CP``    ``3 l``                   c0', c1', c2' in q (MUL_RELIN only)
``EXT``   ``dnum (l + alpha)``      Extended digits, q then P each
``ACCP``  ``2 alpha``               P limbs of acc0 and acc1
``CONV``  ``2 l``                   conv0 and conv1 in q
========= ========================= ============================================

The workspace size is ``(4k + 3(l+k) + 3k + 3l + dnum(l+alpha) + 2 alpha + 2l) LB``
bytes. Its content after a command is undefined.

Memory traffic rules
~~~~~~~~~~~~~~~~~~~~

Every burst is INCR with full-width beats and all byte strobes set. A burst has
``min(16, beats left in the transfer, beats to the next 4 KiB boundary)`` beats,
so no burst crosses a 4 KiB boundary. A descriptor fetch is one burst of two
beats (four at 128 bits) and a record write is one burst of one beat (two).
Read IDs and write IDs each come from a pool of 32, and at most 32 bursts are
outstanding per direction. No ID is used again before the burst that holds it
has its last read beat or its write response. Write beats follow the order of
the write addresses, and the data of a burst may be offered before its address
is accepted. Read data may be returned in any order across IDs and interleaved
between IDs, and write responses in any order. Results do not depend on
latency, backpressure or the order of completion.

A command reads a workspace limb only after it has written it, and only after
every write to it has its write response. A command's completion record is
written only after every write of the command has its response and every read
its last beat, and the next descriptor is fetched only after the record's write
response. A host may therefore chain commands through memory.

Arithmetic
----------

This section defines the result bit for bit. Every residue in memory and in the
engine lies in ``[0, p)``.

Bases and digits
~~~~~~~~~~~~~~~~

The parameter set defines the ciphertext base q (l primes ``q_i``), the
auxiliary base B (k primes ``b_j``) and the special base P (alpha primes
``p_j``). The l primes of q are split into dnum digits of consecutive primes.
With ``l = a dnum + r`` (``0 <= r < dnum``), the first r digits hold ``a + 1``
primes and the others a. For example l = 8 and dnum = 5 gives digits of 2, 2,
2, 1 and 1 primes, and alpha = 2. ``Q_d`` is the product of digit d's primes.

Barrett multiplication
~~~~~~~~~~~~~~~~~~~~~~

The product of residues ``a, b < p`` is reduced with ``mu = floor(2^62 / p)``:
``x = a b``, ``qhat = floor(floor(x / 2^30) mu / 2^32)``, ``r = x - qhat p``,
which lies in ``[0, 3p)``, and the result is r less p or 2p as needed. The
result is exactly ``a b mod p``.

NTT
~~~

The forward transform of a limb ``a`` (coefficient order) is the negacyclic
Cooley-Tukey transform with psi folded in, leaving its result in bit-reversed
order. With ``brv(x)`` the log2 N-bit reversal of x:

.. code-block:: text

   t = N
   for m = 1, 2, 4, ..., N/2:
       t = t / 2
       for i = 0 .. m-1:
           S = psi^brv(m + i)
           for j = 2 i t .. 2 i t + t - 1:
               U = a[j];  V = a[j + t] S
               a[j] = U + V;  a[j + t] = U - V        (mod p)

The inverse is the Gentleman-Sande transform with ``psi^-1`` and a final
scaling by ``N^-1``:

.. code-block:: text

   t = 1
   for m = N, N/2, ..., 2:
       h = m / 2
       for i = 0 .. h-1:
           S = psi^-brv(h + i)
           for j = 2 i t .. 2 i t + t - 1:
               U = a[j];  V = a[j + t]
               a[j] = U + V;  a[j + t] = (U - V) S    (mod p)
       t = 2 t
   a[j] = a[j] N^-1 for every j

The inverse undoes the forward transform. Only the forward output order is
visible to software (it is never written to memory by a command), but the unit
tests compare it.

Base conversion
~~~~~~~~~~~~~~~

A conversion takes residues ``u_j`` of an integer over the input primes
``x_0 .. x_{n-1}`` (product X) to residues over output primes ``y_m``. Per
coefficient:

#. ``y_j = [u_j pre_j]_{x_j}`` with ``pre_j = [(X / x_j)^-1]_{x_j}``.
#. ``term_j = floor(y_j F_j / 2^32)`` with ``F_j = floor(2^96 / x_j)``. The
   sum ``S = sum_j term_j`` is a fixed-point number with 64 fraction bits.
#. ``v = floor((S + 2^63) / 2^64)`` in round mode, ``v = floor(S / 2^64)`` in
   floor mode.
#. ``out_m = [sum_j y_j M_jm - v C_m]_{y_m}`` with ``M_jm = [X / x_j]_{y_m}``
   and ``C_m = [X]_{y_m}``.

Round mode gives the centered representative of the input (up to the estimate
near one half) and floor mode the one in ``[0, X)`` (up to the estimate near
zero). The conversions of a command are:

============ ========== ================ ===================== ========
Conversion   Mode       Input            Output                Per
============ ========== ================ ===================== ========
``LIFT``     round      q                B                     a0, a1, b0, b1
``SCALE_B``  round      B (z)            q                     c0, c1, c2
``MODUP``    round      digit d of q     q then P              digit d
``PCONV``    floor      P (see below)    q                     acc0, acc1
============ ========== ================ ===================== ========

For ``MODUP`` the outputs at the digit's own primes equal the inputs.

Scale and round
~~~~~~~~~~~~~~~

``SCALE_A`` maps a tensor polynomial c over q and B (x_i over q, x'_m over B)
to ``z = round(t c / q)`` over B. With ``Q' = q B`` and
``g_i = [(Q' / q_i)^-1]_{q_i}``, write ``t B g_i / q_i = W_i + theta_i`` with W_i
an integer and ``0 <= theta_i < 1``. Then:

#. ``F_i = floor(theta_i 2^96)``, ``term_i = floor(x_i F_i / 2^32)``,
   ``S = sum_i term_i`` and ``r = floor((S + 2^63) / 2^64)``.
#. ``z_m = [sum_i x_i w_im + x'_m lambda_m + r]_{b_m}`` with
   ``w_im = [W_i]_{b_m}`` and
   ``lambda_m = [t (B / b_m) [(Q' / b_m)^-1]_{b_m}]_{b_m}``.

The error of S against the exact fraction sum is below ``2^-59``, so z equals
the big-integer ``round(t c / q)`` (half up, c centered) whenever the fraction
of ``t c / q`` lies farther than ``2^-50`` from one half, and is within one of
it otherwise. ``SCALE_B`` then converts z to q. For ``MUL`` the three results
are the output. For ``MUL_RELIN`` they are c0', c1' and c2'.

Key switching
~~~~~~~~~~~~~

For each digit d, ``MODUP`` extends digit d of c2' to the ``l + alpha`` primes
of q and P (``ext_d``). Every limb of ``ext_d`` and of the key is transformed
with the forward NTT, and for every prime of q and P:
``acc_m = sum_d ext_d key_{m,d}`` (m = 0, 1), pointwise. acc0 and acc1 are
transformed back with the inverse NTT. ModDown by P with rounding then gives,
for each q prime,

``out_m,i = [c'_m,i + (acc_m,i + H_i - conv_m,i) P_INV_i]_{q_i}``

where ``H`` is the ``HALF_P`` entry and ``conv_m`` is the ``PCONV`` conversion in
floor mode of the P limbs of ``acc_m`` with ``u_j = [acc_m,j + H_j]_{p_j}``.

Constant RAM
~~~~~~~~~~~~

Each parameter set has a directory at ``CONSTS``:

====== =====================================================
Word   Content
====== =====================================================
0      Index of the ``LIFT`` block
1      Index of the ``SCALE_A`` block
2      Index of the ``SCALE_B`` block
3      Index of the ``PCONV`` block
4 + d  Index of the ``MODUP`` block of digit d
====== =====================================================

A conversion block with n inputs and n' outputs holds
``16 + 4 n + n' (n + 1)`` words:

==================== =====================================================
Word                 Content
==================== =====================================================
0                    ``[7:0]`` n, ``[15:8]`` n'
1 to 4               Input prime-table entries, byte j%4 of word 1 + j/4
5 to 9               Output prime-table entries, byte m%4 of word 5 + m/4
10 to 15             Zero
16 + 4 j             ``pre_j`` (``SCALE_A``: unused, zero)
17 + 4 j .. 19 + 4 j ``F_j`` bits 31:0, 63:32, 95:64
16 + 4 n + m(n + 1)  ``C_m`` (``SCALE_A``: ``lambda_m``)
then n words         ``M_0m .. M_{n-1},m`` (``SCALE_A``: ``w_0m .. w_{n-1},m``)
==================== =====================================================

For ``SCALE_A`` the inputs are the l q primes, the outputs the k B primes, and
the B residue of output m is read from limb ``l + m`` of the tensor polynomial.
n is at most 16 and n' at most 17.
