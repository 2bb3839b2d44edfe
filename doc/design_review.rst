Design review
=============

The plan was reviewed before design work by readers who had not written it and
who had only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. A second reading of the plan added the
last four rows. The table keeps each case, its severity, the fix now in the
design, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - MUL_RELIN at N = 2^14, l = 8, k = 10. One ready flag for the whole c2
       tensor region lets SCALE c2 start after the first of 18 stores, with 16
       stale limbs. Waiting for all writers instead makes MODUP wait on passes
       queued behind it, which deadlocks.
     - serious
     - A ready bit per workspace limb, set when every write to the limb has its
       response. c' and acc are split per polynomial.
     - ``test_workspace_slow_stores``, with a memory model that fails a read
       of a location whose write has no response yet. ``a_ws_load_ready`` and
       ``a_ws_col_ready`` in ``sm_seq_chk``.
   * - 2
     - l = 8, dnum = 5. Digits of ceil(l/dnum) primes leave the last digit
       empty, so its MODUP never completes and the ring hangs.
     - serious
     - Balanced split, in which the first l mod dnum digits get one prime
       more. The model uses the same rule.
     - Cases ``mulrelin_l8_d5``, ``mulrelin_l8_d6``, ``mulrelin_l8_d7`` and
       ``mulrelin_l4_d3``.
   * - 3
     - A 64-entry ring at a page start. A 16-beat fetch of the last descriptor
       crosses into the next 4 KiB page, and a 16-beat record write overwrites
       480 bytes after the record.
     - serious
     - Bursts stop at the transfer end and at every 4 KiB boundary. A
       descriptor is 2 beats (4 at 128 bits) and a record 1 (2).
     - ``ring_wrap64`` and ``cpl_ring_page_end``, with the 4 KiB and write
       window checks of the memory model and ``sm_tb_chk``.
   * - 4
     - Command 7 aborts on a key-fetch SLVERR, command 8 reads its output, gets
       an older ciphertext and reports done.
     - serious
     - Any record other than done halts the ring until the host resumes it.
     - ``error_rules_key`` and ``slverr_column``, which queue a command
       behind the failing one, the other ``slverr_*`` scenarios, and
       ``bad_param``.
   * - 5
     - Reset in mid-burst with the memory side not reset. The next descriptor
       fetch reuses ID 0 and takes stale beats, and a new write burst completes
       an old one.
     - serious
     - Both AXI interfaces share the block's reset with the ``ARESETn``
       meaning. The testbench resets its BFMs with the block.
     - ``reset_mid_traffic`` and ``axil_first_cycle_after_reset``.
   * - 6
     - A Barrett stage with a 32x32 multiply followed by the 33-bit
       subtraction takes about 3.0 ns against 2.78 ns, in every multiplier.
     - serious
     - Stage 3 forms only the low bits of qhat p, and stage 4 does the one
       subtraction with the r, r - p, r - 2p select.
     - A synthesis of ``sm_modmul`` alone (``syn/run_synth.sh``, ASAP7 slow
       corner, before placement) with 577 ps of setup slack, and
       ``make synth``.
   * - 7
     - A single MODDOWN column pass after the last key index reads 40 limbs, a
       tail of at least 82 k cycles (182 k at 128 bits).
     - medium
     - PCONV runs once the P indices are stored, and FINISH completes each q
       limb after its inverse NTT. No tail remains.
     - ``make util``.
   * - 8
     - Program order NTT, TENSOR, INTT, NTT leaves sm_ntt idle while TENSOR
       and KEYIP run, about 52 k cycles.
     - medium
     - The forward NTTs of index j + 1 are issued before the inverse NTTs of
       index j, and some key NTTs before SCALE c2.
     - ``make util``, which reports the idle cycles of sm_ntt.
   * - 9
     - Full synthesis with the scratchpad in flops needs about 8.4 M flops, and
       a fixed 17 x 4 converter cannot shrink for a reduced layout build.
     - serious
     - The RAM wrapper maps banks and the constant RAM to macros and the
       hierarchy is kept. sm_bconv scales with L_MAX and BUTTERFLIES.
     - ``make synth``, and the synthesis of the reduced layout build in
       ``make gls``.
   * - 10
     - SCALE needs 8 x 10 q to B and 10 x 8 B to q constants in one pass,
       18 rows against 16 x 17.
     - low
     - SCALE runs as two column passes, SCALE_A (q and B to B) and SCALE_B
       (B to q), with z in the workspace.
     - sm_bconv unit bench at l = 8, k = 10.
   * - 11
     - Twenty seeds of the depth-5 circuit take about 34 M cycles, too long
       for the quick suite.
     - serious
     - ``make regress`` runs one seed and ``make e2e`` runs every seed as
       parallel jobs and prints the misses. CI leaves the circuit out to stay
       within its two-core time.
     - ``make e2e``, and ``e2e_seed01`` in ``make regress``.
   * - 12
     - SLVERR on a key fetch while SCALE c0 runs in sm_bconv and sm_ntt is in
       a pass. Nothing cancels the running passes, the column queue waits for
       tiles that are never fetched, and an old NTT completion is counted for
       the next command's pass.
     - serious
     - An abort handshake. sm_seq raises ``abort``, each unit drops its
       passes and reports idle once nothing is outstanding, and only then is
       the scoreboard cleared and the record written.
     - ``slverr_key_fetch``, ``slverr_input_fetch``, ``slverr_workspace_read``,
       ``slverr_workspace_write`` and ``slverr_column``, each followed by a
       clean command.
   * - 13
     - The last beat of a LOAD is accepted from AXI but waits for its bank.
       The LOAD is counted complete, the NTT takes the group and reads a stale
       word, and the held write later lands over transformed data.
     - serious
     - A read transfer completes only when its last word has been accepted by
       the scratchpad, for limb loads and tile loads alike.
     - The sm_dma unit bench, whose scratchpad model stalls for long runs and
       which checks that a read completion follows all words of its
       transfer.
   * - 14
     - A record write gets SLVERR. The plan does not say whether the engine
       retries the slot, skips it, or reuses it for the next command.
     - medium
     - ``FATAL_CLEAR`` rewrites the same record to the same slot. The indices
       advance only after an OKAY response.
     - sm_cmd unit bench and ``err_record_fatal``.
   * - 15
     - Table writes between two queued commands are accepted while the second
       descriptor is fetched, so it runs with mixed old and new constants.
     - serious
     - ``ACTIVE`` covers every submitted command without a record, from the
       doorbell on. Table writes are refused all that time unless the ring is
       halted.
     - sm_cmd unit bench and ``table_write_while_active``.

