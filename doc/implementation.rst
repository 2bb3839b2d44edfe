Sulmona-FHE implementation
==========================

We take the RTL to ASAP7 with the stock OpenROAD flow (ORFS) in two builds. The
default build is synthesized at full size and timed before placement. A
reduced build is laid out one unit at a time and simulated at gate level,
because the whole block is far larger than one layout run can take on our
machine. All runs read the same constraints (``syn/constraint.sdc``), which
hold no timing exception. The whole-block timing before placement drives the
reset port ideally, as described below.

Synthesis
---------

``make synth`` synthesizes the default build (``BUTTERFLIES = 16``,
``LOGN_MAX = 14``, ``L_MAX = 8``, 256-bit AXI) and times it with OpenSTA at the
slow corner against the 2,780 ps clock. The run is bottom-up
(``syn/run_synth.sh -u``). Each of the seven units is synthesized in a run of
its own with its hierarchy kept, several runs at a time, and sm_top is then
synthesized with the units as black boxes. The netlists are joined and timed
as one design, so a path that crosses units is timed as it would be in a
single run.

We split the run because Yosys maps each unit instance separately. A single
run of the whole design spent over 40 minutes in Yosys's optimization before
it reached technology mapping. Mapping uses the ABC area script (``-a``),
which is about four times faster on the multipliers than the speed script.

Before placement the clock is ideal. Every path from ``rst_n`` is timed, with
the same input delay as any other port. Inside each unit Yosys has already
buffered the reset to a fanout of ten, and those buffers and the reset logic
behind them are timed as they stand. Only the net from the port to the 318
unit inputs has no buffer tree yet, so ``syn/sta.tcl`` sets ``sm_ideal_reset``
and the SDC then drives that one net with a zero transition instead of a
BUFx2. The layout runs drive ``rst_n`` like every other input and buffer the
net themselves.

The default build meets 360 MHz before placement with 712 ps of setup slack
and no failing endpoint, reset paths included. ``make synth SYNTH_JOBS=2`` ran
on the present RTL, from a clean clone. The units were synthesized in 53
minutes of wall time on 8 cores that layout runs shared, and the timing took
6 minutes and 11.7 GiB of memory.

.. list-table::
   :header-rows: 1
   :widths: 16 16 18 14 12 24

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - Macros
     - Worst setup slack
   * - sm_cmd
     - 8,935
     - 15,980.6
     - 1,358
     - 16
     - +1,427 ps
   * - sm_dma
     - 67,207
     - 9,707.8
     - 11,565
     - 0
     - +1,005 ps
   * - sm_spad
     - 477,820
     - 401,275.5
     - 12,120
     - 128
     - +1,299 ps
   * - sm_ntt
     - 1,043,447
     - 115,779.9
     - 22,622
     - 0
     - +751 ps
   * - sm_mac
     - 850,888
     - 95,379.8
     - 25,695
     - 0
     - +887 ps
   * - sm_bconv (with sm_scale)
     - 1,412,985
     - 160,320.9
     - 46,182
     - 12
     - +712 ps
   * - sm_seq
     - 30,056
     - 4,031.3
     - 4,621
     - 0
     - +1,583 ps
   * - sm_top glue
     - 2
     - 0.1
     - 0
     - 0
     - +812 ps
   * - Total
     - 3,891,340
     - 802,475.9
     - 124,163
     - 156
     - +712 ps

The area counts standard cells and RAM macros, and most of the scratchpad's
area is its 128 macros. A unit's slack is that of the worst path that ends in
it, and the glue's is that of the ports of sm_top. The ten worst register
groups of the same run are listed below.

