Sulmona-FHE design
==================

Overview
--------

A command runs as a sequence of passes. A limb pass works on one or a few limbs
held in scratchpad slots (LOAD, STORE, NTT, INTT, TENSOR, KEYIP, FINISH). A
column pass streams coefficient tiles of many limbs through the base converter
(LIFT, SCALE_A, SCALE_B, MODUP, PCONV). sm_seq expands the command into passes,
puts each on the queue of the unit that runs it, and starts a pass once the
scoreboard says its inputs are complete and its outputs free. What software
sees, and the arithmetic of every result, is specified in ``interface.rst`` and
not repeated here.

.. code-block:: text

           AXI4-Lite                                   AXI4 (256 bit)
               |                                            |
           +--------+   descriptors, records          +----------+
           | sm_cmd |-------------------------------->|  sm_dma  |
           +--------+                                 +----------+
          cmd |  ^ cpl        limb transfers   tile      |     |
              v  |          +---------------+ transfers  |     | words
           +--------+-------+               |            |     |
           | sm_seq | passes                v            |     v
           +--------+----+--------+------+----------+   +---------+
                         |        |      |          |   |         |
                      +------+ +------+ +----------+ |   | sm_spad |
                      |sm_ntt| |sm_mac| | sm_bconv | |   | 32 banks|
                      +------+ +------+ | sm_scale | |   |         |
                         |        |     +----------+ |   +---------+
                         +--------+---------+--------+--------+
                                   scratchpad ports

Everything runs on one clock. To meet 360 MHz on ASAP7, no pipeline stage
holds more than one 32x32 multiply or one adder wider than 64 bits, and a stage
with a 32x32 multiply registers its product before any carry-propagate add.
All modular multiplies use ``sm_modmul``. The units contain these submodules:

=========== =================================================================
Unit        Submodules
=========== =================================================================
sm_cmd      ``sm_cmd_tables`` (sets, prime table, constant RAM),
            ``sm_cmd_ring`` (command and completion rings)
sm_seq      ``sm_seq_expand`` with ``sm_seq_rom`` and ``sm_seq_decode``,
            ``sm_seq_issue`` with five ``sm_seq_queue``, ``sm_seq_sb``,
            ``sm_seq_ready``, ``sm_seq_xfer`` and ``sm_seq_retire``
sm_dma      ``sm_dma_rd`` and ``sm_dma_wr``, each with two ``sm_dma_gen``,
            an ``sm_dma_arb``, an ``sm_dma_pool`` and an ``sm_dma_xtab``
sm_spad     eight ``sm_spad_group``, each with four ``sm_ram_sp`` banks and
            one ``sm_spad_arb`` per bank
sm_ntt      ``sm_ntt_seed`` with ``sm_ntt_seed_decode`` and
            ``sm_ntt_seed_file``, ``sm_ntt_geom``, ``sm_ntt_addr``,
            ``sm_ntt_twiddle``, ``sm_ntt_datapath`` with 16
            ``sm_ntt_butterfly``
sm_mac      four ``sm_mac_port`` and ``sm_mac_core`` with four
            ``sm_mac_lanes`` of eight ``sm_mac_lane`` each, ``sm_mac_acc``,
            two ``sm_mac_red`` and ``sm_mac_out``
sm_bconv    ``sm_bconv_ctl``, ``sm_bconv_tiles``, ``sm_bconv_feed``,
            ``sm_bconv_in``, ``sm_bconv_array`` with 17 ``sm_bconv_pe``,
            ``sm_scale`` with two ``sm_scale_red``, ``sm_bconv_wr``
=========== =================================================================

Arithmetic
----------

Residues are 32-bit words below p. Some values inside the engine are wider,
and each of them is cut into stages that keep to the rules above.

Barrett multiplier
~~~~~~~~~~~~~~~~~~

``sm_modmul`` forms the product in stage 1 and hands it to ``sm_modred`` for
the three reduction stages of Barrett multiplication in ``interface.rst``. It
takes one operand pair per cycle, has a latency of four, and carries a tag of
any width beside the data. Its ``en`` input freezes all four stages at once.

===== ============================================== ========================
Stage Registered content                             Width
===== ============================================== ========================
1     ``x = a b``                                    62 bits
2     ``qhat = (x[61:30] mu) >> 32``, ``x[33:0]``    32 and 34 bits
3     ``(qhat p) mod 2^34``, ``x[33:0]``             34 and 34 bits
4     ``r``, ``r - p`` or ``r - 2p``                 32 bits
===== ============================================== ========================

Because ``r = x - qhat p`` lies in ``[0, 3p)``, which is below 2^33, the low 34
bits of ``x`` and of ``qhat p`` determine it exactly. Stage 3 therefore keeps
only the low bits of its product and leaves the subtraction to stage 4, where
``r``, ``r - p`` and ``r - 2p`` are formed side by side and bit 33 of each
selects the result. This keeps the multiply of stage 3 free of a following
carry-propagate subtraction.

Modular sums and differences (butterflies, MAC pre-adds, FINISH) form both
candidates, ``a + b`` and ``a + b - p`` or ``a - b`` and ``a - b + p``, from
the operands in parallel and select by the borrow. Each candidate needs one
33-bit add.

Lazy sums and wide reducers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two places add several products before reducing once.

The sums of ``sm_mac_acc`` are 64 bits per coefficient. They hold the
unreduced TENSOR, KEYIP and FINISH results, the largest being a two-digit KEYIP
sum with the old accumulator, below ``2 p^2 + p``. Each finished sum is folded
below 2^62 and reduced once by ``sm_modred``, as described under
Multiply-accumulate.

The converter accumulator in each processing element is 67 bits per lane. A
62-bit part takes the 62-bit products, and the carries out of bit 62 are
counted in a 5-bit field that the carry joins one cycle late. The adder is
therefore 62 bits wide. Sixteen products fit (below 2^66). ``sm_scale_red``
reduces the sum modulo the output prime y together with the correction of the
conversion, folding these terms:

======== ===================== ==============================================
Term     Source                Added as
======== ===================== ==============================================
``cnt``  accumulator 66 to 62  ``cnt e`` with ``e = 2^62 mod y`` (32 bits)
``hi``   accumulator 61 to 31  ``hi d`` with ``d = 2^31 mod y = 2^31 - y``
``lo``   accumulator 30 to 0   ``lo``
``corr`` estimate              ``v[4:0] (y - C_m)``, or r for SCALE_A
======== ===================== ==============================================

Stage 1 of the reducer forms the three products, stage 2 adds the four terms
into a value below 2^62, and stages 3 to 5 are the Barrett steps of
``sm_modred`` with ``x[61:30]``. We take ``e`` as ``-(y mu) mod 2^32``. This
equals ``2^62 - y floor(2^62 / y)`` because that value is below 2^32, and only
the low half of ``y mu`` is needed when the constants are loaded. The
correction ``-v C_m`` is added as ``v (y - C_m)`` so that every term is
positive.

Overflow estimate
~~~~~~~~~~~~~~~~~

The estimate v of Base conversion in ``interface.rst`` is computed in
``sm_bconv_in`` from ``y_j`` (31 bits) and ``F_j`` (96 bits), which the
constant block stores as ``F0 = F[31:0]``, ``F1 = F[63:32]`` and
``F2 = F[95:64]``. The term is exact:

.. code-block:: text

   term_j = floor(y F0 / 2^32) + y F1 + 2^32 y F2        (96 bits)

   stage E1:  h  = (y F0) >> 32                           32 x 32 multiply
   stage E2:  p1 = y F1                                   32 x 32 multiply
   stage E3:  p2 = y F2,  s = h + p1                      multiply beside a 64-bit add
   stage E4:  term = {s[63:32] + p2, s[31:0]}             64-bit add

S is kept per lane as 64 fraction bits ``s_lo``, 36 integer bits ``s_hi`` and
a one-bit carry out of ``s_lo`` that enters ``s_hi`` with the next term. At the
end of a group of inputs the estimate is

.. code-block:: text

   v = s_hi + carry + (round mode ? s_lo[63] : 0)         (36 bits)

which is ``floor((S + 2^63) / 2^64)`` or ``floor(S / 2^64)``. In a conversion
every term is below 2^64, so v is at most n (16) and the correction uses
``v[4:0]``. For PCONV the input stage first adds ``HALF_P`` modulo p.

SCALE_A of Scale and round in ``interface.rst`` uses the same hardware. Its l q
inputs skip the pre multiply (``y_i = x_i``), and ``F_i = floor(theta_i
2^96)``, so the rounding r reaches about ``l 2^31``, which is why ``s_hi`` has
36 bits. The k B inputs follow as diagonal steps, each used by one element
only, which multiplies ``x'_m`` by ``lambda_m``. The reducer adds r instead of
the correction. SCALE_B is an ordinary round-mode conversion from B to q.

Digit split
~~~~~~~~~~~

sm_seq divides l by dnum by repeated subtraction, one step per cycle, giving
``small = floor(l / dnum)`` and ``extra = l mod dnum``, and sets
``alpha = small + (extra != 0)``. Digit d starts at q limb
``d small + min(d, extra)`` and holds ``small + (d < extra)`` limbs. The
example of l = 8 and dnum = 5 in ``interface.rst`` gives small 1 and extra 3,
and its digits start at limbs 0, 2, 4, 6 and 7.

Passes and the program
----------------------

The passes are the following. Column passes read and write memory only and
keep their tiles in slots 10 to 13.

=========== ============ ====================================== ======================
Pass        Unit         Reads                                  Writes
=========== ============ ====================================== ======================
LOAD        sm_dma (0)   one limb in memory                     one slot
STORE       sm_dma (0)   one slot                               one limb in memory
NTT, INTT   sm_ntt       one slot                               the same slot
TENSOR      sm_mac       a0, a1, b0, b1 of one limb index       c0, c1, c2
KEYIP       sm_mac       ext, key0, key1 per digit, acc         acc0, acc1
FINISH      sm_mac       acc, conv, c'                          out
LIFT        sm_bconv     l q limbs of a0, a1, b0 or b1          k B limbs
SCALE_A     sm_bconv     l + k limbs of c0, c1 or c2            k limbs of z
SCALE_B     sm_bconv     k limbs of z                           l limbs of c' or out
MODUP       sm_bconv     the limbs of digit d of c2'            l + alpha limbs of ext
PCONV       sm_bconv     alpha P limbs of acc0 or acc1          l limbs of conv
=========== ============ ====================================== ======================

The program of both opcodes is below, with j the limb index. The tensor loop
runs over q then B, the key-switching loop over P then q.

