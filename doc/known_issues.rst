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

Rotation engine
---------------

- ``sm_rot_top`` runs ROTATE, CONJ and GALOIS end to end, bit-exact and
  decrypting to the rotated slots, in the 16 rotation items of ``make test``
  and the 19 more of ``make regress``. ROTATE meets its utilization target
  and the rotate-and-sum circuit its end-to-end target (README). These checks
  of the rotation engine have not been made yet: ``make synth`` of
  ``sm_rot_top``, cover points for the rotation corners, and the layout of
  sm_auto. ``make synth`` of ``sm_top`` now includes the rotation options
  (``doc/implementation.rst``), but the synthesis of release 1.0 predates both
  them and the register files, so no figure shows the cells of the options
  alone. A coarse Yosys count of sm_top at the reduced build gave 15,771
  word-level cells before and after them. The one-seed run of the rotate-and-sum circuit
  (``test_rot_e2e``) is in ``make regress`` only, because it was added after
  the last two-core measurement of CI.
- The bounded rotation tasks of the read-before-write proof (``rot_slot`` and
  ``rot_limb``, 40 cycles from reset) run only in ``make formal-all``. At 40
  cycles they reach the hoisted key loads and the first AUTO of c1, not MODUP,
  KEYIP or FINISH, so the rest of the ROTATE program is checked in simulation
  only, by ``sm_seq_order_chk``.
- The rotation program reads the even c0 limbs before the first FINISH only
  because their slots are reused by a KEYIP that the FINISH waits on, not
  through a dependency of its own. ``a_input_read_first`` checks the rule in
  every simulation, and no proof covers it.
- ``sm_rot_top.f`` and ``sm_rot_chk.f`` repeat the file lists of ``sm_top`` by
  hand, so a file added to one list must be added to the other.

Missed targets
--------------

- ``make pnr`` does not pass on the whole layout build. sm_seq is routed
  whole. Of the other units only blocks are routed, each on its own with no
  DRC violation, no unrouted net and positive setup and hold slack at WC and
  BC: sm_dma_wr, sm_dma_rd, sm_cmd_ring, sm_cmd_tables, sm_ntt_butterfly,
  sm_modmul, sm_ntt_addr, sm_spad_arb, sm_bconv_pe, sm_bconv_feed,
  sm_bconv_ctl, sm_bconv_tiles and sm_scale_red (``doc/implementation.rst``).
  A block of more than about 40,000 cells would need more memory in the
  detailed router than our shared 24 GB machine can give one run. That leaves
  out sm_ntt_twiddle (65,899 cells), sm_bconv_in (43,329), and in sm_mac the
  lanes, the accumulators and the reducer (48,304, 43,669 and 89,867), none
  of which has a size parameter. sm_cmd, at 8,916 cells since its tables
  moved into register files, would fit whole but has not been run.
  sm_ntt_seed and sm_mac_port would fit but were not run for lack of time. The
  layout of sm_mac_out stopped in pin placement, because its 1,390 ports do
  not fit on the edge of a die at 40 % utilization. The registers and port
  selection of the scratchpad banks, the rest of sm_bconv_wr and sm_scale,
  the datapath and control around the routed blocks, the register slave of
  sm_cmd and the glue of sm_dma and sm_top are in no module that was laid
  out. ``make pnr`` lays out sm_seq and the routed blocks one after the other
  and then fails, naming what is not laid out (``PNR_MISSING`` in the
  Makefile).
- The layout configuration now repairs hold with a 30 ps margin
  (``HOLD_SLACK_MARGIN``), which sm_cmd_tables needed. The other twelve routed
  blocks and sm_seq were laid out before it was set, without any hold repair,
  and have not been laid out again with it. Their figures are those of the
  configuration without the margin, so ``make pnr`` will not reproduce them
  exactly. The margin only adds hold buffers.
- ``make gls`` has not passed on the netlist of the whole layout build
  (1,509,653 cells), because neither simulator holds it on this machine
  (24 GB, shared). Icarus was stopped at 14.6 GB while it compiled that
  netlist with the ASAP7 cell models, and at 14.8 GB with the cells' Liberty
  functions as plain Verilog models in their place. Flattening it for
  Verilator, or for Icarus with flops starting at X, was stopped at 12.3 GB
  while Yosys still read it. At the 27 kB per cell that the flattening of
  sm_ntt took (7.9 GB for 293,057 cells), it needs about 40 GB. This was the
  second attempt at the whole netlist, after Icarus was killed at 10.4 GB in
  the first. We therefore checked every unit one at a time, its netlist in
  place of its RTL (``GLS_UNITS=sm_ntt make gls`` and so on), and both checks
  pass with each of the seven units and with sm_cmd, sm_dma and sm_seq
  together (``doc/implementation.rst``). For sm_bconv and sm_spad we checked their modules from
  the netlist of the whole layout build, put where the script looks for a
  unit netlist, since their RTL has not changed since that synthesis. The
  other units were synthesized from the RTL of that time. Except for sm_cmd,
  these checks predate the register file of sm_bconv_wr's output FIFO and the
  ports added for the rotation engine, and have not been run again since.
  sm_cmd, with its prime-table register files and the ring index change,
  passes both checks (``GLS_UNITS=sm_cmd make gls``).

Verification
------------

- In Icarus, started from X with the cell models, bit 1 of ``count_reg[16]``
  in the read-side transfer table of the sm_dma netlist stays X through reset.
  Its next value has the form (~a & a) | ... with ``a`` taken from the flop
  itself, which a four-valued simulator cannot resolve, while the circuit
  resets it. It is not a control output, so the reset check passes, but a
  gate-level bench that compares such internal values must expect it.