=========== ============ =============================================================
Slack (ps)  Arrival (ps) Start and end
=========== ============ =============================================================
712         2,058        ``u_dma/u_rd/u_spin`` output flop to ``u_bconv/u_wr/u_fifo/wr_ptr_reg``
751         2,010        ``u_ntt/st_active_reg`` to ``u_ntt/u_twiddle/g_unit[*].u_mul/s1_x_reg`` (992 endpoints)
771         1,989        same start as the first to ``u_bconv/u_wr/u_fifo/rd_ptr_reg``
782         1,948        same start to the write enable of the FIFO register files
812         1,134        ``rst_n`` to ``s_axil_rvalid``
834         1,896        same start as the first to the read enable of the FIFO register files
847         1,914        same start to ``u_bconv/u_feed.credit_reg``
856         1,090        ``rst_n`` to ``s_axil_wready``
887         1,872        same start as the first to ``u_mac/active_reg``
890         1,882        same start to ``u_mac/remain_reg``
=========== ============ =============================================================

Most of the worst paths start at the head of the word FIFO of sm_dma's read
engine and pass through the bank arbitration of the scratchpad into the grant
of another requester, which is why sm_bconv and sm_mac show up. The
arbitration now crosses the boundary of a bank group (below), which Yosys keeps
as a module of its own, and these paths lost about 270 ps against the
synthesis before that change. Next comes the active flag of an sm_ntt stage
into the operand select of the twiddle multipliers, and then the AXI4-Lite
handshakes of sm_cmd, which are gated by ``rst_n`` so that no port accepts a
transfer in reset. Every group has more than a quarter of the cycle left.

Moving the output FIFO of sm_bconv_wr and the prime table of sm_cmd into
register files took sm_bconv from 1,546,582 cells to 1,412,985 and sm_cmd from
68,229 to 8,935, against the synthesis of release 1.0. Each sm_mac lane and
each group of four scratchpad banks is now a module of its own, so that the
layout can place it as a block. Yosys keeps those modules, and sm_mac grew by
10,616 cells and sm_spad by 15,326 against the synthesis before the split.

Arrays and RAM macros
---------------------

The stock flow builds no array of more than 4,096 bits from flops. Our
configuration raises that limit to 32,768 bits for the bank requests of
sm_spad (below), and every other large memory sits behind a RAM wrapper that
maps it to ASAP7 macros when ``SM_ASAP7_MACROS`` is defined. ``sm_ram_sp``
tiles the single-port fakeram macros and ``sm_ram_1r1w`` the fakeregfile
macros, which have one write and one read port (32x46, 64x64 and 128x64). Each
wrapper takes the macro kind that needs the fewest tiles (``sm_ram_sp``) or the
least area (``sm_ram_1r1w``) and has a behavioural array for simulation. ``syn/ram/run.sh`` checks the tiling
of both against plain models, with stand-ins for the macros from
``syn/ram/fakeram_models.v``.

Note that the fakeregfile Verilog files of the platform have the ports of a
single-port RAM, which do not match their LEF and Liberty views. Those have
separate read and write clocks, enables and addresses, and a write mask per
bit. The wrapper and our stand-ins follow the LEF and Liberty pins, and the
mask is tied to all ones.

``sm_ram_fifo`` is a FIFO on ``sm_ram_1r1w``. A RAM read takes a cycle, so
the FIFO fetches entries ahead into a two-entry queue of flops whose head is
the output, and an entry that finds the RAM empty goes straight into the queue.
For any traffic that ``sm_fifo`` of the same depth accepts, its valid and
data outputs are then those of ``sm_fifo`` in every cycle, and it holds two
entries more. ``syn/ram/run.sh`` runs both FIFOs on the same traffic and
compares them.

The table lists every array of more than 1,024 bits in the default build. We
read the design into Yosys (``read_slang``, ``proc``, ``memory_collect``) and
took the width and depth of every memory it found. Registers that are read
together at one index, such as the fields of the prime table, count as one
array.

