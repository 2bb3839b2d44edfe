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

Every directed scenario that runs on a model case also runs on the 128-bit
build (test names ending in ``-narrow``), where a limb moves in twice the
beats. The plain scenarios without case data run on the default, small and
narrow builds.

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
   * - ``slverr_column``
     - SLVERR on one workspace limb that only a column pass reads (SCALE_A,
       SCALE_B, MODUP or PCONV), swept over nine limbs, failing tiles and
       memory timings of ``mulrelin_l4_d3``. The abort lands while sm_bconv
       streams tiles. The record must say ``AXI_ERROR`` with the failing
       burst, the ring must halt with a second command queued, no output
       write may follow the error, and the queued command must be bit-exact
       after ``RESUME``
   * - ``ring_wrap``
     - A 64-entry ring wrapped twice
   * - ``cpl_ring_full``
     - The engine waits for completion-ring room
   * - ``table_write_while_active``
     - Table writes refused between queued commands
   * - ``bad_param``
     - Each validation rule ends the command with ``BAD_PARAM``
   * - ``test_bfm_selftest``, ``test_checker_catches``
     - The memory BFM and the protocol checker against a register model and
       a random AXI4 master, and each injected protocol violation reported by
       its own assertion or memory message

Unit benches
------------

``dv/unit`` holds benches for the units that are hardest to reach from the top:
sm_ntt (every transform size and butterfly count against the model's transform),
sm_bconv with sm_scale (every conversion and the scaling at the corners), sm_dma
(random transfers against a reordering memory with errors and aborts), sm_spad
(arbitration and NTT ownership), sm_mac (the three operations), sm_cmd
(registers, rings and error records) and sm_seq (pass order and dependencies
with behavioural units).

Formal
------

SymbiYosys proves the Barrett reducer's output range at 12-bit primes
(``dv/formal/modmul``). The bank-distinctness proof at N = 2^5 with four
butterflies, the read-before-write proof per workspace limb, and the
no-lost-command proof are planned.

Cover points
------------

- Every opcode and status.
- Each validation rule failing alone.
- Read data from two IDs interleaved, and a read ID reused after release.
- All 32 read IDs and all 32 write IDs outstanding at once.
- A burst shortened by a 4 KiB boundary.
- A scratchpad request held for arbitration on the last word of a load.
- Command ring wrap, completion ring full.
- NTT ownership of a group while a client requests it.
- KEYIP with one digit and with two digits, with and without ``acc_in``.
- The fraction estimate at v = 0 and at its largest value.
- An abort while sm_bconv holds a scratchpad request that has not been
  granted (``c_abort_held_request``), reached by ``slverr_column``.