- The read-before-write proof has an unbounded part on the scoreboard and the
  ready bits at a reduced size, and a bounded part on the whole of sm_seq to
  40 cycles from reset. That is half of the smallest command (80 cycles for
  MUL with l = k = dnum = 1), because ``abc bmc3`` already spends about a
  minute on the 40th cycle and each further cycle costs about a third more.
  The rest of every program is checked in simulation by ``sm_seq_order_chk``.
- ``make formal`` has not been timed on four free cores against its aim of
  about 10 minutes. The bounded read-before-write tasks were cut down
  (``dv/formal/README.rst``), and the reducer range proof now runs on the
  sample of 33 primes. ``make formal JOBS=1`` then took 18.5 minutes of CPU
  time (``build/formal/cpu.jsonl``), of which the read-before-write proof took
  8.5, the NTT bank proof 4.2, the MAC fold proof 2.4, the reducer value proof
  2.1, the reducer range proof 0.7 and the command ring proof 0.4. It ran for
  52 minutes of wall time, on a shared 8-core machine at a load average of
  about 18.
- CI has not been shown to pass within 100 minutes on two cores in one run,
  and it misses its aim of half an hour there. A run of ``.ci/run`` on a clean
  clone pinned to cores 0 and 1, with every other process of the machine
  moved to cores 2 to 7, took 1.7 minutes for lint and elab side by side,
  33.7 minutes for the 102 test items with coverage and 20.1 minutes for
  ``make formal``, 60.5 minutes of ``make ci`` in all before the mutants
  stopped on a full disk. Its coverage report failed on two exclusions whose
  lines had moved and on a cover point that the FIFO's credits rule out, and
  the ``bconv_equiv`` proof could not place m32, whose text now stands on two
  lines. The later commits fix all four, and the coverage report and the
  proof pass on them. An earlier two-core run, before the rotation tests,
  took 18.1 minutes for 35 mutant rows, so the whole run is expected at
  about 80 minutes, which has still to be shown. On eight cores, shared with
  two layout runs, a clean clone of the present content passed ``.ci/run``
  in 22.5 minutes of ``make ci``. A CI run also needs about 15 GB of
  disk, 8 GB of it for the build folders of the mutants.
- Before placement the whole-block timing of ``make synth`` drives the
  reset net from the port of sm_top to its 318 unit inputs with a zero
  transition, because that net has no buffer tree yet. The reset buffers
  inside the units and the logic behind them are timed. The buffer tree of
  that top-level net is timed in no run, because sm_top is not laid out.
- The bench checks the traffic after an AXI error from the port only. It
  counts the bursts presented after the cycle of the failing handshake, so a
  burst whose valid rises in that same cycle is not counted, and it cannot
  tell a burst that the engine queued before the error from one issued after
  it. In the other error runs of ``make test`` at most one write and two
  reads followed the error, so only ``test_output_error`` loads the limit of
  three writes.
- The command-ring progress proof assumes that sm_dma and sm_seq answer every
  request. That sm_seq completes every command is shown in simulation only.
  The simulation checks the bound in the engine's own cycles, not the bound in
  cycles, because the response times of the benches are not bounded.
- The NTT bank proof at N = 2^5 covers little on its own. With four
  butterflies there is one lane, and a stage's writes come 10 to 15 cycles
  after its reads, so no cycle at that size holds more than one access. Reads
  and writes in one cycle are first proven in the ``b4_n8`` task, and several
  lanes per cycle in ``b8_n7`` and ``b16_n8``. Ownership and pass order are
  checked in simulation only.
- ``make formal`` (and CI) proves the reducer range (``modred``) and value
  (``modred_value``) at 33 of the 255 12-bit primes, every eighth and the two
  ends, to keep CI short. Only ``make formal-all`` proves them at every prime.
  In simulation ``a_value`` checks every reducer of the sm_ntt, sm_mac and
  sm_bconv unit benches, but at the top level only one reducer per multiplier
  group, because checking all of them there made the simulation 12 % slower.
- The coverage exclusions in ``dv/cover/exclusions`` name their lines by
  number, and ``make coverage`` checks only that a coverage point of the named
  kind stands on each. An edit that moves the code can therefore leave an
  exclusion on another line of the same kind. This happened once, when the
  rotation build added lines to sm_seq: two exclusions sat on the settle state
  and the parameter check until they were moved back by hand. The lines of
  every exclusion must be read again after an edit of its file.
- Branches not covered by ``make coverage`` and not excluded: the saturation
  of the command cycle counter in ``sm_cmd_ring`` (reached only after
  2^32 - 1 cycles, about 12 s at 360 MHz, which no simulation runs), the
  default arm of the state case in ``sm_bconv_ctl``, the hold of
  ``sm_modmul`` when ``en`` is low (every instance ties ``en`` high), and a
  read of a register index past the file in ``sm_ntt_seed_file``.
- The fold arm of ``sm_mac_red`` is excluded from coverage on the strength of
  ``mac_fold`` (``make formal``), which proves it unreachable at one lane
  group (four butterflies). The eight- and sixteen-butterfly schedules and the
  operands of the Karatsuba product are not covered by that proof. They are
  checked at every build in simulation only, by ``a_sum_bound`` and
  ``a_fold_unused``.
- The bench's AXI4-Lite master presents a write and a read together, so the
  top-level test ``axil_write_read`` only meets the case in which the read
  returns the old value. The other orders of a read against a write are
  checked in the sm_cmd unit bench and by ``a_read_after_write``, which follows
  only full 32-bit words that nothing but the host changes.
