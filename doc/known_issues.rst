Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and checks that were not run. Each entry gives the reason. An entry leaves the
list only when the work it names is done and tested.

Design
------

- sm_ntt does not finish a pass when a stage reads for fewer cycles than the
  twiddle warm-up, which happens below N = 2^6 with four butterflies (2^7 with
  eight, 2^8 with sixteen). sm_seq refuses these sizes, since log2 N must be
  12 or more. The bank proof at N = 2^5 therefore runs sm_ntt with a free
  stand-in for its seed engine.
- Column passes reach their ideal streaming rate against a 300-cycle memory,
  but every pass still pays a fixed 660 to 700 cycles for its constant load,
  the first tile's latency and the last tile's write responses, because
  consecutive column passes do not overlap. PCONV at l = 1 and N = 2^12 runs at
  61 % of its ideal rate for this reason (sm_bconv unit bench,
  ``make test``).

Targets not yet measured
------------------------

- ``make synth`` of the whole default build has not completed. Two runs of
  ``syn/run_synth.sh -n full -a -p 10`` were stopped while Yosys was still
  optimizing the design, because they could not finish within the working
  time and competed for memory with the test runs. Unit syntheses of sm_cmd,
  sm_dma and sm_seq close at 360 MHz before placement (README). The unit
  syntheses of sm_spad, sm_ntt, sm_bconv and sm_scale did not finish: the
  hierarchical flow maps every ``sm_modmul`` instance with ABC on its own,
  about three minutes each with the speed script.
- ``make pnr`` passes on sm_seq only (``syn/run_pnr.sh -t sm_seq``, routed
  with no DRC violation and positive setup and hold slack at WC and BC, see
  the README). The other units were not routed.
- The other units of the layout build are too large for one layout run here.
  sm_dma and sm_cmd have about 66,000 and 68,000 cells, and sm_ntt, sm_spad,
  sm_bconv and sm_mac 290,000 to 410,000 each, while the detailed router of
  sm_seq already needed 9.2 GiB for its 28,000 cells. ``BUTTERFLIES``,
  ``LOGN_MAX`` and ``L_MAX`` are at their smallest tested values, so these
  units need a finer split (for example sm_bconv's 111,000-cell output FIFO
  in flops, or sm_mac's lanes) before ``make pnr`` can pass. sm_dma was synthesized for layout (63,342 cells) and
  not placed, and the others were not started.
- ``make gls`` has not been run on a netlist of the whole layout build,
  because its synthesis did not finish. It passes with the sm_seq netlist in
  place of its RTL (README).

Verification
------------

- The read-before-write proof has an unbounded part on the scoreboard and the
  ready bits at a reduced size, and a bounded part on the whole of sm_seq to
  40 cycles from reset. That is half of the smallest command (80 cycles for
  MUL with l = k = dnum = 1), because ``abc bmc3`` already spends about two
  minutes on the 40th cycle and each further cycle costs about a quarter more.
  The rest of every program is checked in simulation by ``sm_seq_order_chk``.
- ``make formal`` does not meet its aim of about 10 minutes on four cores. The
  bounded ``slot_free`` and ``limb_free`` tasks of the read-before-write proof
  need 20 and 14 minutes of CPU time, and the whole target took 29 minutes
  with ``JOBS=4`` on a shared machine (9 minutes 32 seconds with ``JOBS=8``).
- CI (``.ci/run``) passes in 50 minutes on 8 cores, above the aim of half an
  hour. It has not been run on 2 cores, where it would take several times
  longer and may not fit 120 minutes. The test suite alone took 25 minutes of
  that run.
- The command-ring proof is of safety only (no entry skipped, repeated or
  recorded out of order). That every pending entry is eventually recorded is
  shown in simulation, not proven.
- The NTT bank proof at N = 2^5 covers little on its own. With four
  butterflies there is one lane, and a stage's writes come 10 to 15 cycles
  after its reads, so no cycle at that size holds more than one access. Reads
  and writes in one cycle are first proven in the ``b4_n8`` task, and several
  lanes per cycle in ``b8_n7`` and ``b16_n8``. Ownership and pass order are
  checked in simulation only.
- The reducer proof shows that the Barrett output is below p for every 12-bit
  prime and every input. The stronger statement, that the output equals the
  product mod p, did not finish within five minutes per prime with any engine
  tried, so it is shown by simulation only (unit benches of sm_ntt, sm_mac and
  sm_bconv against independent arithmetic).
- Branches not covered by ``make coverage`` and not excluded: the saturation
  of the command cycle counter in ``sm_cmd_ring`` (reached only after
  2^32 - 1 cycles, about 12 s at 360 MHz, which no simulation runs), the
  default arm of the state case in ``sm_bconv_ctl``, the hold of
  ``sm_modmul`` when ``en`` is low (every instance ties ``en`` high), the
  arm of the fold in ``sm_mac_red`` taken when the low 62 bits of a lazy sum
  plus the fold constant reach 2^62 (by reasoning unreachable, because a sum
  of at most two products below p^2 and one residue stays below
  2^63 - 2^31, but neither excluded nor proven), and a read of a register index past the
  file in ``sm_ntt_seed_file``.
- Mutant ``m32`` (sm_bconv_ctl) is waived as equivalent with the reason given
  in its row of ``dv/mutants/mutants.tsv``. An eqy proof of it did not get past
  reading the design.