.. code-block:: text

   LIFT a0, a1, b0, b1
   for j = 0 .. l+k                                  (one step more than limbs)
       if j < l+k:  LOAD, NTT a0, a1, b0, b1 of j, then TENSOR j
       if j > 0:    INTT, STORE c0, c1, c2 of j-1
   MUL:  SCALE_A, SCALE_B of c0, c1, c2 into the output, end
   LOAD, NTT key0, key1 of index 0 for the digits of chunk 0    (hoisted)
   SCALE_A, SCALE_B c2;  MODUP digit 0 .. dnum-1;  SCALE_A, SCALE_B c0, c1
   for j = 0 .. l+alpha
       if j < l+alpha:
           for each chunk of up to two digits:
               LOAD, NTT ext, key0, key1 of each digit        (unless loaded ahead)
               KEYIP j for the chunk
           if j+1 < l+alpha:  LOAD ext and keys of j+1 into the quad
       if j > 0:
           INTT acc0, acc1 of j-1
           P index:  STORE acc0, acc1;  after the last P index PCONV 0, PCONV 1
           q index:  LOAD conv0, c0';  FINISH 0;  STORE out0
                     LOAD conv1, c1';  FINISH 1;  STORE out1

Software pipelining
~~~~~~~~~~~~~~~~~~~

We skew both loops by one index. Step j issues the forward work of index j
and the inverse work of index j - 1. The NTT queue then holds the four forward
NTTs of j ahead of the three INTTs of j - 1, and sm_ntt runs them while TENSOR
j - 1 is still in sm_mac. Key switching does the same with KEYIP. We load and
transform the key limbs of the first P index before SCALE c2, so that sm_ntt
has work while SCALE c2 and the MODUPs hold up key switching. c2 is scaled
first because MODUP needs it. PCONV is issued right after the stores of the
last P index and runs while the q indices are transformed, and each q limb is
finished right after its inverse NTT. No column pass is left at the end of the
command.

KEYIP works in chunks of two digits (``KEY_CHUNK``), because three operands per
digit and two accumulators must fit in the data slots. A chunk after the first
sets ``acc_in``, so sm_mac also reads the partial acc0 and acc1 and adds them.
At dnum = 3 the first chunk holds digits 0 and 1 and the second holds digit 2
with ``acc_in``. After the last KEYIP of an index, the quad of the next index
(ext, key0, key1 of digit 0 and ext of digit 1) is loaded at once, and the
chunk loop of that index skips these loads.

Slot plan
~~~~~~~~~

=========== ===== ======================================= =========================================
Slots       Group Tensor loop                             Key switching
=========== ===== ======================================= =========================================
0, 1, 2, 3  0, 1  a0, b0, a1, b1 of an even index, then   ext, key1, key0 of the chunk's first
                  c1 in 1, c0 in 2, c2 in 3               digit in 0, 1, 2, ext of the second in 3
4, 5, 6, 7  2, 3  the same for an odd index               acc0, acc1 of an even index in 4, 5 and
                                                          of an odd index in 6, 7. In the first
                                                          chunk they first hold key0, key1 of the
                                                          second digit
8, 9        4     unused                                  conv and c' for FINISH, key0 and key1
                                                          of the second digit in later chunks
10, 11      5     column input tiles                      column input tiles
12, 13      6     column output tiles                     column output tiles
14, 15      7     NTT partner                             NTT partner
=========== ===== ======================================= =========================================

An NTT owns the whole group of its slot. The tensor order LOAD a0, NTT a0,
LOAD a1, NTT a1, LOAD b0 therefore alternates between groups 0 and 1 (or 2 and
3), and no LOAD goes to the group of the running NTT. The index
parity switches the tensor quad and the accumulator pair, so that the loads and
NTTs of index j + 1 can proceed while TENSOR, INTT and STORE of index j still
hold the other set.

Workspace limbs follow Workspace in ``interface.rst``. At command start sm_seq
computes the first limb of each region (``reg_ten`` to ``reg_conv``) from l, k,
dnum and alpha. A pass names each memory operand as a base (a, b, key, out or
workspace), a first limb and a limb count.

Unit contracts
--------------

Pass queues
~~~~~~~~~~~

sm_ntt, sm_mac and sm_bconv take their passes from sm_seq on these ports.

================ ===== ========================================================
Port             Dir   Meaning
================ ===== ========================================================
``pass_valid``   in    sm_seq offers the head of the unit's queue
``pass_ready``   out   The unit accepts the pass in this cycle
``pass_*``       in    Fields of the pass (slots, operation or kind, log2 N,
                       prime constants or memory bases)
``pass_done``    out   One-cycle pulse per finished pass, in acceptance order
``abort``        in    Level from sm_seq while a failed command is wound down
``idle``         out   No pass running and no request outstanding
================ ===== ========================================================

A unit may accept its next pass before the previous one is done where its
pipeline allows it. While ``abort`` is high a unit accepts no pass, drops the
running and accepted passes without a ``pass_done``, and raises ``idle`` once
it has no request outstanding at the scratchpad or at sm_dma. ``idle`` is also
high whenever a unit has nothing to do. While ``abort`` is high a unit may
withdraw a transfer request at sm_dma that has not been accepted. sm_seq lowers
``abort`` only after all units and sm_dma report idle, and then clears its
scoreboard and reports the AXI error.

A limb pass is done when its last scratchpad write has been accepted. A column
pass is done when every output write has its write response. sm_ntt, sm_mac and
sm_bconv raise ``pass_done`` one cycle after that point and never while
``abort`` is high. sm_ntt accepts its next pass early in the second-to-last
stage of the running one, as described under Pass overlap and ownership. The
other units take one pass at a time.

MAC passes name their slots in eight nibbles of ``pass_slots`` (nibble i is
bits ``4i + 3`` to ``4i``). Outputs may share a slot with an input, because
every operand word is read before the same word of an output is written.

+---------+----------------------------------------------+--------------------+
| Op      | Inputs                                       | Outputs            |
+=========+==============================================+====================+
| TENSOR  | 0 a0, 1 a1, 2 b0, 3 b1                       | 4 c0, 5 c1, 6 c2   |
+---------+----------------------------------------------+--------------------+
| KEYIP   | 3d ext_d, 3d + 1 key0_d, 3d + 2 key1_d for   | 6 acc0, 7 acc1     |
|         | d below ``ndig``, and 6, 7 with ``acc_in``   |                    |
+---------+----------------------------------------------+--------------------+
| FINISH  | 0 acc, 1 conv, 2 c'                          | 3 out              |
+---------+----------------------------------------------+--------------------+

Scratchpad ports
~~~~~~~~~~~~~~~~

Each client port takes one word request per cycle (slot, word index, read or
write, data). The port's ``ready`` comes from the per-bank arbiter in the same
cycle and may depend on every port's request. A client must not make ``valid``
depend on ``ready``, and a client that is not granted holds its request. The
accepted request reaches its bank in the next cycle. Read data returns on
``c_rd_valid`` exactly ``SPAD_RD_LAT`` (3) cycles after the accepting cycle, in
order per port. A write is seen by every request accepted in a later cycle.

+------+--------------------------------------+
| Port | Client                               |
+======+======================================+
| 0    | sm_dma read data into the scratchpad |
+------+--------------------------------------+
| 1    | sm_dma write data out                |
+------+--------------------------------------+
| 2-5  | sm_mac                               |
+------+--------------------------------------+
| 6    | sm_bconv tile reads                  |
+------+--------------------------------------+
| 7    | sm_bconv tile writes (sm_bconv_wr)   |
+------+--------------------------------------+

The arbiter grants at most one port per bank and cycle, round robin among the
ports that request the bank. While ``ntt_own`` is high the group of
``ntt_slot`` (``ntt_slot / 2``) and group 7 belong to sm_ntt and no client is
granted a bank in them.

sm_ntt drives ``BUTTERFLIES/4`` lanes, each reading one word and writing one
word per cycle. A lane's read at cycle t addresses word ``rd_word`` of the slot
half ``ntt_slot % 2`` in the NTT's own group, or in group 7 when ``rd_alt`` is
set, and its data returns at t + 3. A write at cycle t reaches its bank at
t + 1. sm_ntt guarantees that no two of its accesses meet on one bank in a
cycle, and the scratchpad checker asserts it. ``ntt_own`` is raised no later
than the first access and held through the cycle of the last write.

Mapping
~~~~~~~

Slot s lives in group ``s / 2``, half ``s % 2``. Word w of a slot sits in bank
``spad_bank(w)`` of the group, the XOR of w's 2-bit digits, at row
``{s % 2, w >> 2}``. Words that differ in one bit position land in different
banks, and so do the four words ``w, w ^ 2^a, w ^ 2^b, w ^ 2^a ^ 2^b`` when a
and b have different parity. An NTT stage therefore reads its four words per
cycle from four banks.

DMA transfers
~~~~~~~~~~~~~

A transfer moves ``words`` 256-bit words between memory at ``addr`` and a slot
starting at word ``word``. Port 0 belongs to sm_seq (LOAD, STORE) and port 1 to
sm_bconv (tiles). The tag is returned unchanged with the completion. sm_seq
tags a transfer with its direction and slot, and sm_bconv with its tile buffer.
A port accepts transfers back to back and they may complete in any order,
identified by their tag. A read transfer completes (``x_rd_done``) once the
last of its words has been accepted by the scratchpad, and not when its last
beat arrives, because a beat can wait for its bank. A write transfer completes
(``x_wr_done``) once every burst has its write response.

The descriptor port reads a 64-byte descriptor and returns its two words in
order on ``d_rdata``, then ``d_rd_done``. The record port writes one 32-byte
word and signals ``d_wr_done``. Both report an error response on ``d_*_err``.

``err_valid`` holds the first SLVERR or DECERR since ``err_clear`` with its
address, response and channel. It rises no later than the completion of the
failing transfer, and sm_seq waits three cycles after the last completion of a
command before it reports done. While ``abort`` is high sm_dma accepts no
transfer, drops transfers whose bursts are not yet issued, lets issued bursts
finish (issued write addresses still get all their data beats) and raises
``idle`` when nothing is outstanding. A transfer cut short by the abort does
not complete, and a unit must not wait for its completion during an abort. Once
an error is captured, sm_dma issues no new transfer burst until ``err_clear``,
because the output region must see no write after the error. The descriptor and
record port is not affected by ``abort`` or by a captured error.

Column passes
~~~~~~~~~~~~~

A column pass names its kind, the digit (MODUP), the set's directory index, log2
N and two memory bases. sm_bconv reads the directory word of the kind (word
``4 + digit`` for MODUP), then the block header, the input and output
constants, and the p and mu of every prime through prime-table port B.
Input limb j is at ``in_base + j LB`` and output limb m at ``out_base + m LB``.
For SCALE_A the diagonal input of output m is at ``in_base + (n + m) LB``.

