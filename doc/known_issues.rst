Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and checks that were not run. Each entry gives the reason. An entry leaves the
list only when the work it names is done and tested.

Design
------


Targets not yet measured
------------------------

- ``make synth`` of the whole default build has not completed. Unit syntheses
  were run: ``sm_modmul`` closes at 360 MHz with 577 ps of setup slack before
  placement (data pins only). The unit synthesis of the rebuilt sm_mac
  (``syn/run_synth.sh -t sm_mac``) has not completed yet. The previous sm_mac,
  with two multiplier sets, synthesized to about 956,000 cells.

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
- ``make coverage`` has not yet completed on one whole-suite run, because the
  instrumented suite takes longer than an hour on two workers. The first
  figures come from ``make test COVERAGE=1`` data of all seven unit benches and
  44 top-level runs on the default and 128-bit builds, collected in parts on
  the same RTL and read with ``dv/cover/report.py --partial``: 99.9 % of lines
  (1,482 of 1,484) and 99.9 % of branches (1,455 of 1,457), against 90 % each.
  The top-level cases of the small, mid and L_MAX builds and the bench
  self-tests were not in that data. The data predate the split of sm_seq and
  sm_ntt_seed and the new sm_mac and sm_bconv. After those were merged, nine
  top-level tests were rerun with coverage only as a check: they pass and hit
  the same cover points.
- The cover point ``c_record_page_end`` (design review row 3, a completion
  record written to the last slot of a 4 KiB page) is never hit. The case
  layout of the model and the plain bench setup both put a completion ring of
  at most 16 entries at a page start, so the record half of row 3 has no test.
  It needs a bench test with a completion ring that reaches the end of a page.
- ``c_abort_held_request`` of the sm_bconv checker is listed in
  ``dv/cover/points`` but not yet written, so ``make coverage`` fails on it.
- Two branch arms were not covered in that data and are not yet explained:
  the else arm of ``index < REGS`` in ``read_source`` (now in
  sm_ntt_seed_file) and the default of the state case in sm_bconv.
- The netlist of ``make synth`` has not been simulated, and ``make pnr`` has
  not been run.