.. list-table::
   :header-rows: 1
   :widths: 24 14 22 16 24

   * - Array
     - Words x bits
     - Ports per cycle
     - Kept in
     - Reason
   * - Scratchpad banks (sm_spad), 32 of them
     - 1,024 x 256 each
     - one read or write
     - 4 fakeram7_256x256 each
     - single-port banks
   * - Constant RAM (sm_cmd_tables)
     - 8,192 x 32
     - one read or write
     - 4 fakeram7_2048x39
     - sm_bconv and the host share the port
   * - Output FIFO (sm_bconv_wr)
     - 32 x 527
     - one read, one write
     - 12 fakeregfile_32x46
     - 32 x 525 at the layout build
   * - Bank requests (sm_spad)
     - 32 x 256
     - every bank its own word
     - flops
     - one request register per bank, which Yosys collects as one array
   * - Prime table, port A copy (sm_cmd_tables)
     - 32 x 224
     - one read, one write
     - 7 fakeregfile_32x46
     - one field per macro, because a host write changes one field
   * - Prime table, port B copy (sm_cmd_tables)
     - 32 x 96
     - one read, one write
     - 3 fakeregfile_32x46
     - p, mu and HALF_P, one field per macro
   * - Prime table, host copy (sm_cmd_tables)
     - 256 x 32
     - one read, one write
     - 2 fakeregfile_128x64
     - one word per host read, less area than eight fakeregfile_32x46
   * - Microcode (sm_seq_rom)
     - 128 x 26
     - one read
     - logic
     - constant
   * - Input constants (sm_bconv_in)
     - 16 x 224
     - five reads at pipeline stages I0 to E3
     - flops
     - each stage reads its own step
   * - Output constants (sm_scale)
     - 17 x 158
     - two reads, loaded by field
     - flops
     - outputs 2k and 2k + 1 every cycle
   * - Read data FIFO (sm_dma_rd)
     - 8 x 277
     - one read, one write
     - flops
     - eight entries, a quarter of the smallest register file
   * - Word assembly (sm_bconv_wr)
     - 17 x 128
     - two reads, two writes
     - flops
     - outputs 2k and 2k + 1 every cycle
   * - W queue (sm_dma_wr)
     - 8 x 257
     - one read, one write
     - flops
     - eight entries
   * - Client read data (sm_spad)
     - 8 x 256
     - every port its own word
     - flops
     - output registers of the client ports
   * - Response FIFOs (sm_mac_port), four of them
     - 8 x 256 each
     - one read, one write
     - flops
     - eight entries
   * - Accumulators (sm_mac_acc)
     - 3 x 512
     - every word every cycle
     - flops
     - all three accumulate a beat at once, and the reducers read them
   * - Karatsuba operands (sm_mac_core)
     - 6 x 256
     - every word every cycle
     - flops
     - a pipeline stage of six words
   * - Transfer addresses (sm_dma_rd, sm_dma_wr)
     - 32 x 40 each
     - one read, one write
     - flops
     - read in the cycle that gives the ID

The sm_dma transfer addresses would each fit one fakeregfile_32x46 if their
read moved one cycle earlier. With the output FIFO in macros, sm_bconv of the
layout build went from 331,588 cells to 227,128, and its writer sm_bconv_wr
from 118,069 cells (18,183 flops) to 12,779 cells (2,431 flops) and 12 macros.
Both figures come from ``syn/run_synth.sh -t sm_bconv -G BUTTERFLIES=4
-G LOGN_MAX=12 -G L_MAX=2 -a``, before and after the change. With the prime
table in register files, sm_cmd in the same run (``-t sm_cmd``) went from
68,259 cells (8,761 flops, 4 macros) to 8,894 cells (1,326 flops, 16 macros),
with a worst setup slack of 824 ps. Its sm_cmd_tables had 63,546 cells before.
That run now flattens it into sm_cmd, and synthesized alone
(``-t sm_cmd_tables -a``) it has 5,096 cells.

Layout
------

The layout build is ``BUTTERFLIES = 4``, ``LOGN_MAX = 12`` and ``L_MAX = 2``
with the 256-bit AXI port. ``BUTTERFLIES``, ``LOGN_MAX`` and ``L_MAX`` are
already at their smallest tested values there. Synthesized with the ABC area
script (the first step of ``make gls``), it has 1,509,653 cells, far past
40,000. ``make pnr`` therefore takes it through ORFS one unit at a time, each
unit from ``syn/pnr/config.mk`` and ``syn/constraint.sdc``, and units that are
still too large are laid out by the blocks inside them (below). A single unit
is run with ``syn/run_pnr.sh -t <unit>`` (for example ``-t sm_seq``). The logic
of sm_top outside the units (1,114 cells) is not laid out this way.

