Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and checks that were not run. Each entry gives the reason. An entry leaves the
list only when the work it names is done and tested.

Design
------

- sm_mac has three groups of eight Barrett multipliers for TENSOR and FINISH
  and sixteen 32x32 multipliers for the unreduced KEYIP products, rather than
  32 identical modular multiply-accumulate lanes. TENSOR needs three products
  per word and its four scratchpad ports hold it to one word every two cycles,
  so a fourth group would stay idle.

Targets not yet measured
------------------------

- The depth-5 circuit on twenty seeds (``make e2e``, target 19 of 20) has not
  been run to completion. Seed 1 and a second circuit on binary polynomials
  pass in ``make test`` and decrypt correctly.
- ``make synth`` of the whole default build has not completed. Unit syntheses
  were run: ``sm_modmul`` closes at 360 MHz with 577 ps of setup slack before
  placement (data pins only). sm_mac synthesizes to about 956,000 cells, far
  more than planned, and needs a look at its multipliers.

Verification
------------

- The read-before-write proof of ``make formal`` checks the whole of sm_seq to
  40 cycles from reset, which is half of the smallest command (80 cycles for
  MUL with l = k = dnum = 1), because ``abc bmc3`` already spends about two
  minutes on the 40th cycle and each further cycle costs about a quarter
  more. Only the scoreboard and the ready bits are
  proven unbounded, at a reduced size. The decoder's slot masks, the routing
  of completions and the rest of every program are checked in simulation by
  ``sm_seq_order_chk``.
- ``make formal`` does not meet its time of about 10 minutes on four cores.
  The sequencer and command-ring proofs alone took 18 minutes 49 seconds with
  ``JOBS=4`` on a shared machine, and the bounded ``slot_free`` and
  ``limb_free`` tasks need 20 and 14 minutes of CPU time. Their depth was kept
  at 40 cycles rather than cut to fit, because it is already less than one
  command.
- The command-ring proof is of safety only (no entry skipped, repeated or
  recorded out of order). That every pending entry is eventually recorded is
  shown in simulation, not proven.
- sm_ntt does not finish a pass when a stage reads for fewer cycles than the
  twiddle warm-up, which happens below N = 2^6 with four butterflies (2^7 with
  eight, 2^8 with sixteen). sm_seq refuses these sizes. The bank proof at
  N = 2^5 therefore runs sm_ntt with a free stand-in for its seed engine, and
  ownership and pass order are checked in simulation only.
- ``make mutants`` is not yet part of ``make ci``. Its last full run
  (``make mutants JOBS=4``, 27.5 minutes on a loaded machine) failed with
  ``m31`` and ``m32`` surviving. ``a_open_count`` in ``sm_ntt_chk`` was added
  after it and kills ``m31`` on a copy, and ``m32`` is waived as equivalent
  with its reason in the table, because an eqy proof of ``sm_bconv_ctl`` did
  not get past reading the design. A full run with both changes has not been
  completed, so no passing run of ``make mutants`` exists yet.
- ``m35`` ran into the runner's 900 s limit in that run, because the perf
  case of ``tb_seq`` then waited 40 M cycles for a hung command. It now waits
  4 M cycles, but this has not been run on ``m35``.

- The reducer proof shows that the Barrett output is below p for every 12-bit
  prime and every input. The stronger statement, that the output equals the
  product mod p, did not finish within five minutes per prime with any engine
  tried, so it is shown by simulation only (unit benches of sm_ntt, sm_mac and
  sm_bconv against independent arithmetic).
- Coverage (``make coverage``: line, branch and cover points, with the 90 %
  goal) has not been run.
- The netlist of ``make synth`` has not been simulated, and ``make pnr`` has
  not been run.