The pass streams 32 tiles. Tile T of a limb is the ``N/256`` words starting at
word ``T N/256``, which is one 16-beat burst at N = 2^12. Input tiles are
loaded into buffers in slots 10 and 11 and output tiles are stored from buffers
in slots 12 and 13, as described under Tile buffers in the base converter
section.

sm_seq and sm_cmd
~~~~~~~~~~~~~~~~~

sm_cmd hands sm_seq one command at a time and writes its record when sm_seq
reports the status. sm_cmd pulses ``dma_err_clear`` when it starts a descriptor
fetch, and copies the captured error into the record. The prime table ports
return an entry one cycle after its index. The constant RAM port returns a word
two cycles after the request.

Scratchpad (sm_spad)
--------------------

The scratchpad holds 32 banks of 256-bit words, ``2^LOGN_MAX / 16`` rows deep
(1,024 at the default), behind ``sm_ram_sp``. Group g is banks
``4g`` to ``4g + 3``, and each group is one ``sm_spad_group``. The eight
groups are the same module, so the layout can place one block eight times.
sm_spad decodes the slot and word of every client request and NTT lane access
into a group, a bank of the group and a row, and hands each group only the
requests and lane accesses that fall in it.

Each bank has its own round-robin arbiter (``sm_spad_arb``) over the client
ports, whose pointer moves past the last port granted. The grant is
combinational and leaves the group, and sm_spad forms a port's ``ready`` as
the OR of its grants over all 32 banks. A request to a group owned by sm_ntt
is masked in sm_spad before it reaches the group, and the NTT lanes write the
bank input registers directly, without arbitration.

=================== ==========================================================
Module              Contents
=================== ==========================================================
``sm_spad``         Group, bank and row decode, NTT ownership mask, requests
                    and lane hits per group, ``c_req_ready``, read return
                    registers, 8:1 group select, output registers
``sm_spad_group``   Four ``sm_spad_arb``, bank input select and registers,
                    four ``sm_ram_sp``, a combinational 4:1 bank select per
                    client port and NTT lane
=================== ==========================================================

Read data leaves a group without a register. sm_spad keeps the bank of every
read for two cycles, returns its low two bits to all groups as the bank
select, and picks the group with the high three bits into its output register.
The checker ``sm_spad_chk`` is bound to sm_spad, which forms requests only per
group, so it decodes the bank request of every port itself and checks the
grants against that.

The number of client ports is the parameter ``CLIENTS``. sm_top has eight, as
listed under Scratchpad ports, and sm_rot_top has nine, with sm_auto on port 8
(``PORT_AUTO``). Every arbiter is ``CLIENTS`` requests wide, so a waiting port
sees at most ``CLIENTS - 1`` other grants before its own. The unit bench runs
the nine-port build as well as the three builds with eight.

===== ============================================================
Cycle Client read accepted at t
===== ============================================================
t     Arbitration and grant in the group, ``ready`` high
t + 1 Bank input register (enable, write, row, data), RAM access
t + 2 RAM data out, bank select in the group, group select
t + 3 Output register in sm_spad, ``c_rd_valid``
===== ============================================================

For example, word 1234 of slot 5 sits in group 2. The 2-bit digits of 1234 are
2, 0, 1, 3, 0 and 1 from the bottom, whose XOR is 1. The word is in bank 1 of
the group (bank 9 overall) at row ``{1, 1234 >> 2}``, which is row 820 at
``LOGN_MAX`` = 14.

The four words of an NTT stage follow the same rule. Stage 4 of a forward
transform at N = 2^14 has 16 groups of butterflies with ``t = 512``
coefficients, which is 64 words. In its second read cycle the four lanes read
these words of the source slot:

==== ==== ============ ==== ==== ==================================
Lane Word 2-bit digits Bank Row  Butterfly input
==== ==== ============ ==== ==== ==================================
0    1    1            1    0    upper, pair 1
1    65   1, 0, 0, 1   0    16   lower, pair 1 (``w + t/8``)
2    33   1, 0, 2      3    8    upper, pair 2 (``w + t/16``)
3    97   1, 0, 2, 1   2    24   lower, pair 2
==== ==== ============ ==== ==== ==================================

The words differ in bits 6 and 5, which have different parity, and they fall
in four banks. All 16 butterflies of the cycle share the twiddle of group 0,
``psi^brv(16)``. Ten cycles later the results go to the same word indices in
group 7, in the same banks.

NTT (sm_ntt)
------------

sm_ntt transforms one slot in place. Its 16 butterflies work on four words per
cycle, one per lane. A transfer reads every word of the limb once from one
group and writes it to the other, and the pass alternates between the slot's
group and group 7, so that a bank does only reads or only writes within a
transfer. The control in ``sm_ntt`` decodes each transfer with ``sm_ntt_geom``,
generates addresses with ``sm_ntt_addr``, and drives the butterfly array of
``sm_ntt_datapath`` with twiddles from ``sm_ntt_twiddle``, whose seeds
``sm_ntt_seed`` computes one stage ahead.

Transfers
~~~~~~~~~

At even log2 N the pass has log2 N transfers, one per stage. Even transfers
read the group of the slot and odd ones read group 7. After an even number of
transfers the result is back in the source slot. At odd log2 N the two in-word
stages with t = 2 and t = 1 are fused into one transfer, which gives
log2 N - 1 transfers. The forward pass runs the fused pair last and the inverse
pass first.

Stages with ``t >= 8`` coefficients are pair stages. A butterfly combines the
same coefficient of words w and ``w + t/8``. Lanes 0 and 1 take one word pair
and lanes 2 and 3 a second pair, either in the same group at distance ``t/16``
words, or, when ``t = 8``, in the next group. Stages with t = 4, 2 and 1 are
in-word stages, where each lane reads one word and its four butterflies work
inside it. Groups of butterflies are visited in bit-reversed order. In a pair
stage the group field of the word index is the bit-reversed high part of the
read counter, and in an in-word stage the four lanes read the words
``brv(4c + lane)`` of cycle c. A fused transfer reads on every other cycle.

Butterfly and latency
~~~~~~~~~~~~~~~~~~~~~

``sm_ntt_butterfly`` has one Barrett multiplier and takes five cycles in both
directions. Cooley-Tukey multiplies the lower input first (four cycles) and then
forms ``U + V`` and ``U - V`` (one cycle). Gentleman-Sande forms the sum and
difference first (one cycle) and then multiplies the difference (four cycles),
while the sum waits in a four-cycle delay line. The read-to-write latency of a
lane is 10 cycles:

======== ===================================================================
Cycles   Step
======== ===================================================================
0        Read request (``spad_rd_en``)
1 to 3   Scratchpad, data at the lane at 3
4        Input register, operand routing by stage
5 to 9   Butterfly
10       Write register, routing back into words, write request
======== ===================================================================

Pair stages of the 4-butterfly build take the two words of a pair in
consecutive cycles and write 12 cycles after the read. A fused transfer sends
every word through the butterflies twice. The first-stage results come back to
the inputs five cycles later, in the cycles left free by the half-rate reads,
and are written 15 cycles after the read.

A stage starts its first read only after the last write of the previous stage,
because it reads what that stage wrote. The control counts cycles since the
last read and starts the next stage when its first read will fall one cycle
after that last write. Consecutive stages are therefore separated by a bubble
equal to the latency, 10 cycles after a normal transfer and 15 after a fused
one. At N = 2^14 a stage is 512 read cycles, so the bubble costs 2 %.

Twiddle generation
~~~~~~~~~~~~~~~~~~

We visit the groups of a stage in bit-reversed order because their twiddles
then form a geometric sequence. For forward stage s (``m = 2^s``) the group
visited k-th is ``i = brv_s(k)``, and its twiddle is

.. code-block:: text

   psi^brv(m + i) = psi^(N / 2m) * (psi^(N / m))^k = A r^k

with ``A = T[log2 N - 1 - s]`` and ``r = T[log2 N - s]``, where
``T[i] = root^(2^i)``. The inverse is the same with psi^-1. Each butterfly has
a generator multiplier in ``sm_ntt_twiddle``, and its twiddle costs one
multiply per cycle and no table.

A chain through a four-stage multiplier produces a value every four cycles.
Each multiplier therefore runs four interleaved chains, one per pipeline slot,
with ``T(c) = T(c - 4) F``. A stage starts with eight warm-up cycles. In the
first four the multiplier turns the seed A into ``A, A x1, A, A x1``, and in
the next four into ``A, A x1, A x2, A x1 x2``. With ``rho`` the ratio per read
cycle, a group that changes every cycle uses ``x1 = rho``, ``x2 = rho^2`` and
``F = rho^4``. A group that lasts two cycles uses ``x1 = 1``, ``x2 = rho`` and
``F = rho^2``, one that lasts four cycles uses ``F = rho``, and a longer group
multiplies by F only in the cycles where ``count & gate_mask`` is zero and by 1
otherwise. In pair stages rho is r. In in-word stages the four lanes cover four
consecutive groups, so rho is ``r^4``, lane q starts from ``A r^q``, and the
butterflies inside a word that belong to later groups of the word multiply
their seed by ``T[log2 N - 1]``, ``T[log2 N - 2]`` or their product. In a fused
transfer the even slots run the chains of the first stage and the odd slots
those of the second, which are needed five cycles later and hold their values
for one extra round.

Seed engine
~~~~~~~~~~~

``sm_ntt_seed`` has a Barrett multiplier, a register file of 23 words and a
pending bit per register that holds an operation back until its operands are
written. When a pass is accepted it squares the root into the table ``T[0]`` to
``T[log2 N - 1]``. The squarings depend on each other and take six cycles each.
A pass that finds sm_ntt idle therefore starts its first stage about 80 cycles
after acceptance at log2 N = 12. For every stage it then runs a program of up
to 30 operations that computes the powers ``r^2`` to ``r^16``, the lane
offsets, the 16 chain bases and the step values ``x1``, ``x2`` and F. A fused
transfer runs the program twice, into two banks of bases. The engine holds one
stage of seeds, which the control releases in the last warm-up cycle of the
stage that uses them, and then computes the next stage's while that stage runs.

``sm_ntt_seed`` keeps the sequencing, the pending bits and the multiplier.
``sm_ntt_seed_decode`` turns the program counter and the stage geometry into
the operation (two sources, a destination and whether the slot is needed), and
``sm_ntt_seed_file`` holds the register file and the seed registers that the
twiddle generator reads. The register and destination numbers are in
``sm_ntt_seed.vh``.