sm_scale has no layout run of its own. It is contained in the sm_bconv layout,
because sm_bconv instantiates it. A run with ``-t sm_scale`` would also miss
the build parameters, since sm_scale takes its lane and element counts from
sm_bconv.

A unit or block passes when the following hold:

- every net is routed and the router reports no DRC violation,
- setup and hold slack are not negative at the slow (WC) and fast (BC)
  corners,
- the final SDC gives each data input and output a minimum and a maximum
  delay of its own.

After its final report ORFS runs ``syn/pnr/signoff.tcl`` with the extracted
parasitics loaded. The script writes the cell count, the area, the unrouted
nets and the slack per corner. It also writes the counts of four STA checks
(ports without a delay, unclocked registers, unconstrained endpoints and
combinational loops), and each count must be zero. ``syn/pnr/check.py`` reads
these figures, the last violation count of the router and the final SDC. It
fails on a missing report, a missing section or a line it cannot read. It
also fails when the worst slack over our corners differs from the worst paths
of the ORFS final report.

Blocks inside a unit
~~~~~~~~~~~~~~~~~~~~

Most units are too large for one layout run here, so we also lay out the
blocks they are built from. A block inside a unit is run with
``syn/run_pnr.sh -t <module>``, from the same configuration and SDC. The
script reads the parameters of the block's instance in the reduced sm_top with
``syn/pnr/params.py``, because a parent passes derived parameters (for
sm_dma_wr, ``WIDX_W`` 9 and ``XLEN_W`` 10 in place of its defaults of 11 and
12). It stops when the module has no instance or its instances differ. We lay
out only modules of the design as they are, never a piece cut out for the
layout, and one layout stands for every instance of its module.

Where the instances of a module differ, ``-i`` names the one to take. We use
it for sm_modmul, whose ten instances in the layout build differ only in
``TAG_W``:

.. code-block:: text

   syn/run_pnr.sh -t sm_modmul -i 'sm_top.u_ntt.u_datapath.g_unit[0].u_butterfly.u_mul'

That is the multiplier of a butterfly (``TAG_W`` 1), and the four twiddle
multipliers have the same parameters. The seed multiplier of sm_ntt (``TAG_W`` 7) and the one of
sm_bconv_in (``TAG_W`` 32) carry a wider tag through the same pipeline. A
second run into the same build folder must name an instance with the same
parameters, because ORFS resumes from the netlist it already has.

The ports of a block get the same delay budgets as those of a unit, which is
an assumption about the logic around it in its unit and not taken from that
unit's timing. In the datapath blocks this budget sets the worst setup path.
For example, the worst path of sm_modmul starts at the operand ``in_b`` and
ends in the product register after the 32 by 32 multiply. The multiply then
has 70 % of the cycle, while in its unit the operand may arrive earlier or
later.

Layout by unit
~~~~~~~~~~~~~~

