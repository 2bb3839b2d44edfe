Test plan
=========

Every expected value comes from the Python model in ``dv/model`` or from an
independent implementation in a unit bench, never from the design. The model
and the top-level testbench were written from ``interface.rst`` without reading
the RTL. This page lists what each test shows and the cover points that the
coverage run must hit. The status of each item is kept in
``known_issues.rst`` and the README, not here.

Top level
---------

The top-level bench (``dv/tb``) plays a model-generated case: it writes the
tables and rings over AXI4-Lite, runs the case's steps, compares every output
word and completion record with the model, and hands the dumped result back to
the model to be decrypted. The memory BFM returns reads with random latency up
to beyond 300 cycles, out of order across IDs and interleaved, deasserts ready
at random, returns write responses out of order, injects SLVERR or DECERR by
address, and checks 4 KiB crossings and write windows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``mulrelin_l8_d2``
     - MUL_RELIN at N = 2^12, l = 8, dnum = 2 through every unit
   * - ``mul_l8``
     - MUL, three output polynomials
   * - ``mulrelin_l1``
     - l = 1 and dnum = 1
   * - ``mulrelin_l8_d1``, ``mulrelin_l8_d8``
     - dnum equal to 1 and to l
   * - ``mulrelin_l4_d4``, ``mulrelin_l4_d3``, ``mulrelin_l8_d5``,
       ``mulrelin_l8_d6``, ``mulrelin_l8_d7``
     - Balanced digit split with short digits
   * - ``prime_high``, ``prime_low``
     - Primes just below 2^31 and the smallest allowed primes
   * - ``t_max``
     - t = 2^17 + 1
   * - ``scale_edge``
     - Inputs whose t x / q fraction is within 2^-50 of one half, and lift
       inputs next to q/2
   * - ``two_sets``
     - Parameter-set changes between back-to-back commands (N, l and dnum)
   * - ``e2e_seed01``
     - Depth-5 circuit, one seed (``make e2e`` runs twenty)
   * - ``util_n14``
     - Utilization at N = 2^14, l = 8, dnum = 2 with 300-cycle reads and 10 %
       ready deassertion (``make util``)
   * - ``reset_mid_traffic``
     - Reset with bursts outstanding on every channel, then a clean command
   * - ``axil_first_cycle_after_reset``
     - A register access in the first cycle after reset
   * - ``slverr_key_fetch``
     - SLVERR in the middle of a key fetch, with a chained command queued
       behind it: abort, record, halt, resume
   * - ``ring_wrap``
     - A 64-entry ring wrapped twice
   * - ``cpl_ring_full``
     - The engine waits for completion-ring room
   * - ``table_write_while_active``
     - Table writes refused between queued commands
   * - ``bad_param``
     - Each validation rule ends the command with ``BAD_PARAM``

Unit benches
------------

``dv/unit`` holds benches for the units that are hardest to reach from the top:
sm_ntt (every transform size and butterfly count against the model's transform),
sm_bconv with sm_scale (every conversion and the scaling at the corners, and
aborts while a tile read or write waits for a busy bank), sm_dma
(random transfers against a reordering memory with errors and aborts), sm_spad
(arbitration and NTT ownership), sm_mac (the three operations), sm_cmd
(registers, rings and error records) and sm_seq (pass order and dependencies
with behavioural units).

Formal
------

SymbiYosys proves the Barrett reducer's output range at 12-bit primes
(``dv/formal/modmul``). It proves, unbounded, that the scratchpad accesses of
sm_ntt fall in distinct banks in every cycle, at N = 2^5 with four butterflies
and from N = 2^6 to 2^8 with four, eight and sixteen (``dv/formal/ntt_banks``).
A cover task of depth 64 cycles shows that every transfer of both directions,
the fused one included, reads and writes at N = 2^5.

The read-before-write proof (``dv/formal/seq_order``) has an unbounded part and
a bounded part. The unbounded part proves the scoreboard and the workspace
ready bits at a reduced size (two slots, 3-bit counters, four limbs) by
k-induction, for any program and completions in any order. The bounded part
checks the whole of sm_seq at ``LOGN_MAX`` = 12 and ``L_MAX`` = 2 to a depth of
40 cycles from reset, which is half of the 80 cycles of the smallest command
(MUL with l = k = dnum = 1), so the rest of every command is left to
``sm_seq_order_chk`` in simulation.

The no-lost-command proof (``dv/formal/cmd_ring``) is unbounded. It proves by
k-induction on sm_cmd, at every ring size from 1 to 4096 entries, that every
ring entry is fetched, handed to sm_seq and recorded exactly once and in ring
order, across halt and RESUME, failed fetches, failed record writes and ring
wrap. Its cover tasks run to 32 to 44 cycles.

Both properties are also bound as concurrent SVA (``sm_seq_order_chk`` and
``sm_cmd_ring_chk``) in the top-level testbench and in the sm_seq and sm_cmd
unit benches.

Cover points
------------

- Every opcode and status.
- Each validation rule failing alone.
- Read data from two IDs interleaved, and a read ID reused after release.
- All 32 read IDs and all 32 write IDs outstanding at once.
- A burst shortened by a 4 KiB boundary.
- A scratchpad request held for arbitration on the last word of a load.
- An abort while a tile read or write of sm_bconv waits for its bank
  (``c_abort_held_request`` in ``sm_bconv_chk``).
- Command ring wrap, completion ring full.
- NTT ownership of a group while a client requests it.
- KEYIP with one digit and with two digits, with and without ``acc_in``.
- The fraction estimate at v = 0 and at its largest value.