The seeds are released in the eighth cycle of a stage, and a stage stays active
until then even when its reads have ended. Otherwise the seeds would still be
offered and the control would start the same stage again. At supported sizes
the shortest stage reads for 128 cycles (N = 2^12, 16 butterflies) and ends
with its last read. Below N = 2^6 with four butterflies (2^7 with eight and 2^8
with sixteen) a stage reads for fewer than eight cycles, down to a single cycle
at N = 2^5 with sixteen. The next stage then waits for the seed engine, which
needs a few dozen cycles per stage. These passes are slow but correct. At
N = 2^5 a pass takes between 105 and 265 cycles with four to sixteen butterflies
(sm_ntt unit bench, ``make test-unit``). sm_seq refuses every log2 N below 12
(bad parameter set), so only the unit bench and the formal bank proofs run
these sizes.

The first forward stage and the last inverse stage have a single group and use
a constant twiddle instead of the generator. The inverse folds ``N^-1`` into
that last stage. Its constant is ``T[log2 N - 1] N^-1``, which scales the
difference, and the generator multipliers, idle otherwise, multiply the sums by
``N^-1`` in four cycles, in step with the butterfly's delay line. No separate
scaling pass is needed.

Pass overlap and ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~

The seed engine returns to idle once it has prepared the last stage of the
running pass, early in the second-to-last stage, and then accepts the next
pass. Its root table and first seeds are ready before the last stage ends, and
the next pass follows with the ordinary bubble. ``spad_own`` is held by a count
of open passes, raised at the first read of a pass and lowered after its last
write. The first read of the next pass comes one cycle after the last write of
the running one, so ownership continues while ``spad_slot`` changes to the new
slot.

On ``abort`` sm_ntt clears the stage control, the write pipeline and the seed
engine at once, and raises ``idle`` when the reads still in the scratchpad have
returned.

A pass of 16 butterflies takes ``log2 N (N/32 + 10)`` cycles at even log2 N,
14 x 522 at N = 2^14. The sm_ntt unit bench (``make test-unit``)
reports back-to-back passes of 7,308 cycles at N = 2^14 (1.020 times
``N/2 log2 N / 16``), 3,452 at 2^13 (1.037) and 1,656 at 2^12 (1.078), in both
directions.

Multiply-accumulate (sm_mac)
----------------------------

sm_mac runs one TENSOR, KEYIP or FINISH pass at a time on scratchpad ports 2
to 5. Each port has an ``sm_mac_port``, which walks a read sequence over
the words of the pass and takes the writes that ``sm_mac_core`` hands back.
The core pops one word from each port that the current step needs, multiplies
in its lanes, sums the products of a word without reduction and reduces each
finished sum once. The pass is done when the count of
accepted writes reaches its total (3, 2 or 1 per word).

========= ================================ ================================
Port      Reads per word                   Writes per word
========= ================================ ================================
TENSOR    a0, a1, b0, b1 on ports 0 to 3   c0, c1, c2 on ports 0, 1, 2
KEYIP     ext, key0, key1 on ports 0 to 2  acc0, acc1 on port 3, or with
          (digit 0, then digit 1), acc0    ``acc_in`` on ports 0, 1 for even
          and acc1 on port 3 with          words and 2, 3 for odd words
          ``acc_in``
FINISH    acc, conv, c' on ports 0 to 2    out on port 3
========= ================================ ================================

A FINISH pass with ``pass_skip_c`` set has no c'. Port 2 then issues no read,
and sm_mac hands the core a zero word in its place, so the result is
``(acc + H - conv) P_INV mod p``. The rotation engine sets the flag for the
FINISH of acc1, and sm_top ties it low. sm_mac ignores the flag for other
operations. With the parameter ``ROTATION`` set, sm_mac has no TENSOR (the
rotation engine never issues one). The Karatsuba pre-adds and the TENSOR
operand and sum paths are then left out, while KEYIP and FINISH work as
described here.

A port holds its request in a register until it is granted and gives writes
priority over reads. Returning data goes into an eight-word queue, and a read
is issued only while the queue has room for it and for all reads in flight.
The ports therefore run ahead of the core independently and absorb bank
conflicts.
The writes of an acc_in KEYIP alternate between port pairs so that port 3,
which also reads the old accumulators, is not the bottleneck. A TENSOR word and
a two-digit KEYIP word each cost two cycles on the busiest port, and a FINISH
word one.

Lanes and lazy sums
~~~~~~~~~~~~~~~~~~~

The core has ``2 * BUTTERFLIES`` lanes in ``BUTTERFLIES / 4`` groups of eight
(``sm_mac_lanes``), one lane per coefficient of a word. Each lane is an
``sm_mac_lane``, a 32x32 multiply between registered operands and a registered
64-bit product, and nothing follows the multiply in its stage. The eight lanes
of a group share their load enables. The lane is a module of its own so that
the layout can build it once as a block and place it for every lane. All three
operations use the same lanes, and in a phase product j runs on group
``j mod G``, with G the number of groups.

========= =============================== ================================ ===============
Operation Products per word               Sums                             Largest sum
========= =============================== ================================ ===============
TENSOR    ``a0 b0``, ``a1 b1``,           ``c0``, ``c1 = x - c0 - c2``,    ``2 p^2`` (c1)
          ``x = (a0 + a1)(b0 + b1)``      ``c2``
KEYIP     ``ext key0`` and ``ext key1``   acc0, acc1, each with the old    ``2 p^2 + p``
          per digit                       accumulator (``acc_in``)
FINISH    ``(acc + H - conv) P_INV``      ``out = product + c'``           ``p^2 + p``
========= =============================== ================================ ===============