The table gives the cells of each unit in the ABC area synthesis above and how
far its layout got. sm_cmd and sm_bconv have moved some arrays into register
files since that synthesis, so their counts come from unit runs with the same
script: sm_bconv from the run given under the array table, and sm_cmd from the
synthesis that ``GLS_UNITS=sm_cmd make gls`` made of the present RTL. Only
sm_seq and sm_cmd have fewer than 40,000 cells. sm_seq is the one unit routed
whole, and sm_cmd has not yet been laid out as a whole. A block counts for
every instance of it in its unit.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Unit
     - Cells
     - Layout
   * - sm_seq
     - 30,066
     - routed whole
   * - sm_dma
     - 65,698
     - write engine sm_dma_wr (29,589 cells) and read engine sm_dma_rd
       (33,417 cells with its queues) routed. The glue between them and the
       AXI port (about 2,700 cells) is not laid out
   * - sm_cmd
     - 8,916
     - ring engine sm_cmd_ring (2,707 cells) and tables sm_cmd_tables
       (with its 16 macros) routed. The register slave and interrupt logic
       of sm_cmd itself are not laid out
   * - sm_ntt
     - 292,727
     - sm_ntt_butterfly (four instances), sm_modmul and the address logic
       sm_ntt_addr routed. The twiddle generator sm_ntt_twiddle (65,899
       cells) is too large. The seed engine sm_ntt_seed (24,895 cells) was
       not laid out for lack of time. The datapath around the butterflies
       and the control of sm_ntt are not laid out
   * - sm_spad
     - 305,910
     - sm_spad_arb (32 instances) routed. The 32 bank macros with their
       request and read-data registers and the port selection are not laid
       out
   * - sm_bconv
     - 227,128
     - sm_bconv_pe (five instances), sm_scale_red (two instances, inside
       sm_scale), sm_bconv_feed, sm_bconv_ctl and sm_bconv_tiles routed. The
       input stage sm_bconv_in (43,329 cells, its sm_modmul included) is too
       large. The rest of sm_scale and sm_bconv_wr (12,779 cells and 12
       register-file macros) are not laid out
   * - sm_mac
     - 412,087
     - not laid out. The layout of the output buffer sm_mac_out (2,120
       cells) stopped in pin placement, because its 1,390 ports do not fit
       on the edge of a die sized for 40 % utilization. Its lane group
       sm_mac_lanes (48,304 cells), its reducer sm_mac_red (89,867 cells)
       and its accumulators sm_mac_acc (43,669 cells) are too large. The
       four scratchpad ports sm_mac_port (14,542 cells) were not laid out
       for lack of time

The cells of the blocks that were not laid out come from the ORFS synthesis
of ``syn/run_pnr.sh -t <block> synth`` (or ``floorplan``), which uses the
speed script. The detailed router took 4.7 GiB for the 15,895 cells of
sm_modmul, 9.4 GiB for the 29,185 of sm_dma_wr and 10.6 GiB for the 33,010 of
sm_dma_rd. At that rate a block of 40,000 cells needs about 13 GiB, so we
count the larger blocks as too large for our machine, which has 24 GiB for
every job on it. sm_mac_lanes, for example, would need about 16 GiB and
sm_mac_red about 29 GiB, and neither has a size parameter. The modules inside
them are single multipliers (the product of sm_mac_lanes is a plain ``*``)
and sm_modred, whose logic is routed inside sm_modmul. sm_ntt_seed and
sm_mac_port would fit, at about 8 and 5 GiB.

Routed blocks
~~~~~~~~~~~~~

Every block in the table passes ``syn/pnr/check.py``, with no router DRC
violation, no unrouted net and a total negative slack of 0 at both corners.
All of them were laid out from the present RTL and constraints, the single
port hold figure included (below). The cells exclude fill and tap cells. The
wall time and peak memory are those that ``syn/run_pnr.sh`` prints, from the
whole run of ORFS. Up to three layouts and a synthesis or a test run shared
the 8 cores and 24 GiB of the machine, and the detailed routing of sm_dma_rd
was paused for 11 minutes and that of sm_dma_wr for 20 minutes to keep it
within memory. Both pauses are counted in the wall times.

