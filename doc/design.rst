Sulmona-FHE design
==================

This page explains how the engine computes a command, for a colleague who
joins the design. The externally visible behaviour and every arithmetic format
are in ``interface.rst``. Here we cover the units, what passes between them, and
the reasons for the less obvious choices.

Overview
--------

A command runs as a sequence of passes. A limb pass works on one or a few limbs
held in scratchpad slots (LOAD, STORE, NTT, INTT, TENSOR, KEYIP, FINISH). A
column pass streams coefficient tiles of many limbs through the base converter
(LIFT, SCALE_A, SCALE_B, MODUP, PCONV). sm_seq expands the command into passes,
puts each on the queue of the unit that runs it, and starts a pass once the
scoreboard says its inputs are complete and its outputs free.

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

Unit contracts
--------------

Pass queues
~~~~~~~~~~~

sm_seq offers the head of each unit's queue with a valid/ready handshake. A
unit raises ``pass_done`` for one cycle per finished pass, in the order the
passes were accepted. A unit may accept its next pass before the previous one is
done where its pipeline allows it. ``abort`` is a level from sm_seq. While it is
high a unit accepts no pass, drops the running and accepted passes without a
``pass_done``, and raises ``idle`` once it has no request outstanding at the
scratchpad or at sm_dma. ``idle`` is also high whenever a unit has nothing to
do. sm_seq lowers ``abort`` only after every unit and sm_dma report idle, then
clears its scoreboard and reports the AXI error. This way no pass of a failed
command can finish during the next one.

A limb pass is done when its last scratchpad write has been accepted. A column
pass is done when every output write has its write response. sm_ntt, sm_mac and
sm_bconv raise ``pass_done`` one cycle after that point and never while
``abort`` is high. sm_ntt accepts its next pass during the last stage of the
running one, so that the next pass's seeds are ready when it starts. The other
units take one pass at a time.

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
| 7    | sm_scale tile writes (in sm_bconv)   |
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

Slots 0 to 9 carry limbs, slots 10 and 11 are the column input tiles, 12 and 13
the column output tiles, and 14 and 15 (group 7) are the NTT's ping-pong
partner.

DMA transfers
~~~~~~~~~~~~~

A transfer moves ``words`` 256-bit words between memory at ``addr`` and a slot
starting at word ``word``. Port 0 belongs to sm_seq (LOAD, STORE) and port 1 to
sm_bconv (tiles). The tag is returned unchanged with the completion. sm_seq
tags a transfer with its direction and slot, and sm_bconv with its buffer and
limb. A port accepts transfers back to back and they may complete
in any order, identified by their tag. A read transfer completes
(``x_rd_done``) once the last of its words has been accepted by the scratchpad,
not when its last beat arrives, because a beat can wait for its bank. A write
transfer completes (``x_wr_done``) once every burst has its write response.

The descriptor port reads a 64-byte descriptor and returns its two words in
order on ``d_rdata``, then ``d_rd_done``. The record port writes one 32-byte
word and signals ``d_wr_done``. Both report an error response on ``d_*_err``.

``err_valid`` holds the first SLVERR or DECERR since ``err_clear`` with its
address, response and channel. It rises no later than the completion of the
failing transfer, and sm_seq waits three cycles after the last completion of a
command before it reports done. While ``abort`` is high sm_dma accepts no
transfer, drops transfers whose bursts are not yet issued, lets issued bursts
finish (issued write addresses still get all their data beats) and raises
``idle`` when nothing is outstanding. A transfer cut short by the abort never
completes, so a unit must not wait for its completion during an abort. The W
beats of a burst are sent only after its address has been accepted, so the
memory must accept AW without waiting for W. The descriptor and record port is not
affected by ``abort``.

Column passes
~~~~~~~~~~~~~

A column pass names its kind, the digit (MODUP), the set's directory index, log2
N and two memory bases. sm_bconv reads the directory word of the kind (word
``4 + digit`` for MODUP), then the block header, the input and output
constants, and the p and mu of every prime through prime-table port B.
Input limb j is at ``in_base + j LB`` and output limb m at ``out_base + m LB``.
For SCALE_A the diagonal input of output m is at ``in_base + (n + m) LB``.

The pass streams 32 tiles. Tile T of a limb is the ``N/256`` words starting at
word ``T N/256``, which is one 16-beat burst at N = 2^12. The input tiles of all
input limbs go into one of slots 10 and 11, limb j at word ``j N/256``, while
the other one is being converted. The output tiles go through slots 12 and 13 in
the same way.

sm_seq and sm_cmd
~~~~~~~~~~~~~~~~~

sm_cmd hands sm_seq one command at a time and writes its record when sm_seq
reports the status. sm_cmd pulses ``dma_err_clear`` when it starts a descriptor
fetch, and copies the captured error into the record. The prime table ports
return an entry one cycle after its index. The constant RAM port returns a word
two cycles after the request.