Rotation engine
---------------

The rotation engine's plan was read in the same way, by a reviewer who had
the requirements, the multiply engine's specification and both plans. The
fixes are in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - ROTATE at N = 2^14, l = 8, dnum = 2. MODUP writes all l + alpha = 12
       limbs of a digit, but a converter cut to L_MAX + 1 = 9 elements has no
       element for outputs 9 to 11, and dnum = 1 needs 16. 12 of the 36
       (l, dnum) pairs at L_MAX = 8 fail, and the L_MAX = 2 build fails at
       dnum = 1.
     - serious
     - The rotation build of sm_bconv keeps 2 L_MAX elements and leaves out
       only the kinds ROTATE never uses and the fraction path.
     - The sm_bconv unit bench in its rotation builds (MODUP of every digit at
       l = 8 with dnum 1 to 3, and at L_MAX = 2), and the top-level cases
       ``rot_l8_d1_d5``, ``rot_l8_d3_d8`` and ``rot_steps`` on the small
       build.
   * - R2
     - ROTATE with ADDR_OUT = ADDR_A + LB. If c0 limb i is loaded just before
       its FINISH, the FINISH of q0 writes output limb 0 over c0 limb 1, which
       is read later. Waiting for those reads instead makes an earlier store
       wait on later loads and breaks the scoreboard's no-deadlock argument.
     - serious
     - AUTO of every c0 limb goes through the workspace (``AC0``) before the
       first FINISH in program order.
     - ``rot_overlap`` and ``rot_overlap_l8`` (every offset of 1 to l - 1
       limbs from ADDR_A and from the start of c1, and in place), the
       ``in_place`` scenario, and ``a_input_read_first`` in the sequencer
       checker.
   * - R3
     - FINISH always reads and adds c' on its third port, so FINISH of acc1
       adds whatever limb sits in the named slot and ks1 is wrong.
     - medium
     - A FINISH pass flag (``mac_skip_c``) that skips the c' read and adds
       zero. The multiply engine ties it low.
     - Every bit-exact ROTATE test, the flag's case in the sm_mac unit bench
       and ``a_skip_c_quiet`` in its checker.
   * - R4
     - The prologue before the first KEYIP is AUTO of c1 plus MODUP of every
       digit, about 87 k cycles at N = 2^14, l = 8, dnum = 2, not 35 k.
       Hoisted key NTTs fill about 40 k of it.
     - low
     - The budget was corrected. The expected total stays about 1.1 times the
       butterfly bound.
     - The rotation engine's utilization measurement (``make util``), which
       prints sm_ntt's idle cycles: 108,542 of 810,110 at N = 2^14, l = 8,
       dnum = 2 (README).