.. list-table::
   :header-rows: 1
   :widths: 16 18 14 14 10 12 16

   * - Block
     - Cells (area, utilization)
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Inputs, outputs
     - DRC, unrouted
     - Wall time, peak (cores)
   * - sm_seq
     - 28,245 (4,055.0 um2, 41 %)
     - +647.1, +906.9
     - +57.9, +34.7
     - 631, 561
     - 0, 0
     - 41 min 54 s, 9.1 GiB (3)
   * - sm_dma_wr
     - 29,185 (4,179.0 um2, 42 %)
     - +679.6, +1,059.6
     - +45.2, +29.4
     - 713, 394
     - 0, 0
     - 1 h 4 min 46 s, 9.4 GiB (3)
   * - sm_dma_rd
     - 33,010 (4,817.2 um2, 42 %)
     - +622.2, +1,064.0
     - +50.9, +30.0
     - 455, 649
     - 0, 0
     - 58 min 59 s, 10.5 GiB (3)
   * - sm_cmd_ring
     - 3,074 (414.1 um2, 48 %)
     - +769.3, +960.2
     - +29.5, +29.0
     - 467, 575
     - 0, 0
     - 5 min 54 s, 1.7 GiB (2)
   * - sm_cmd_tables
     - 6,958 (15,967.0 um2, 41 %), 16 macros
     - +277.2, +691.1
     - +64.5, +5.9
     - 125, 577
     - 0, 0
     - 30 min 33 s, 9.3 GiB (2)
   * - sm_modmul
     - 15,895 (2,014.4 um2, 40 %)
     - +313.6, +1,184.9
     - +54.7, +38.0
     - 132, 34
     - 0, 0
     - 19 min 22 s, 4.7 GiB (2)
   * - sm_ntt_butterfly
     - 19,018 (2,429.9 um2, 41 %)
     - +151.8, +873.2
     - +63.5, +30.0
     - 195, 96
     - 0, 0
     - 25 min 15 s, 6.0 GiB (2)
   * - sm_bconv_pe
     - 7,905 (1,024.8 um2, 41 %)
     - +1,128.7, +1,769.0
     - +9.6, +10.5
     - 142, 68
     - 0, 0
     - 10 min 41 s, 2.8 GiB (2)
   * - sm_scale_red
     - 16,584 (2,165.0 um2, 41 %)
     - +176.7, +1,123.4
     - +14.7, +14.8
     - 265, 33
     - 0, 0
     - 18 min 50 s, 5.0 GiB (2)
   * - sm_bconv_tiles
     - 4,259 (617.1 um2, 42 %)
     - +872.8, +1,000.3
     - +65.1, +34.7
     - 130, 96
     - 0, 0
     - 10 min 0 s, 2.6 GiB (2)
   * - sm_bconv_ctl
     - 2,809 (424.3 um2, 45 %)
     - +1,343.0, +1,670.4
     - +12.0, +15.7
     - 156, 332
     - 0, 0
     - 6 min 21 s, 1.7 GiB (2)
   * - sm_bconv_feed
     - 622 (89.1 um2, 45 %)
     - +1,246.1, +1,628.5
     - +49.2, +33.4
     - 52, 29
     - 0, 0
     - 2 min 32 s, 1.2 GiB (2)
   * - sm_ntt_addr
     - 214 (21.0 um2, 49 %)
     - +652.4, +905.7
     - +126.6, +57.4
     - 36, 9
     - 0, 0
     - 1 min 50 s, 1.0 GiB (2)
   * - sm_spad_arb
     - 78 (10.2 um2, 54 %)
     - +794.0, +964.2
     - +67.5, +44.3
     - 9, 8
     - 0, 0
     - 1 min 40 s, 0.9 GiB (2)

sm_ntt_addr is combinational and has no clock port. Its ports are timed
against a virtual clk of the same period, which ``check.py`` accepts only for
a netlist without a ``clk`` input.

sm_cmd_tables is the one block laid out with the hold margin of 30 ps that
``syn/pnr/config.mk`` now sets. Its first run, without the margin, inserted
369 hold buffers and still missed hold at BC by 18.7 ps after detailed
routing, from the input ``tbla_entry`` into the read address of a register
file whose clock pin sits at the end of a long wire. With the margin the run
inserted 933 hold buffers and passes. The other blocks were laid out before
the margin was set, and none of them needed setup or hold repair. Their
lowest hold slack, 10 to 16 ps in sm_bconv_pe, sm_bconv_ctl and
sm_scale_red, is on paths from an input port, whose hold margin is the 20 ps
of ``port_hold``.

sm_seq
~~~~~~

