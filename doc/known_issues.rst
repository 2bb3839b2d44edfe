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
- During an abort, sm_bconv withdraws a scratchpad request that has not been
  granted, although the port contract asks a client to hold its request. The
  arbiter keeps no state for a pending request, so nothing is lost, but the
  scratchpad checker's hold assertion can fire if an abort meets a held request
  of sm_bconv.
- MODUP and PCONV column passes run at 76 to 89 % of their ideal rate, because
  the converter's output FIFO of 16 entries fills. LIFT runs 20 % slow at
  N = 2^12 with a 300-cycle memory because only two input tiles are buffered.
  Both are measured by the sm_bconv unit bench.

Targets not yet measured
------------------------

- ``make synth`` of the whole default build has not completed. Unit syntheses
  were run: ``sm_modmul`` closes at 360 MHz with 577 ps of setup slack before
  placement (data pins only). sm_mac synthesizes to about 956,000 cells, far
  more than planned, and needs a look at its multipliers.

Verification
------------

- The formal proofs of bank distinctness at N = 2^5 with four butterflies, of
  no limb read before its producer has written it, and of no command lost or
  duplicated are not yet part of ``make formal``. The matching concurrent
  assertions run in every simulation (``sm_ntt_chk``, ``sm_seq_chk``,
  ``sm_cmd_chk``).
- The 30 mutants of ``dv/mutants/mutants.tsv`` are drawn and committed, and
  ``make mutants`` runs them, but not yet in CI. 23 are killed by their unit
  benches, m28 is proved equivalent with eqy, and m09 and m30 are gone
  because their lines moved. Four survive and need a new assertion or an
  equivalence proof: m15 (sm_ntt, reset value never read, believed
  equivalent), m17 (sm_ntt seed program restart), m20 (sm_mac multiplier
  valid on reset) and m23 (sm_bconv table read on reset). A first run of all
  30 was started before the table was committed. The committed rows are
  exactly what ``draw.py`` gives on that commit, and every recorded result
  comes from a later run.

- ``test_slverr_column`` hits the sm_bconv withdrawal described under Design.
  Three of its nine points (``TEN2.1-b5-default``, ``CP2.0-b3-fast_in_order``
  and ``Z1.5-b30-default``) stop with ``u_sm_spad_chk.g_port[6].a_hold`` on
  the tile read port, so their record, halt and resume checks do not run.
  The test marks exactly this assertion as an expected failure and fails on
  any other error. With seed 1 the first point stops at cycle 128,023, after
  SLVERR on the fifth burst of c2 limb 1 in the ``TEN`` region (read by
  SCALE_A of c2). The other six points pass, one of them with 32 output
  bursts issued before the error.

- The reducer proof shows that the Barrett output is below p for every 12-bit
  prime and every input. The stronger statement, that the output equals the
  product mod p, did not finish within five minutes per prime with any engine
  tried, so it is shown by simulation only (unit benches of sm_ntt, sm_mac and
  sm_bconv against independent arithmetic).
- Coverage (``make coverage``: line, branch and cover points, with the 90 %
  goal) has not been run.
- The netlist of ``make synth`` has not been simulated, and ``make pnr`` has
  not been run.
