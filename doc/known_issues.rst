Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and checks that were not run. Each entry gives the reason. An entry leaves the
list only when the work it names is done and tested.

Design
------

- Column passes reach their ideal streaming rate against a 300-cycle memory,
  but every pass still pays a fixed 660 to 700 cycles for its constant load,
  the first tile's latency and the last tile's write responses, because
  consecutive column passes do not overlap. PCONV at l = 1 and N = 2^12 runs at
  61 % of its ideal rate for this reason (sm_bconv unit bench,
  ``make test``).

Missed targets
--------------

- ``make pnr`` does not pass on the whole layout build. It was tried twice.
  The first run of sm_seq was stopped in detailed routing. The second routed
  sm_seq with no DRC violation, no unrouted net and positive setup and hold
  slack at WC and BC (README), which is the best result so far. The other units
  of the layout build are too large for one layout run here. sm_dma and sm_cmd
  have about 66,000 and 68,000 cells, and sm_ntt, sm_spad, sm_bconv and sm_mac
  290,000 to 410,000 each, while the detailed router of sm_seq already needed
  9.2 GiB for its 28,000 cells. ``BUTTERFLIES``, ``LOGN_MAX`` and ``L_MAX``
  are at their smallest tested values, so these units need a finer split (for
  example sm_bconv's 111,000-cell output FIFO in flops, or sm_mac's lanes)
  before ``make pnr`` can pass. sm_dma was synthesized for layout (63,342
  cells) and not placed, and the others were not started.
- ``make gls`` has not passed on the netlist of the whole layout build
  (1,509,653 cells). Icarus was killed for lack of memory at 10.4 GB while it
  compiled that netlist, on a machine shared with a layout and a synthesis.
  With the synthesized sm_cmd, sm_dma and sm_seq of the layout build in place
  of their RTL (``GLS_UNITS="sm_cmd sm_dma sm_seq" make gls``), which between
  them drive every control output, the reset check from X passes, but the
  model case ``mulrelin_l1`` fails. The bench's ``a_wlast_beat`` assertion
  (``dv/tb/sm_tb_chk.sv``) fires at 19,935 ns, about cycle 1,993, so WLAST of
  the synthesized sm_dma does not fall on the last beat of the first write
  burst that the bench checks. The RTL passes the same case and every other
  test. The cause is not yet known. It may be a difference between the
  simulated and the synthesized sm_dma write channel, which would corrupt
  write bursts in silicon, or an effect of simulating the netlist, and it must
  be found before tape-out. With the sm_seq netlist alone, both the reset
  check and ``mulrelin_l1`` pass (README). This was the second attempt. The
  first could not start, because the synthesis of the layout build had not
  finished.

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
  with ``JOBS=4`` on a shared machine. With the MAC fold and sampled reducer
  value proofs added, it took 15 minutes 27 seconds with ``JOBS=8`` in the
  last CI run.
- CI (``.ci/run``) passed in 63 minutes on 8 cores in its last run, shared
  with a gate-level build, above the aim of half an hour. It has not been run to
  the end on 2 cores. One run of ``.ci/run`` on a clean clone pinned to two
  cores (``taskset -c 0,1``) passed lint, elab, ``make test COVERAGE=1`` (119
  items) and ``coverage`` in 93 minutes, with a layout run sharing those
  cores, and was stopped in ``formal`` when our time ran out. Its CPU records
  (``python3 dv/tests/cpu_report.py``) give 129 CPU minutes for the test
  suite. That is 27 for the eight tb_top builds, 24 for the unit benches and
  75 for the simulations, of which the two e2e cases and their two chained
  runs take 28. The reducer range proof took 12 CPU minutes in that run.
  The mutants need about 30 CPU minutes, estimated from the
  baselines and two rows with ccache, and ``formal`` needs at least 20
  minutes because ``slot_free`` is a single task. On two free cores CI should
  therefore have taken between 100 and 120 minutes, at the limit. Since then
  the acceptance tests (``dv/tests/test_accept.py``, about 59 CPU minutes of
  simulation and two more tb_top builds), the MAC fold proof and the sampled
  reducer value proof (about 11 CPU minutes together) joined CI, so on two
  cores it would now take about 140 to 160 minutes and miss the 120-minute
  limit. On eight cores it fits.
- The command-ring proof is of safety only (no entry skipped, repeated or
  recorded out of order). That every pending entry is eventually recorded is
  shown in simulation, not proven.
- The NTT bank proof at N = 2^5 covers little on its own. With four
  butterflies there is one lane, and a stage's writes come 10 to 15 cycles
  after its reads, so no cycle at that size holds more than one access. Reads
  and writes in one cycle are first proven in the ``b4_n8`` task, and several
  lanes per cycle in ``b8_n7`` and ``b16_n8``. Ownership and pass order are
  checked in simulation only.
- The reducer value proof (``modred_value``) has no concurrent SVA
  counterpart. In simulation the value is checked by the unit benches of
  sm_ntt, sm_mac and sm_bconv against independent arithmetic. Its 255 tasks
  take about 77 minutes of CPU time, so ``make formal`` (and CI) proves 33 of
  the primes, every eighth and the two ends, and only ``make formal-all``
  proves them all. The full set passed once, in 74 minutes of wall clock with
  ``JOBS=2`` on a loaded 8-core machine.
- Branches not covered by ``make coverage`` and not excluded: the saturation
  of the command cycle counter in ``sm_cmd_ring`` (reached only after
  2^32 - 1 cycles, about 12 s at 360 MHz, which no simulation runs), the
  default arm of the state case in ``sm_bconv_ctl``, the hold of
  ``sm_modmul`` when ``en`` is low (every instance ties ``en`` high), and a
  read of a register index past the file in ``sm_ntt_seed_file``.
- The fold arm of ``sm_mac_red`` is excluded from coverage on the strength of
  ``mac_fold`` (``make formal``), which proves it unreachable at one lane
  group (four butterflies). The eight- and sixteen-butterfly schedules and the
  operands of the Karatsuba product are not covered by that proof, and the
  bound of a closed sum is not yet asserted as concurrent SVA in simulation.
- Mutant ``m32`` (sm_bconv_ctl) is waived as equivalent with the reason given
  in its row of ``dv/mutants/mutants.tsv``, and no proof of it passes yet.
  With the eqy configuration changed by hand (not committed) to read a design
  without black boxes and to optimize it before its reset simulation, eqy
  proves every partition except
  the one of ``state_reg``, where the register pipe of constant reads becomes
  a free input. A SymbiYosys miter of the two modules passes its base case to
  6 cycles from reset, but its induction fails at depth 3 on unreachable
  states and did not finish at depth 6 within 8 minutes.
- ``interface.rst`` does not say which value a register read returns when
  it is taken in the same cycle as a write to the same register, or that
  either value may be returned. ``test_accept.py::test_interface_rule``
  (``axil_write_read``) therefore accepts the old or the new value and only
  logs the counts. On seed 1 all 88 such pairs were taken in one cycle, and
  the read returned the new value in 16 of them.
- ``ERR_INFO`` and ``ERR_ADDR`` keep the error of a failed command after the
  next descriptor fetch has started, and after that command has completed
  as ``DONE``. ``interface.rst`` says that the start of every descriptor
  fetch clears them. ``test_accept.py::test_random_rule`` fails on this in
  all three runs and is marked xfail. In ``error_rules_key`` (seed 131,
  default build) the first command gets DECERR on a key read, and once the
  queued copy's fetch has started ``ERR_INFO`` still reads 0x00000103
  instead of zero.