``syn/run_pnr.sh -t sm_seq`` synthesized sm_seq to 28,784 cells with the ORFS
speed script. Placement, clock tree synthesis and global routing needed no
setup or hold repair. After global routing, with estimated parasitics, the
worst setup slack was +616 ps at WC and the worst hold slack +36 ps at BC
(ORFS report ``5_global_route.rpt``). The detailed router took five
iterations to reach zero violations.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22

   * - sm_seq stage
     - Wall time
     - Peak memory
   * - Synthesis
     - 1 min 1 s
     - 0.5 GiB
   * - Floorplan
     - 49 s
     - 0.4 GiB
   * - Placement
     - 3 min 37 s
     - 0.8 GiB
   * - Clock tree
     - 55 s
     - 0.7 GiB
   * - Global routing
     - 4 min 32 s
     - 1.0 GiB
   * - Detailed routing
     - 28 min 37 s
     - 9.1 GiB
   * - Fill and final report
     - 2 min 0 s
     - 1.2 GiB

Other blocks
~~~~~~~~~~~~

The detailed router needed these passes to reach zero violations (the
violations left after each pass):

================= ========================================
Block             Violations after each pass
================= ========================================
sm_seq            6,245, 707, 378, 15, 0
sm_dma_wr         6,350, 578, 256, 5, 0
sm_dma_rd         7,835, 709, 301, 3, 0
sm_cmd_ring       559, 52, 18, 0
sm_cmd_tables     1,396, 199, 114, 5, 0
sm_modmul         1,478, 127, 41, 0
sm_ntt_butterfly  2,126, 116, 73, 9, 6, 6, 0
sm_bconv_pe       866, 57, 34, 0
sm_scale_red      1,526, 124, 29, 0
sm_bconv_feed     193, 12, 9, 0
sm_bconv_ctl      577, 18, 14, 0
sm_bconv_tiles    1,152, 132, 71, 3, 3, 0
sm_ntt_addr       60, 11, 0
sm_spad_arb       2, 0
================= ========================================

The worst setup path at WC of sm_dma_wr and of sm_dma_rd runs from the input
``cancel`` into the transfer table. The datapath blocks have their worst paths
in a multiply. In sm_modmul it runs from ``in_b`` into the product register,
and in sm_ntt_butterfly from the direction input ``gs`` through the operand
select into the same register. In sm_scale_red it runs from the constant
``in_d`` through the first fold product into ``s1_mid_reg``, and in
sm_bconv_pe from the constant register through the product into
``s2_prod_reg``. The control blocks keep more than 600 ps at WC.

Port delays
~~~~~~~~~~~

Every port of a block faces a flop of a sibling block or of the host on the
same clock, so ``syn/constraint.sdc`` gives each side 30 % of the cycle for
setup (834 ps) and one hold figure, ``port_hold`` (20 ps), to both. An output
must not change until 20 ps after the clock, and an input is assumed to change
no earlier than that. A wire between two blocks is then checked for hold by
both of their runs with the same margin, so the hold slack of the routed
blocks carries over to the wires between them.

The port delays are measured from the clock at a flop of the block, not from
the clock port, because every neighbour sits on the same clock tree. With the
clock port as the reference, an input hold margin of 40 ps met about 200 ps of
clock insertion delay in sm_seq, and hold repair ran out of buffers after
inserting 5,906 of them. The figures assume that two neighbouring blocks see
about the same insertion delay, which no run checks, because the blocks are
laid out one at a time.

Gate-level simulation
---------------------

``make gls`` checks a synthesized netlist in two ways.

- Icarus starts the netlist from X with the ASAP7 cell models and the bench
  ``dv/gls/tb_gls_reset.v``. The bench holds reset for 16 cycles and requires
  all AXI valids and readys to be low during reset. For the 64 idle cycles
  after it, each control output (the valids, the readys and ``irq``) must be
  0 or 1.
- Verilator runs the top-level bench of ``dv/tb`` on the same netlist with
  the model case ``mulrelin_l1`` (seed 1), which fits the layout build, from
  random initial state. For this run Yosys first flattens the netlist into one
  plain module using the Liberty functions of its cells, which turns each
  flop into an ordinary clocked assignment.