Residues are below 2^31, so ``a0 + a1`` and ``b0 + b1`` fit 32 bits and we form
them without reduction. Then ``x - c0 - c2 = a0 b1 + a1 b0`` exactly.
``sm_mac_acc`` holds three word sums of 64 bits per coefficient, which covers
all rows of the table. A beat adds its products and its addend (the old
accumulator word or c') through a carry-save stage and one 64-bit
carry-propagate add. The c1 sum takes x with the c0 and c2 products of the same
beat negated. A partial c1 can therefore be negative in two's complement, while
the finished one is exact. The first beat of a word starts every sum afresh.

KEYIP at 16 butterflies puts digit 0 on groups 0 and 1 and digit 1 on groups 2
and 3, one step per digit. With 8 butterflies TENSOR takes two phases per word
and KEYIP one per step. With 4 butterflies TENSOR takes three phases and KEYIP
two per step.

Reduction
~~~~~~~~~

The beat that adds the last term of a sum closes it, and the sum then waits in
its accumulator for a reducer. Two ``sm_mac_red`` groups (one at 4 butterflies)
each take one closed word per cycle, lowest sum first, and tag it with its sum
and word index. A new beat enters the sums only when all closed words leave
in that cycle, and a sum cannot be overwritten before it is taken. A TENSOR word
closes three sums, which the two groups take in two cycles, the same time the
ports need for the word.

A reducer first folds the sum below 2^62, the input range of ``sm_modred``.
With ``x = t 2^62 + y`` and ``t = x[63:62]``, it forms ``y + F_t`` and
``y + F_t - p`` side by side, where ``F_t = t 2^62 mod p``, and takes the
second when bit 62 of the first is set. The result is below 2^62 and is reduced
by the three Barrett stages of ``sm_modred``. ``F_1 = 2^62 mod p`` equals
``-(p mu) mod 2^32`` because ``mu = floor(2^62 / p)``. The core computes it and
``F_2``, ``F_3`` in the five cycles after a pass is accepted, which is well
before the first sum closes.

Core pipeline
~~~~~~~~~~~~~

====== ======================================================================
Stage  Content
====== ======================================================================
0      Pop the operands of one step, once per phase
1      TENSOR ``a0 + a1`` and ``b0 + b1``, FINISH ``acc + H``, on the queue
       heads
2      FINISH subtracts conv, operands of the phase into ``sm_mac_lane``
3      Lane products, registered in ``sm_mac_lane``
4      Lazy sums in ``sm_mac_acc``
5      Fold below 2^62 in ``sm_mac_red``
6 to 8 Barrett stages 2 to 4 of ``sm_modred``
9      Output registers in ``sm_mac_out``, one per reducer group
====== ======================================================================

The reducers and the output registers advance together and stop only when a
result meets an output register that still holds a write its port queue cannot
take. Stages 0 to 4 stop with them, and also when a beat would change a sum
that is still waiting for a reducer.

On ``abort`` the ports stop issuing, a held request waits for its grant, and
the reads in flight return. Then the queues and the core are reset together and
``idle`` rises.

Rates
~~~~~

The sm_mac unit bench (``dv/unit/mac/run.sh``, part of ``make test``) prints
the rate of every pass of its full-rate chain at N = 2^12 (512 words) as the
cycles from acceptance to ``pass_done`` per scratchpad word, and fails a pass
that is slower than the port and lane counts allow. The previous datapath, with
24 Barrett multipliers for TENSOR and FINISH and 16 raw multipliers for KEYIP,
was measured with the same chain.

========================== =============== =============== ===============
Pass                       16 butterflies  8 butterflies   4 butterflies
========================== =============== =============== ===============
TENSOR                     2.035 (2.035)   2.035 (2.039)   3.035 (3.039)
KEYIP, two digits          2.037 (2.041)   2.037 (2.041)   4.035 (4.041)
KEYIP, two digits, acc_in  2.529 (2.533)   2.529 (2.533)   4.035 (4.039)
KEYIP, one digit           2.035 (2.039)   2.035 (2.039)   2.035 (2.041)
KEYIP, one digit, acc_in   2.527 (2.531)   2.527 (2.531)   4.035 (4.039)
FINISH                     1.035 (1.039)   1.035 (1.039)   1.035 (1.039)
========================== =============== =============== ===============

The figure in parentheses is the previous datapath. The ports set the rate at
8 and 16 butterflies, and the lanes at 4.

Base converter (sm_bconv and sm_scale)
--------------------------------------

sm_bconv runs one column pass at a time. ``sm_bconv_ctl`` reads the constants
of the pass, ``sm_bconv_tiles`` moves the tiles between memory and the tile
slots, and a pipeline of five parts converts them.

================== ============================================================
Part               Work
================== ============================================================
``sm_bconv_feed``  Reads tile words on scratchpad port 6
``sm_bconv_in``    Multiplies by ``pre_j`` and forms the estimate
``sm_bconv_array`` Multiplies and accumulates, one element per output prime
``sm_scale``       Applies the correction and reduces
``sm_bconv_wr``    Assembles output words and writes them on port 7
================== ============================================================

With ``BUTTERFLIES/4`` lanes (four at the default), four coefficients of one
input limb enter per cycle.

Pass set-up
~~~~~~~~~~~

``sm_bconv_ctl`` steps through the states below for every pass.

================= ==============================================================
State             Action
================= ==============================================================
``ST_IDLE``       Wait for a pass
``ST_DIR``        Read directory word ``kind`` or ``4 + digit``
``ST_DIR_WAIT``   Wait for the directory word, which gives the block index
``ST_HDR``        Read block words 0 to 15 with n, n' and the prime-table entries
``ST_HDR_WAIT``   Wait for the last header word, set the first tile addresses
``ST_TBL``        Read p, mu and HALF_P of every input, then every output, on
                  prime-table port B
``ST_CONST``      Read words 16 onward, ``pre_j`` and ``F_j`` into
                  ``sm_bconv_in``, ``C_m`` into ``sm_scale`` as ``y - C_m``,
                  ``M_jm`` into element m (for SCALE_A ``lambda_m`` as constant
                  n of element m)
``ST_CONST_WAIT`` Wait for the last constant to land
``ST_RUN``        Stream the tiles until all 32 are stored
================= ==============================================================

Tile loads start in ``ST_TBL``, and the first tiles arrive while the constants
load. A block of n inputs and n' outputs takes ``16 + 4n + n'(n + 1)`` reads at
one per cycle.

Tile buffers
~~~~~~~~~~~~

A tile buffer holds one tile of every limb that a pass loads (the steps) or
stores (n'), limb j at word ``j N/256`` of the buffer. Its size is rounded up
to a power of two, ``2^s`` words with ``s = ceil(log2 limbs) + log2 N - 8``.
Buffer b lies in slot ``10 + b % 2`` (input) or ``12 + b % 2`` (output),
starting at word ``(b / 2) 2^s``. A slot holds ``N_max/8`` words, and a
direction gets ``2^(log2 N_max - 2 - s)`` buffers, at least two and at most 16.
Tile T uses buffer ``T mod count``. At the default build, for example:

================================ ===== ===== ============= ==============
Pass                             Steps n'    Input buffers Output buffers
================================ ===== ===== ============= ==============
LIFT, N = 2^14, l = 8            8     10    8             4
SCALE_A, N = 2^14, l = 8, k = 10 18    10    2             4
MODUP, N = 2^14, digit of 4      4     12    16            4
LIFT, N = 2^12, l = 8            8     10    16            16
PCONV, N = 2^12, l = 1           1     1     16            16
================================ ===== ===== ============= ==============

``sm_bconv_tiles`` issues one transfer per tile and limb on DMA port 1, stores
before loads, and loads up to one buffer count ahead of the last tile fully read
by the feed. It counts read completions per input buffer and write completions
per output buffer, by the buffer index in the tag. Tile T is converted once all
its input limbs have arrived and its output buffer is free, which means every
store of tile ``T - count`` has its write response. When the writer has put the
last word of a tile into the scratchpad, the stores of its n' limbs are queued.
The pass is done after the stores of all 32 tiles have completed.

The buffer count has to cover the memory latency. With one input limb at
N = 2^12 a tile is converted in 32 cycles, while its load takes over 300 cycles
against a 300-cycle memory. About ten tiles must therefore be in flight. An
output buffer is held for the conversion, the pipeline and the write responses,
about 400 cycles. With only two buffers per direction such passes ran at 19 to
57 % of their ideal rate.

Feed and input stage
~~~~~~~~~~~~~~~~~~~~

A group is ``BUTTERFLIES/4`` coefficients of every input limb. The feed reads
one word per input limb and cycle, and the input stage keeps the slice of the
group. Each word is thus read once per slice. SCALE_A has ``l + k`` steps per
group, the others n.

========== ==================================================================
Stage      ``sm_bconv_in``
========== ==================================================================
I0         Slice select, prime constants of the step
I1         ``u = x + HALF_P`` mod p for PCONV
M1 to M4   ``y = u pre_j`` in ``sm_modmul`` (SCALE_A passes u in the tag)
Y          y on the bus to the elements
E1 to E4   The 96-bit term of the estimate (see Overflow estimate)
S          Accumulate S, and push v into a four-entry FIFO at the group end
========== ==================================================================

Processing elements
~~~~~~~~~~~~~~~~~~~

The array has ``2 L_MAX + 1`` elements (17), each with ``2 L_MAX`` constants
and one multiplier per lane. The bus is registered twice on its way to the
elements, which balances it against the estimate path. An element selects its
constant, multiplies in the next stage (62-bit product, registered), and
accumulates in the stage after. At the end of a group every element loads its
sum into a result chain that shifts two elements per cycle towards sm_scale,
so outputs ``2k`` and ``2k + 1`` leave together and the chain drains in
``ceil(n'/2)`` cycles. When n' is large against the step count (``ceil(n'/2)``
above the steps), the feed leaves a gap between groups so that the chain can
drain.

sm_scale takes each pair with the estimate of its group, fetches the
constants of both outputs (one cycle), and runs two ``sm_scale_red`` reducers
of five stages. ``sm_bconv_wr`` keeps the slices that do not end a word per
output, pushes completed words of outputs 2k and 2k + 1 together into a
32-entry FIFO, and writes them one at a time to word ``(m N/256) + w`` of the
output tile buffer. The FIFO keeps its entries in register-file macros
through ``sm_ram_fifo``, whose outputs behave as those of a FIFO in flops. The
feed only starts a group that completes words when the FIFO has ``ceil(n'/2)``
free entries. These credits must cover the loop from a group start through the
pipeline to the FIFO pop, about 40 cycles, during which a pass with ``ceil(n'/2)`` equal to the steps (MODUP with a digit of 4 at
l = 8) keeps port 7 busy every cycle. With 16 entries that pass ran at 77 % of
its ideal rate.

A conversion therefore takes about ``N/4 max(steps, ceil(n'/2))`` cycles at
four lanes, for example 32,768 cycles for the LIFT of one polynomial at
N = 2^14 and l = 8.

Column-pass rates
~~~~~~~~~~~~~~~~~

The sm_bconv unit bench prints the rate of every pass it runs, the ideal time
``N/4 max(steps, ceil(n'/2))`` divided by the measured time. The figures below
come from its runs with seed 11 (``make test-unit``), with a fixed 300-cycle
memory and scratchpad and DMA ports that are always ready. The streaming rate
counts the cycles from the first to the last tile read, and the pass rate the
whole pass from its acceptance to ``pass_done``. The "before" column was
measured with the same bench on the design with two tile buffers per direction
and a 16-entry output FIFO.

======================== ======= ========== ========== ==========
Pass (n to n')           Ideal   Stream     Stream     Pass
                         cycles  before     now        now
======================== ======= ========== ========== ==========
N = 2^14, l = 8, k = 10, dnum = 2
-----------------------------------------------------------------
LIFT (8 to 10)           32,768  99.8 %     100.0 %    97.9 %
SCALE_A (18 to 10)       73,728  99.9 %     100.0 %    99.1 %
SCALE_B (10 to 8)        40,960  99.8 %     100.0 %    98.4 %
MODUP (4 to 12)          24,576  77.4 %     100.0 %    97.3 %
PCONV (4 to 8)           16,384  91.4 %     100.0 %    96.0 %
N = 2^12, l = 8, k = 10, dnum = 3
-----------------------------------------------------------------
LIFT (8 to 10)            8,192  85.2 %     100.0 %    92.3 %
SCALE_A (18 to 10)       18,432  99.7 %     100.0 %    96.4 %
SCALE_B (10 to 8)        10,240  96.3 %     100.0 %    93.7 %
MODUP (3 to 11)           6,144  66.5 %     100.0 %    90.0 %
PCONV (3 to 8)            4,096  54.9 %     100.0 %    85.9 %
N = 2^12, l = 1, k = 3
-----------------------------------------------------------------
LIFT (1 to 3)             2,048  33.7 %     100.0 %    75.6 %
SCALE_A (4 to 3)          4,096  56.9 %     100.0 %    86.0 %
SCALE_B (3 to 1)          3,072  46.7 %     100.0 %    82.3 %
MODUP (1 to 2)            1,024  18.6 %     100.0 %    60.8 %
PCONV (1 to 1)            1,024  18.6 %     100.0 %    60.9 %
======================== ======= ========== ========== ==========

Every pass now streams at its ideal rate. The whole pass is about 660 to 700
cycles longer, because a pass first loads its constants (``16 + 4n + n'(n + 1)``
reads), its first tile arrives one memory latency after the load is issued, and
it is done only when the stores of its last tile have their write responses.
This fixed cost weighs on short passes (PCONV at l = 1 and N = 2^12 runs at
61 %) and is 1 to 4 % at N = 2^14. Removing it would need the next pass to load
its constants and first tiles while the previous one drains, which sm_bconv
does not do. Note that the bench models the memory latency but not the
bandwidth of the AXI port, and that at the top level port 7 can lose cycles to
bank conflicts.

On ``abort`` the pass control, the tile transfers and every pipeline stage are
cleared at once, and a transfer request on DMA port 1 is withdrawn, which
sm_dma allows during an abort. A tile read or write that is waiting for its
bank stays up unchanged until it is granted, because a scratchpad client must
hold its request. The feed and the writer FIFO are cleared in the cycle of that
grant. ``idle`` rises when no scratchpad request is up and the reads in flight
on port 6 have returned, at most five cycles after the last grant.

Rotation build
~~~~~~~~~~~~~~

The rotation engine builds sm_bconv and sm_scale with ``ROTATION = 1``, and
the default of 0 gives the converter described above. The rotation engine only
runs MODUP and PCONV, so the build leaves out what LIFT, SCALE_A and SCALE_B
need:

=========================== =============== ================
Resource                    Default build   ``ROTATION = 1``
=========================== =============== ================
Elements                    ``2 L_MAX + 1`` ``2 L_MAX``
Constants per element       ``2 L_MAX``     ``L_MAX``
Inputs                      ``2 L_MAX``     ``L_MAX``
Estimate v per lane         36 bits         5 bits
Raw inputs and r of SCALE_A yes             no
=========================== =============== ================

MODUP still writes all ``l + alpha`` limbs of a digit, its own primes
included, so the elements must cover ``2 L_MAX`` outputs. At l = 8 and dnum = 1
a digit has eight primes, and its MODUP converts 8 inputs to 16 outputs. PCONV
converts alpha P limbs to l outputs. Both have at most ``L_MAX`` inputs, whose
terms ``y_j F_j / 2^32`` are below ``2^64``, so S has an integer part below n
and v fits five bits. Only SCALE_A, whose terms reach ``x_i 2^64``, needs the
36 bits.

At the layout build (``BUTTERFLIES = 4``, ``LOGN_MAX = 12``, ``L_MAX = 2``),
sm_bconv has 195,736 cells with ``ROTATION = 1`` against 226,513 with 0
(``syn/run_synth.sh -t sm_bconv -G BUTTERFLIES=4 -G LOGN_MAX=12 -G L_MAX=2
-G ROTATION=1 -a``, and the same with 0). The input stage loses most, from
74,125 cells to 62,261.

A pass of a kind that the build leaves out (LIFT, SCALE_A, SCALE_B, or the
unused codes 5 to 7) is accepted and raises ``pass_done`` in the next cycle. It
reads no constant, moves no tile and writes nothing, so its output limbs keep
what they held. The rotation sequencer never issues such a pass, and the
checker of sm_bconv asserts that it ends this way.

DMA (sm_dma)
------------

sm_dma has a read engine and a write engine with the same front end. Each
engine has a two-entry transfer queue per port (``sm_dma_gen``). A port is
ready when the queue of the offered direction has room, and a store does not
wait behind loads. The splitter at the head of each queue cuts the transfer
into INCR bursts of ``min(16, beats left, beats to the next 4 KiB page)``. It
computes the next length in the cycle after a load or a take. A port therefore
offers a burst at most every other cycle, which is far more than a 16-beat
burst needs. For example, a 20-word transfer that starts 256 bytes before a
page boundary becomes bursts of 8 and 12 beats, while a LOAD at N = 2^12
becomes 32 bursts of 16 beats.

Issue, IDs and contexts
~~~~~~~~~~~~~~~~~~~~~~~

The bursts of port 0, port 1 and sm_cmd (descriptor fetch or record write) meet
at one issue point with a three-way round robin. A burst is issued when an ID
is free and the address queue (two entries) has room, a write burst also needs
room in the job queue (four entries), and the first burst of a transfer needs a
free transfer-table entry. It takes the lowest free ID of the 32-ID pool, so at
most 32 bursts are in flight per direction. The ID indexes a context that says
where the burst's data goes.

======= ====================================================================
Engine  Context per ID
======= ====================================================================
Read    descriptor or transfer, slot, next word index, half-word flag
        (128-bit bus), transfer-table entry, burst address
Write   record or transfer, transfer-table entry, burst address
======= ====================================================================

A read ID is freed when its last beat is captured and a write ID when its
response is captured. A new burst cannot take the ID of a beat still being
looked up, because the ID only becomes free in the following cycle.

Read path
~~~~~~~~~

``rready`` is registered and follows a credit count of the eight-word queue in
front of scratchpad port 0. Every accepted beat holds a credit until it is
known not to need a queue word (descriptor beats and low halves) or its word
has left the queue. A beat is captured in stage R0, looked up in its context
in R1, where the word index advances and the error response is reported, and
assembled in R2. Transfer words go into the queue with their slot, word and
table entry, and descriptor words go to sm_cmd. The burst retires when its
last word is accepted by the scratchpad.

Write path
~~~~~~~~~~

A write burst places its address on the AW queue and its word list on the job
queue in the same cycle. The job queue drives reads on scratchpad port 1 one
word per cycle, a record taking its word from a register instead, and the words
fill an eight-word W queue in job order. A word takes a W-queue credit when its
read is requested, and returning data always finds room. Beats leave in AW
order. The first beat of a burst may leave as soon as its address is queued,
before the address handshake, because AXI does not let WVALID wait for AWREADY.
Responses come back in any order, are captured in one stage, and retire their
burst by ID.

128-bit packing
~~~~~~~~~~~~~~~

On a 128-bit bus a word is two beats, low half first, and a transfer counts
twice its words in beats. The read engine toggles a half flag per beat in the
ID's context and keeps the low half in a 32 x 128 RAM indexed by ID until the
high half of the same ID arrives, which also works when bursts interleave. The
write engine sends the low then the high half of each W-queue word and pops the
word after the high beat. A descriptor is four beats and a record two.

Transfer table and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine has a 32-entry transfer table (``sm_dma_xtab``). The first burst of
a transfer opens the lowest free entry with the port and tag. The entry counts
bursts issued but not retired, and marks when the last burst has been issued.
A transfer completes when its last outstanding burst retires after its last
burst was issued, with a pulse of ``x_rd_done`` or ``x_wr_done`` and the tag on
the port's lines, and the entry closes when the count is zero. Read bursts
retire when their last word is accepted by the scratchpad and write bursts on
their response.

The first error response since ``err_clear`` is captured with the burst address
from the context, read before write in the same cycle. On ``abort`` the
transfer queues drain without issuing, and a transfer whose first burst has
gone out is marked dropped. Its entry closes without a completion once the
issued bursts have retired.

Sequencer (sm_seq)
------------------

sm_seq takes one command at a time. Its state machine latches the command and
the parameter set, checks it (Parameter-set validation in ``interface.rst``),
splits the digits, lays out the workspace and runs the program.

============= ===============================================================
State         Action
============= ===============================================================
``S_IDLE``    Wait for a command from sm_cmd
``S_LATCH``   Latch CFG, T, BASES and CONSTS of the set and ``WS_BASE``
``S_CHECK``   Field and alignment checks, BAD_PARAM to ``S_CPL``
``S_DIVIDE``  Digit split by repeated subtraction
``S_CHECK_P`` P run and directory end, BAD_PARAM to ``S_CPL``
``S_LAYOUT``  Region starts of the workspace
``S_START``   Clear the scoreboard and ready bits, restart the expander
``S_RUN``     Expand and issue until the program ends, the queues are empty
              and no pass, LOAD or STORE is in flight
``S_SETTLE``  Three cycles for an error still on its way to ``err_valid``,
              then DONE to ``S_CPL``
``S_ABORT``   ``abort`` high until every unit and sm_dma are idle
``S_FLUSH``   Flush queues, scoreboard and ready bits, AXI_ERROR to ``S_CPL``
``S_CPL``     Offer the status to sm_cmd
============= ===============================================================

The rotation build adds ``S_GALOIS`` between ``S_LAYOUT`` and ``S_START``,
described under Rotation build below.

Expander
~~~~~~~~

``sm_seq_expand`` walks the 85-word ROM of ``sm_seq_rom`` (58 words in the
rotation build). A 26-bit
micro-instruction has a control kind (3 bits), a condition (4), a pass template
(5), an argument (2), a loop counter (2), a loop bound (3) and a target (7).

======== ====================================================================
Kind     Action
======== ====================================================================
PASS     Issue the template when its condition holds, otherwise skip it
SKIP     Jump to the target unless the condition holds
LOOP     Clear a counter (index, chunk, digit or poly)
NEXT     Increment the counter and jump back to the target while below the
         bound (``l + k + 1``, ``l + alpha + 1``, dnum, chunks, digits of
         the chunk, or l in the rotation build)
END      Stop
======== ====================================================================

The 19 templates of the multiply program name the pass and its operands
relative to the loop counters, and the rotation build adds three (ALOAD, AUTO
and ASTORE).
Lagging templates (INTT, STORE, FINISH and their loads) use index j - 1 and
the look-ahead loads j + 1. Control words take one cycle each and never wait. A
pass goes through three registered stages: capture of the template and
counters, decode into unit, slots, prime entry, slot masks and limb references
(``sm_seq_decode``), and address generation, where the limb index becomes
``base + limb 4N``.

Queues and issue
~~~~~~~~~~~~~~~~

``sm_seq_issue`` appends each pass to the queue of its unit: NTT (8 entries),
MAC (4), LOAD (8), STORE (8) and column (4). Each queue is a FIFO in program
order with a head register (``sm_seq_queue``). The head's dependency test is
registered and kept until the unit takes the pass, which is safe because the
counts it looks at only move towards completion. NTT and MAC heads read their
p, mu, root (psi or psi^-1 by direction), N^-1, HALF_P and P_INV through
prime-table port A when they load, the NTT head first. LOAD and STORE share DMA
port 0 in ``sm_seq_xfer``, with a round robin that holds its choice until the
transfer is accepted. They move whole limbs from word 0 and tag the transfer
with ``{store, 000, slot}``.

``sm_seq_retire`` keeps the passes in flight in three four-entry FIFOs (NTT,
MAC, column), which retire in order on ``pass_done``. LOAD and STORE keep a
busy bit per slot in ``sm_seq_xfer`` and retire by the slot in the completion
tag. ``sm_seq_retire`` turns every completion into the writer and reader counts
of the scoreboard and the ready-bit updates below.

Scoreboard
~~~~~~~~~~

``sm_seq_sb`` keeps four 6-bit counters per data slot (0 to 9): writers
appended, readers appended, writers completed and readers completed. NTT, LOAD
and the MAC outputs are writers, STORE and the MAC inputs readers, and a slot
that a MAC pass both reads and writes counts as written. A pass copies the
appended counts of its slots when it is appended, before counting itself. A
reader may start when the completed writers equal its copy, and a writer when
both completed counts equal its copies. Writers of a slot complete in order and
no reader can complete past a later writer. Equality is therefore the whole
test, and the counters may wrap.

For example, TENSOR of index 0 copies a writer count of 2 for slot 0 (LOAD and
NTT of a0) and waits until both have completed. INTT c0 of index 0 copies a
writer count of 3 for slot 2 (LOAD a1, NTT a1 and TENSOR) and waits for
TENSOR to finish.

Workspace ready bits
~~~~~~~~~~~~~~~~~~~~

``sm_seq_ready`` holds a ready bit per workspace limb (256), cleared at command
start. A STORE to the workspace sets the bit of its limb when its write
completes, and a column pass sets its whole output range when it is done, which
is after all its write responses. A LOAD from the workspace waits for the bit
of its limb, and a column pass for all bits of its input range. Because each
workspace limb is written once per command, no pass needs to wait before
writing one.

Rotation build
~~~~~~~~~~~~~~

With ``ROTATION = 1`` the same sequencer runs ROTATE, CONJ and GALOIS for
``sm_rot_top`` (Rotation engine interface specification). The ROM holds the
rotation program in place of MUL and MUL_RELIN, and the two multiply opcodes
end with BAD_PARAM. With ``ROTATION = 0`` every rotation path is a constant,
so the multiply build is the same logic as before.

The checks are those of the multiply engine without t, k, the B run and
``ADDR_B``. ``S_CHECK_P`` adds the Galois word, which is latched with the
command. For ROTATE the magnitude of the step, formed in ``S_LATCH``, must
have no bit at or above ``log2 N - 1``, and for GALOIS g must be odd with no
bit at or above ``log2 N + 1``. A set that passes goes through ``S_LAYOUT``,
which pulses ``start`` of ``sm_auto_galois``, and waits in ``S_GALOIS`` for its
``done``. The unit keeps h until the next start, and sm_seq hands it to sm_auto
unchanged as ``auto_h`` with every pass. Nothing goes to memory before
``S_START``, so a failed check costs only the descriptor and the record.

The program, with i a q limb and j a key-switching index over P then q:

.. code-block:: text

   LOAD, NTT key0, key1 of index 0 for the digits of chunk 0     (hoisted)
   for i = 0 .. l-1
       LOAD c1 limb i;  AUTO;  STORE to AC1 + i
       if i is the last limb of digit d:  MODUP digit d from AC1
   for i = 0 .. l-1
       LOAD c0 limb i;  AUTO;  STORE to AC0 + i
   for j = 0 .. l+alpha                      (the MUL_RELIN loop)
       ...
       q index:  LOAD conv0, AC0 limb;  FINISH 0;  STORE out0
                 LOAD conv1;            FINISH 1 (no c');  STORE out1

The workspace holds AC1, AC0, EXT, ACCP and CONV in that order, so
``reg_cp`` points at AC0 and ``reg_ext`` at limb ``2 l``. The key-switching
templates are those of MUL_RELIN, and FINISH 0 finds sigma_g(c0) where
MUL_RELIN finds c0'. FINISH 1 names no c' slot in its read mask, and
``mac_skip_c`` is raised for a FINISH whose read mask leaves out its third
operand, so sm_mac adds zero and the scoreboard never waits on slot 9 for it.

An input limb goes through an even or odd slot pair by limb parity: LOAD into
6 or 8, AUTO from there into 7 or 9, and STORE from 7 or 9. Two pairs let the
load of limb i + 1 run while sm_auto works on limb i, and neither pair shares a
group with the hoisted key NTTs in slots 1, 2, 4 and 5. The expander finds the
last limb of a digit with ``digit_end_reg``, which starts at alpha (the size of
digit 0) and grows by the size of the next digit at every MODUP.

The AUTO queue (four entries) sits beside the other queues. An AUTO pass reads
its source slot and writes its destination, so it copies the writer count of
the source and both counts of the destination when it is appended. Its head
reads p through table port A after the NTT and MAC heads. Accepted passes wait
in a four-entry in-flight FIFO and retire on ``auto_done``. ``auto_idle`` joins
the idle flags of the abort, and ``drained`` waits for the AUTO queue too.

The output may overlap the input anywhere, so every input read must have
returned before the first output write. The c1 limbs are covered by the data
flow, because the first FINISH needs every EXT limb and so every AC1 limb. The
c0 limbs are not, since FINISH of limb i reads only AC0 + i. They are covered
by slot reuse instead. The first FINISH loads conv0 into slot 8 and must wait
for every earlier access to slot 8, which includes every c0 LOAD and AUTO of
an odd limb. KEYIP of the last P index (or, for an odd alpha, of the first q
index) writes slots 6 and 7 ahead of that FINISH on its dependency chain, so it
also waits for the even c0 limbs. ``sm_seq_chk`` asserts the result
(``a_input_read_first``).

At N = 2^14, l = 8, dnum = 2 the program runs 96 NTT passes, so the butterfly
bound is 688,128 cycles. sm_auto works for 16 passes of N/4 cycles (65,536
cycles) beside sm_ntt. The prologue is AUTO of c1 and the two MODUPs, each
MODUP writing 12 limbs. The four hoisted key NTTs cover about 29 k cycles of
it. The unit testbench (fake units, 300-cycle reads) measures 745,532 cycles
for this point, 1.08 times the bound, against 1.3 times as the target.

The seq_order proof has two bounded tasks for this build, ``rot_slot`` and
``rot_limb``, at the size and depth (40 cycles) of ``slot`` and ``limb``. They
take ``done`` of ``sm_auto_galois`` as a free input, so that the program starts
early whatever the unit's latency. ``make formal`` does not run them.

Command front end (sm_cmd)
--------------------------

The AXI4-Lite slave handles one write and one read at a time. A write is taken
when both AW and W are valid, decoded in the next cycle (refused with SLVERR for
a table write while locked) and answered. Control registers and tables change
in the cycle after the write response handshake. A constant RAM access goes
through an extra state that waits for a cycle when sm_bconv does not use the
RAM port, and a read returns the RAM word one cycle after the access. A
prime-table read takes its word one cycle after the decode cycle. The RAM
write is made after the write response, so that it becomes visible to reads
at the same point as a register write. A read whose AR handshake comes in the
response cycle or later still finds that write waiting when it is decoded,
and ``rd_yield_reg`` makes it wait for the write, while every earlier read
goes first.

``sm_cmd_tables`` keeps the eight parameter sets in flops, which the engines
and the host read combinationally. The constant RAM is an ``sm_ram_sp`` of
8,192 x 32. It registers the sm_bconv request before the macro, which gives
the two-cycle latency, and gives that port priority over the host.

The prime table is read at three independent entries in every cycle. Port A
(sm_seq) needs p, mu, psi, psi^-1, N^-1, P_INV and HALF_P, port B (sm_bconv)
needs p, mu and HALF_P, and the host reads one word. Each reader therefore has
a copy of its own in ``sm_ram_1r1w`` register files:

====== =================================== ================ ====================
Copy   RAMs                                Read address     Macros
====== =================================== ================ ====================
Port A seven of 32 x 32, one per field     ``tbla_entry``   7 fakeregfile_32x46
Port B three of 32 x 32 (p, mu, HALF_P)    ``tblb_entry``   3 fakeregfile_32x46
Host   one of 256 x 32, entry and word     register index   2 fakeregfile_128x64
====== =================================== ================ ====================

The engine ports read every cycle, and the RAM output register is the one
cycle of ``TBL_RD_LAT`` that sm_seq and sm_bconv see. The engine copies hold
one field per RAM because a host write changes one field and the wrapper has
no write mask. The host copy only ever reads one word, so it takes the
register layout, and word 7 of an entry is never written and reads zero.

A host write is registered when it commits and reaches all three copies in
the next cycle. A field RAM drops its engine read in the cycle it is written,
because a read of the word being written returns undefined data. The engines
see neither the delay nor the dropped read, because they use table data only
while the tables are locked, and no write commits then.

The host copy reads the word at sm_cmd's read index in every cycle. sm_cmd
takes the word read in its decode cycle one cycle later, in ``RD_RAM_DATA``,
so a ``PRIME`` read answers one cycle later than a ``SET`` read. The delayed
write matters only to a read decoded in the cycle in which the write reaches
the RAMs. Its AR handshake came with the B handshake, so it must return the
new value. The tables find it by comparing its index with the registered
write, skip the RAM read and return the write data. For example, with the B
handshake of a ``PRIME[3].PSI`` write in cycle c:

===== ================================== ======================================
Cycle Write                              Read of ``PRIME[3].PSI``
===== ================================== ======================================
c     B handshake, write registered      decoded if AR came in c - 1, RAM read
                                         before the write, old value
c + 1 all copies written                 decoded if AR came in c, write data
                                         taken from the register, new value
c + 2                                    decoded if AR came in c + 1, RAM read,
                                         new value
===== ================================== ======================================

``sm_cmd_ring`` runs the rings with the state machine below. A command
passes through every state from ``S_CLEAR`` to ``S_WRITE_WAIT`` in order, and a
failed descriptor fetch jumps from ``S_FETCH_WAIT`` to ``S_ROOM``.

================ ==============================================================
State            Action
================ ==============================================================
``S_IDLE``       Wait for ENABLE, no halt or fatal state, and a pending entry
``S_CLEAR``      Pulse ``dma_err_clear`` and clear the cycle count
``S_FETCH``      Request the descriptor at ``CMD_BASE + 64 CMD_HEAD``
``S_FETCH_WAIT`` Capture the two descriptor words, or AXI_ERROR with tag zero
``S_CMD``        Offer the command to sm_seq
``S_EXEC``       Wait for the status
``S_ROOM``       Wait for completion-ring room and freeze the record fields
``S_WRITE``      Request the record write at ``CPL_BASE + 32 CPL_TAIL``
``S_WRITE_WAIT`` Wait for the response
``S_FATAL``      Wait for ``FATAL_CLEAR``, then go back to ``S_ROOM``
================ ==============================================================

The cycle count is zero in the first ``S_FETCH`` cycle and saturates. When
room is found, the record takes the value it has in the first ``S_WRITE``
cycle, which is the ``CYCLES`` field of the record. The error fields are
taken from sm_dma at the same time when the status is AXI_ERROR. An
OKAY record response advances ``CMD_HEAD`` and ``CPL_TAIL`` and sets RECORD,
and a status other than DONE also sets ``HALTED`` and HALT. An error response
sets ``FATAL`` and leaves the indices, and after ``FATAL_CLEAR`` the frozen
record, ``CYCLES`` included, is written to the same slot again. ``ACTIVE`` is
high while an entry is pending or the state is not ``S_IDLE``.

The ring engine also captures the ``GALOIS`` word (descriptor bytes 40 to 43,
bits 95 to 64 of the second word) in ``S_FETCH_WAIT`` and hands it to sm_seq
with the other command fields as ``cmd_galois``. sm_cmd checks neither the
opcode nor this word, because what is valid depends on the engine and sm_seq
validates both. At the 128-bit build sm_dma assembles the four descriptor beats
into the same two words, so the capture does not depend on the bus width. The
ID register returns the parameter ``ID_VALUE``, which defaults to
``ID_MUL_ENGINE`` (``0x534D0100``). sm_rot_top sets it to ``ID_ROT_ENGINE``
(``0x53520100``).

``RESUME`` only clears ``HALTED``, and ``FATAL_CLEAR`` only acts in ``S_FATAL``,
so either one written in another state is lost. A halt raised in the same cycle
as a ``RESUME`` wins. The ``ERR_INFO`` and ``ERR_ADDR`` registers copy the
error that sm_dma holds and are cleared with it by ``dma_err_clear``. They
cannot show the error of an older command.

Aborting a command
------------------

An AXI error ends a command through the following sequence.

#. sm_dma captures the first SLVERR or DECERR and raises ``err_valid`` one
   cycle after the response stage saw it.
#. In ``S_RUN`` or ``S_SETTLE`` sm_seq sees the flag and enters ``S_ABORT``,
   which raises ``abort``. The queues stop offering passes, the expander halts,
   and completions are no longer counted.
#. sm_dma closes both transfer ports, drains its transfer queues and marks the
   opened transfers dropped. Issued read bursts run to their last beat, and
   issued write bursts send all their data and wait for their responses.
#. sm_ntt, sm_mac and sm_bconv drop their passes as described in their
   sections and raise ``idle`` once their scratchpad requests have returned.
#. After two cycles, which lets the idle flags follow the abort, sm_seq waits
   until every unit and sm_dma are idle, lowers ``abort`` and enters
   ``S_FLUSH``, which empties the queues and in-flight lists and clears the
   scoreboard and the ready bits.
#. sm_seq reports AXI_ERROR, and sm_cmd writes the record with the captured
   error and halts the ring.

Because all units have come to rest before the scoreboard is cleared, no
completion of the failed command can be counted for the next one.

Rotation engine top
-------------------

``sm_rot_top`` is the rotation engine of ``rotation.rst``. It has exactly the
ports and build parameters of sm_top and is built from the same units, each
with its rotation options set, plus sm_auto. Nothing in sm_top changes with
these options, because every option defaults to the multiply engine.

=========== ==================================================================
Unit        In sm_rot_top
=========== ==================================================================
sm_cmd      ``ID_VALUE = ID_ROT_ENGINE``, ``cmd_galois`` to sm_seq
sm_dma      as in sm_top
sm_spad     ``CLIENTS = 9``, sm_auto on port 8 (``PORT_AUTO``)
sm_ntt      as in sm_top
sm_mac      ``ROTATION = 1``, ``pass_skip_c`` from ``mac_skip_c`` of sm_seq
sm_bconv    ``ROTATION = 1``
sm_seq      ``ROTATION = 1``, the ROTATE program and the automorphism queue
sm_auto     the automorphism limb pass
=========== ==================================================================

sm_seq drives sm_auto through the same kind of pass port as the other compute
units (``auto_valid`` to ``auto_idle``), and sm_auto reads and writes the
scratchpad on port 8 only. sm_auto takes ``unit_abort`` like the other units,
and sm_seq counts its ``idle`` among the units that must be idle before it
leaves ``S_ABORT``, so the sequence under Aborting a command holds unchanged.
In sm_top the automorphism port of sm_seq is tied off (``auto_ready`` and
``auto_done`` low, ``auto_idle`` high) and ``pass_skip_c`` is tied low.

The file list is ``rtl/sm_rot_top.f`` and the checker list
``rtl/sm_rot_chk.f``. ``make lint`` runs the rotation engine on every shipped
build as ``lint-rot-<build>``, and ``make elab`` reads it after sm_top.

Utilization
-----------

The utilization run (``make util``, result in the README) gives the split of
the time against the butterfly bound. sm_ntt is busy for 1,622,376 cycles,
which is 222 passes of 7,308 cycles (126 for the tensor loop and 96 for key
switching). The stage bubbles cost 31,080 of these cycles over the bound. The
rest of the gap is the time sm_ntt waits for work.

Automorphism (sm_auto)
----------------------

sm_auto runs the AUTO limb pass of the rotation engine. It reads one q limb
from a scratchpad slot and writes sigma_g of it to another slot. The map is
given under Automorphism in the rotation engine interface specification. The
pass carries h = g^-1 mod 2N, which ``sm_auto_galois`` computes once per
command.

Fill and drain
~~~~~~~~~~~~~~

A pass runs in two phases on one scratchpad client port. In the fill we read
the source slot in word order, one word per cycle, and write coefficient j of
each returning word into lane RAM j at the word's index. When the last word
has landed, the drain builds the output words in order, also one per cycle.

Output word v holds the coefficients r = 8v + j. The source index of r is
e = r h mod 2N, so its lane is e mod 8 = j h mod 8, and this is the same for
every word of the pass. h is odd, so the eight output lanes of a word draw
from eight different lane RAMs. A drain cycle therefore reads every lane RAM
exactly once, each at its own address, routes lane RAM (j h mod 8) to output
lane j, and negates where e >= N. Each lane RAM has its own source index
register, which moves by 8h mod 2N per output word. The address is bits 3 and
up of the index below N, and bit log2 N gives the sign, so no multiplier is
needed. Negation gives p - x, except that a zero stays zero.

For example, at N = 2^12 and g = 5 we have h = 3277, and output lane j reads
lane RAM 5j mod 8. Word 1 of the output takes these source coefficients:

==== ===== ===== ================== ============
r    e     Sign  Source (RAM, row)  Output
==== ===== ===== ================== ============
8    1640  \+    lane 0, row 205    a[1640]
9    4917  \-    lane 5, row 102    p - a[821]
10   2     \+    lane 2, row 0      a[2]
11   3279  \+    lane 7, row 409    a[3279]
12   6556  \-    lane 4, row 307    p - a[2460]
13   1641  \+    lane 1, row 205    a[1641]
14   4918  \-    lane 6, row 102    p - a[822]
15   3     \+    lane 3, row 0      a[3]
==== ===== ===== ================== ============

Each index register then moves on by 8h mod 2N = 1640.

The per-lane set-up runs in the first eight cycles of the fill. Step j forms
j h mod 2N with one adder, loads it into the index register of lane RAM
(j h mod 8) and records that RAM as the source of output lane j. The set-up is
hidden behind the fill at every supported size.

Drain pipeline
~~~~~~~~~~~~~~

===== ==================================================================
Cycle Drain of one output word
===== ==================================================================
0     Read all eight lane RAMs at their index registers, keep the signs
1     Negate per lane RAM, route to the output lanes, push into the queue
2+    Queue head to the request register, which holds it until granted
===== ==================================================================

The output queue has four entries. A drain read is issued only while the queue
has room for it and for the word still in cycle 1, so the read decision never
depends on ``sp_req_ready`` and the queue cannot overflow. Four entries cover
the loop from a read to the pop that frees its place, so the drain writes one
word per cycle under any pattern of ``sp_req_ready``. The fill reads need no
such credit, because their data goes straight into the lane RAMs.

Cycles per limb
~~~~~~~~~~~~~~~

The port carries N/8 reads and N/8 writes, so a limb takes N/4 cycles plus a
fixed cost of about eight, which is the read latency, a cycle to close the
fill and the three cycles from a drain read to its write request. With ``sp_req_ready`` always high a pass takes 4,104
cycles from acceptance to ``pass_done`` at N = 2^14 and 1,032 at N = 2^12.

We use a single buffer. A second one would let the fill of one limb overlap
the drain of the previous limb in the RAMs, but both phases share the one
scratchpad port, so the port would still need N/4 cycles per limb. The 16
limbs of a ROTATE at N = 2^14 take about 66,000 cycles of sm_auto, beside
sm_ntt.

Pass contract
~~~~~~~~~~~~~

============ ================================================================
Field        Meaning
============ ================================================================
``src_slot`` Slot read in the fill
``dst_slot`` Slot written in the drain, which may equal ``src_slot``
``logn``     log2 N, 12 to ``LOGN_MAX`` in the engine, down to 5 in the proof
``p``        Prime of the limb, for the negation
``h``        g^-1 mod 2N, odd and below 2N
============ ================================================================

sm_auto takes one pass at a time. Every read of a pass is granted before its
first write, so the source slot may also be the destination. ``pass_done``
is a one-cycle pulse in the cycle after the grant of the last write. A write
is seen by every request granted in a later cycle, so any pass that sm_seq
releases on ``pass_done`` reads the whole result. sm_seq counts AUTO as a
reader of the source slot and a writer of the destination slot.

On ``abort`` the pass is dropped at once. The state, the drain pipeline and
the queue are cleared, and a request that is waiting for its grant is held
until it is granted, as every scratchpad client must. ``idle`` rises when no
request is held and the reads in flight have returned, at most four cycles
after the last grant.

Lane RAMs
~~~~~~~~~

The buffer is eight ``sm_ram_sp`` of ``2^(LOGN_MAX - 3)`` words of 32 bits,
64 KiB at the default build. Each lane RAM is one ``fakeram7_2048x39`` macro
on ASAP7, which the wrapper selects because it needs the fewest tiles. In the
fill a lane RAM is written once per cycle and in the drain read once per
cycle, so one port suffices.

A unit synthesis of the default build
(``syn/run_synth.sh -t sm_auto -f rtl/auto/sm_auto.f``) gives 14,389 cells,
of which 1,032 flops sit in the output queue, and a worst setup slack of
1,029 ps at the 2,780 ps clock, on a path from the ``abort`` input. The
path from the lane RAM outputs through the negation and routing into the
queue has 1,782 ps of slack.

Galois element (sm_auto_galois)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sm_auto_galois`` turns the opcode and the GALOIS word of a command into g
and h. CONJ takes 2N - 1 and GALOIS takes the word itself. ROTATE raises 5 to
the step (N/2 + s for a negative step s) by left-to-right square-and-multiply,
one exponent bit per cycle, where the multiplication by 5 is a shift and add.
h comes from Newton steps ``h' = h (2 - g h)`` modulo 2^(LOGN_MAX + 1). They
start from h = g, which is correct to three bits for any odd g because
g^2 = 1 mod 8, and each step doubles the correct bits. Three steps cover the
15 bits of the default build. One truncated ``(LOGN_MAX + 1)``-bit multiplier
serves both loops. ``done`` comes 21 cycles after ``start`` for ROTATE and 7
cycles after it for CONJ and GALOIS at the default build.

Checks
~~~~~~

``sm_auto_chk`` keeps a copy of the source limb as it is read and checks every
drain read and every written word against the definition. It also checks the
lane routing, request holding, the full rate of both phases, one
``pass_done`` per pass and ``idle`` after an abort. ``sm_auto_galois_chk``
checks g against the opcode and that g h = 1 mod 2N.

The proof ``auto_perm`` (``dv/formal/auto_perm``) takes sm_auto at N = 2^5
with a free odd g, h = g^-1 mod 2N, free data, free backpressure and free
aborts, and follows one source coefficient, chosen freely and fixed for the
run. Task ``prove`` shows by k-induction of depth 4 that the drain reads that
coefficient exactly once per pass, that every written word holds it where the
definition puts it with the sign of the definition, that the reads and writes
go to their slots in word order with every read before the first write, and
that ``pass_done`` comes once, in the cycle after the last write is granted.
Because the coefficient is free, this holds for every coefficient. Helper
invariants on the unit's counters, index registers, lane RAMs, queue and
request register make the induction close, and they are proven with the rest.
Task ``cover`` reaches a pass that negates a nonzero coefficient in place with
a stalled write, and a pass accepted after an abort, within 22 cycles. Tasks
``galois`` and ``galois_n8`` show with PDR that ``sm_auto_galois`` gives the
g of the definition and its inverse for every valid command at
``LOGN_MAX`` = 5 and 8 and every log2 N from 3 up. The ``LOGN_MAX`` = 8 build
is the smallest that runs two Newton steps.

The same properties are in the checkers as concurrent SVA: ``a_read_once``,
``a_read_all``, ``a_source_index``, ``a_source_sign``, ``a_value``,
``a_read_order``, ``a_write_order`` and ``a_done_after_last_write`` of
``sm_auto_chk``, and ``a_g``, ``a_h_inverse`` and ``a_done_bound`` of
``sm_auto_galois_chk``.
