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

- The depth-5 circuit on twenty seeds (``make e2e``, target 19 of 20) has not
  been run to completion. Seed 1 and a second circuit on binary polynomials
  pass in ``make test`` and decrypt correctly.
- ``make synth`` of the whole default build has not been run on the reworked
  sm_mac. Unit syntheses of sm_cmd, sm_dma and sm_seq close at 360 MHz before
  placement (README). The unit syntheses of sm_spad, sm_ntt, sm_bconv and
  sm_scale did not finish. The hierarchical flow maps every ``sm_modmul``
  instance with ABC on its own, about three minutes each with the speed
  script, so plain mapping of sm_ntt alone would take about three hours.
- ``make pnr`` has not completed on any unit. sm_seq (``syn/run_pnr.sh -t
  sm_seq``) was placed at 41 % utilization, its clock tree built with no setup
  or hold violation, and global routing finished with a worst setup slack of
  +649 ps and a worst hold slack of +42 ps over both corners (estimated
  parasitics), but detailed routing was stopped. The other units of the layout
  build were not started, and the synthesized cell count of the whole layout
  build was not measured. Because no run reached the final report, the
  per-corner report (``syn/pnr/signoff.tcl``) and its reader
  (``syn/pnr/check.py``) have not yet been run on a routed unit.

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

- The reducer proof shows that the Barrett output is below p for every 12-bit
  prime and every input. The stronger statement, that the output equals the
  product mod p, did not finish within five minutes per prime with any engine
  tried, so it is shown by simulation only (unit benches of sm_ntt, sm_mac and
  sm_bconv against independent arithmetic).
- Coverage (``make coverage``: line, branch and cover points, with the 90 %
  goal) has not been run.
- ``make gls`` has not been run on a netlist of the whole layout build,
  because its synthesis did not finish. It passes with the sm_seq netlist in
  place of its RTL (README).