Without ``GLS_UNITS`` the netlist is that of the whole layout build. With it,
the units it names are simulated as netlists and the rest of the design as RTL.
A unit's netlist is taken from its layout run if the unit was laid out whole,
and is otherwise synthesized for the layout build by ``syn/run_synth.sh``. A
unit that places laid-out blocks has them as black boxes in its layout
netlist. RAM macros are
simulated with ``syn/ram/fakeram_models.v``. Each step prints its wall time
and peak memory.

Note that we do not build the ASAP7 cell models in Verilator. Verilator 5.052
turns the table-defined flop primitive of those models into blocking
assignments. Where the D input of one flop is the Q output of another, the
second flop can then take the first one's new value on the same edge. In the
write channel of sm_dma the last-word flags ``line_last_reg`` and
``line_rec_reg`` form such a chain, and with these models WLAST came one beat
early and ``a_wlast_beat`` failed at cycle 1,993 of ``mulrelin_l1``. The
netlist itself is correct. We drove it cycle by cycle with the inputs that the
RTL sm_dma sees in that case and compared its outputs with the RTL. It
matched for all 232,041 cycles with flop models written with nonblocking
assignments, and in Icarus with the platform's models for the first 3,000
cycles. It differed at cycle 1,993 only with the platform's models in
Verilator.

The whole layout netlist does not fit in the memory of this machine, neither
in Icarus nor through the flattening (``doc/known_issues.rst``). We therefore
checked each unit alone with its netlist in place of its RTL. sm_cmd, sm_dma
and sm_seq were also checked together, because between them they drive every
control output. All runs in the table passed both checks. All 11 control
outputs were known after reset, all 8,200 checked output words of
``mulrelin_l1`` were equal to the model's, and the command finished in exactly
as many cycles as with the RTL on the same bench. That is 231,005 cycles, and
231,693 for the three-unit run, which came after a bench change that draws the
random memory timing in another order.

.. list-table::
   :header-rows: 1

   * - ``GLS_UNITS``
     - Flattening
     - Verilator build
     - Model case
   * - sm_seq
     - 16 s, 0.6 GB
     - 324 s
     - 7 s
   * - sm_cmd
     - 118 s, 1.2 GB
     - 255 s, 1.0 GB
     - 157 s
   * - sm_dma
     - 47 s, 1.3 GB
     - 117 s, 0.9 GB
     - 84 s
   * - sm_ntt
     - 243 s, 7.9 GB
     - about 10 min
     - 331 s
   * - sm_mac
     - 397 s, 10.8 GB
     - 787 s, 7.6 GB
     - 830 s
   * - sm_bconv
     - 643 s, 7.5 GB
     - 861 s, 6.2 GB
     - 816 s
   * - sm_spad
     - 165 s, 3.6 GB
     - 559 s, 5.0 GB
     - 594 s
   * - sm_cmd sm_dma sm_seq
     - 131 s, 1.3 GB
     - 282 s, 2.2 GB
     - 302 s

The times are wall clock on the shared 8-core machine, and the memory is that
of the largest process, as ``make gls`` prints them. The sm_bconv and sm_spad
netlists are their modules in the netlist of the whole layout build, whose RTL
has not changed since. The other units were synthesized from the current RTL.

Simulation builds
-----------------

Verilator compiles through ccache when it is installed, with the cache in
``build/ccache``. A fresh clone starts with an empty cache and gains within
its own run, mainly on the Verilator runtime library and on the unchanged
files of each mutant.

The test suite builds each tb_top model as a separate item ahead of the
simulations and places the largest builds on different workers. It then runs
the longest items first, ranked by the size of their parameter sets. Every run
records the CPU time of each item, build, simulation, proof call and mutant
row in the build folder, and the end time of all but the proof calls.
``python3 dv/tests/cpu_report.py`` prints the totals, the longest entries, the
items that ended last and the longest chains of a build followed by a
simulation on its model.
