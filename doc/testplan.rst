Test plan
=========

Every expected value comes from the Python model in ``dv/model`` or from an
independent implementation in a unit bench, never from the design. The model
and the top-level testbench were written from ``interface.rst`` without reading
the RTL. This page lists what each test shows and the cover points that the
coverage run must hit. The status of each item is kept in
``known_issues.rst`` and the README, not here.

Every simulation of ``make test`` starts from random state. The top-level
tests and the unit run scripts pass ``+verilator+rand+reset+2`` with the run's
``+verilator+seed+N``, so every 4-state variable of the design that no reset
sets starts at a value drawn from the seed, while the bench's own state is
declared or reset.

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
   * - ``cpl_ring_page_end``
     - A 64-entry completion ring placed at offset 0x800 of a page and wrapped
       twice, so 131 records include two in the last 32 bytes of the page.
       The ring is the only writable window and each slot is filled with a
       pattern before its record, so every word of every record is checked.
       Runs on the default, small and narrow builds and hits
       ``c_record_page_end``
   * - ``table_write_while_active``
     - Table writes refused between queued commands
   * - ``bad_param``
     - Each validation rule ends the command with ``BAD_PARAM``
   * - ``in_place``
     - The first command with ``ADDR_OUT`` equal to ``ADDR_A`` (MUL_RELIN at
       l = 1, and MUL at l = 8, whose c2 also covers the start of b) or to
       ``ADDR_B`` (MUL_RELIN at l = 4) is bit-exact, and the memory BFM
       reports no write that overlaps a read in flight. Unlike the rest of
       the bench, this test was written with the RTL at hand
   * - ``test_bfm_selftest``, ``test_checker_catches``
     - The memory BFM and the protocol checker against a register model and
       a random AXI4 master, and each injected protocol violation reported by
       its own assertion or memory message
   * - ``test_accept.py::test_random_case``
     - Random cases on fixed seeds, built by ``dv/tests/accept_cases.py``
       from the model on every build that is simulated. Each seed draws one
       to three parameter sets (log2 N up to the build's ``LOGN_MAX``, l up
       to ``L_MAX``, every dnum, t from 2 to 2^17 + 1 with even and
       composite values, k above the host's minimum, primes from the top,
       bottom or middle of the range) in random set slots, places the q, B
       and P runs in random order and gaps of the prime table (often up to
       entry 31) and the constant directories and blocks anywhere in the
       RAM (often ending at word 8191). It runs two to four MUL and
       MUL_RELIN commands, some squaring one ciphertext, through rings of
       random size (up to a size field above 12) at random aligned bases,
       with garbage in reserved register bits, the bits of ``*_BASE_HI``
       above ``AXI_ADDR_W``, descriptor bytes 40 to 63, address bits above
       ``AXI_ADDR_W``, the unused key address of MUL and the upper bits of
       ``CMD_TAIL``, a random ``IRQ_ENABLE`` and memory and register-port
       timing drawn from the seed, with random write strobes on the register
       port (which the block ignores). The model is given the same register
       writes and descriptors, garbage included, so its own handling of
       these bits and of a size field above 12 is checked too. Some
       commands take crafted inputs next to the LIFT and SCALE_A decisions
       at one half. When the commands go in two doorbells, the host may
       move both rings and the workspace and change ``IRQ_ENABLE`` while
       idle in between. Every region (ciphertexts, key, output, workspace
       and both rings) is placed at a random aligned address of the 40-bit
       space, below 64 MiB, between 64 MiB and 4 GiB, above 4 GiB, or
       across a multiple of 4 GiB. The memory model keeps its first 64 MiB
       as one array and makes 4 KiB pages above it on first write, and it
       reports a read of a page that was never loaded or written. The output
       of a command overlaps its a or b input in four of ten commands, by a
       random whole number of pages in either direction or in place, and
       the model reads both inputs before it writes. About a third of the
       case's register writes, and a seed-drawn share of the host's later
       accesses, go to a random byte offset inside their word, and while
       commands run the host writes ``CTRL`` with ``RESUME`` or
       ``FATAL_CLEAR`` at random polls, which must change nothing. Besides
       the usual builds it runs ``b4`` and ``b8``
       (``BUTTERFLIES`` 4 and 8 at ``LOGN_MAX`` 14) at N = 2^13 and 2^14,
       and l = ``L_MAX`` on the ``lmax`` builds
   * - ``test_accept.py::test_random_error``
     - SLVERR or DECERR on a burst drawn from the seed (key, input and
       workspace reads, workspace and output writes), and reset in traffic,
       on random cases of the default, mid and small builds
   * - ``test_accept.py::test_directed``, ``enable_clear``
     - ``CTRL.ENABLE`` cleared while a command runs: that command completes,
       nothing is fetched with two commands queued, also after the same tail
       is written again or ``RESUME`` is written, the tables refuse access,
       and setting ENABLE runs them, with a doorbell rung while one of them
       runs
   * - ``test_accept.py::test_directed``, ``set_write_while_halted``
     - While halted with a command queued, SET, PRIME and CONST take writes
       and CONST reads return data. ``RESUME`` written with ENABLE clear
       leaves the halt without a fetch, and once ENABLE is set the queued
       command runs bit-exact on a set written while halted
   * - ``test_accept.py::test_directed``, ``fatal_after_command``
     - SLVERR on the record write of a command that computed its result:
       the output is complete, ``FATAL`` stops the engine with ``CMD_HEAD``
       and ``CPL_TAIL`` unchanged and the tables refuse writes, and
       ``FATAL_CLEAR`` writes the same record again before a queued copy
       runs bit-exact
   * - ``test_accept.py::test_directed``, others
     - Reset in traffic on the small and mid builds, and a key fetch error
       on the mid build
   * - ``test_accept.py::test_interface_rule``, ``reset_halted``,
       ``reset_fatal``
     - Reset while the ring is halted by a ``BAD_PARAM`` record (default
       build) or stopped by a record write error (mid build), with a second
       command queued. Afterwards every register of the map reads its reset
       value, no set is valid, nothing is fetched, and once the host sets the
       engine up again the case's first command runs bit-exact from entry 0
   * - ``test_accept.py::test_interface_rule``, ``axil_write_read``
     - A write and a read presented to the register slave in the same
       cycle, 176 times over eleven registers (RW, index, table, constant
       RAM and ``CTRL``). Both complete with OKAY, the written value sticks,
       and a read of another register returns its own value. The
       specification does not say which value a read of the register being
       written returns, so either is accepted and both counts are logged
   * - ``test_accept.py::test_interface_rule``, ``w1c_same_cycle``
     - A write of one to ``IRQ_STATUS.RECORD`` and to ``IRQ_STATUS.HALT``
       moved cycle by cycle across the set of that bit by a record. The
       record's write response and the register write's BREADY are held and
       let go at chosen cycles, and irq shows the bit each cycle. A bit set
       before the clear takes effect must end clear, and one set in that
       cycle or later must end set. A clear alone must drop irq in the cycle
       after its handshake. The test fails unless both bits meet their clear
       in the same cycle at least once
   * - ``test_accept.py::test_interface_rule``, ``rw_error``,
       ``rw_error_mid``
     - The first read error (SLVERR) and the first write error (DECERR) of a
       MUL_RELIN taken in the same cycle in mid-command. The memory holds
       both until it can send them together. ``ERR_INFO``, ``ERR_ADDR`` and
       the record must name the read, no output write may follow, and the
       command runs bit-exact after ``RESUME``
   * - ``test_accept.py::test_random_rule``, ``error_rules_key``,
       ``error_rules_ws_write``
     - A random case's first command fails on a key read (default build) or
       a workspace write (mid build) drawn from the seed, with a copy queued.
       ``RESUME`` and ``FATAL_CLEAR`` are written at random times while it
       runs and while its record's write response is held, and the ring must
       still halt. While halted, writes to ``ERR_INFO`` and ``ERR_ADDR`` and
       ``FATAL_CLEAR`` change nothing, ``RESUME`` keeps the error registers,
       the next descriptor fetch clears them, and the copy is bit-exact
   * - ``test_accept.py::test_random_rule``, ``fatal_rules``
     - A record write fails on a random case of the small build.
       ``RESUME`` does not clear ``FATAL``, a ``FATAL_CLEAR`` that fails
       again leaves the error registers as they were, and once the fault is
       gone ``FATAL_CLEAR`` with ``ENABLE`` clear writes the same record and
       fetches nothing until ``ENABLE`` is set
   * - ``test_accept.py::test_interface_rule``, ``stop_same_cycle``
     - ``RESUME`` and ``FATAL_CLEAR`` writes moved cycle by cycle across the
       halt or fatal error of a record, with the same holds as
       ``w1c_same_cycle`` and irq showing ``IRQ_STATUS.HALT`` or ``.FATAL``.
       A write that takes effect after the stop must act (a fetch of the
       queued command, or the record written again), and one in the cycle of
       the stop or before it must not. Half the register accesses go to an
       unaligned offset
   * - ``test_accept.py::test_interface_rule``, ``ring4096``
     - 4,098 commands through 4,096-entry command and completion rings above
       4 GiB, with size fields written from 12 to 15. Entries 0, 1, 2,047,
       2,048 and 4,094 to 4,097 run ``mulrelin_l1`` and are checked
       bit-exact. Four of them run back to back across the wrap. The others
       carry a bad opcode and cost a fetch, a record and a ``RESUME``

Unit benches
------------

``dv/unit`` holds benches for the units that are hardest to reach from the top:
sm_ntt (every transform size and butterfly count against the model's transform),
sm_bconv with sm_scale (every conversion and the scaling at the corners, and
aborts while a tile read or write waits for a busy bank), sm_dma
(random transfers against a reordering memory with errors and aborts), sm_spad
(arbitration and NTT ownership), sm_mac (the three operations), sm_cmd
(registers at aligned and unaligned offsets, rings, error records, the error
registers of each command, and ``RESUME`` and ``FATAL_CLEAR`` in every state)
and sm_seq (pass order and dependencies with behavioural units).

Formal
------

SymbiYosys proves the Barrett reducer's output range at 12-bit primes
(``dv/formal/modmul``). At the same primes it proves that the output equals
x mod p, through a quotient error of at most two (``dv/formal/modred_value``).
It proves, unbounded at one lane group, that no lazy sum of sm_mac reaches the
fold arm of ``sm_mac_red`` (``dv/formal/mac_fold``). It proves, unbounded, that the scratchpad accesses of
sm_ntt fall in distinct banks in every cycle, at N = 2^5 with four butterflies
and from N = 2^5 up to 2^8 with four and sixteen and up to 2^7 with eight
(``dv/formal/ntt_banks``). A cover task of depth 224 cycles shows that every
transfer of both directions, the fused one included, reads and writes at
N = 2^5, and that a pass of each direction finishes.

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

The reducer value and the fold bound are asserted as concurrent SVA too.
``sm_modred_chk`` (``a_value``) compares a reducer's output with x mod p of the
input it took three enabled cycles before. It is bound into every reducer of the
sm_ntt, sm_mac and sm_bconv unit benches, and into one reducer per multiplier
group at the top level. ``sm_mac_red_chk`` asserts at every butterfly count
that no sum takes the fold arm (``a_fold_unused``) and that every MAC reducer
group returns its sums mod p (``a_value``), and ``a_sum_bound`` in
``sm_mac_acc_chk`` holds every closed sum to the bound of ``mac_fold``. Unlike
the proofs, these assertions see only the values the tests produce.

Coverage
--------

``make coverage`` reports Verilator line and branch coverage of ``rtl/``
(the bound checkers excluded) over the unit benches and the top-level tests,
merged with ``verilator_coverage``, file by file. The goal is 90 % of lines and
90 % of branches. A branch is one arm of an ``if``, ``case`` or ``?:``. A line
that no test reaches gets a test, and it is excluded only when it cannot be
reached. Every exclusion is listed, with its reason, in ``dv/cover/exclusions``.

The suite is simulated once. ``make test COVERAGE=1`` builds every bench with
``--coverage-line --coverage-user`` into ``build/cov`` and keeps one data file
per simulation, and ``make coverage`` merges and reports them. When the data are
missing, come from other sources or from a failed run, ``make coverage`` runs
the suite itself first. The target fails on a figure below its goal, a cover
point that is never hit, a listed cover point missing from the data, an unused
exclusion, or a data line it cannot parse.

``dv/tests/test_cover.py`` holds top-level runs for corners that the other
tests reach only by chance. ``test_slverr_last_output_write`` puts SLVERR on the
last output burst with write responses in order, which is the latest an error
can reach sm_seq. It was written for the error branch of the settle wait in
sm_seq and showed that branch to be unreachable (see ``dv/cover/exclusions``).

Cover points
------------

Cover points are SVA ``cover property`` statements at the end of the bound
checkers, so they run in every simulation and are counted with
``--coverage-user``. The ones below are listed in ``dv/cover/points``, and
every other cover property of a checker must be hit too.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 30 14 56

   * - Cover point
     - Checker
     - Hit when
   * - ``c_prime_high``
     - sm_seq
     - an NTT pass starts on a prime of at least 2^31 - 2^18
   * - ``c_prime_low``
     - sm_seq
     - an NTT pass starts on the smallest allowed prime, 0x40002001 at
       N = 2^12 and 0x40020001 at 2^13 and 2^14
   * - ``c_scale_half_tie``
     - sm_bconv
     - the SCALE_A fraction S is within 2^-59 of one half
   * - ``c_scale_half_above``, ``c_scale_half_below``
     - sm_bconv
     - the SCALE_A fraction is within 2^-50 above or below one half
   * - ``c_keyip_l1``
     - sm_seq
     - KEYIP with l = 1
   * - ``c_keyip_dnum1``, ``c_keyip_dnum_l``
     - sm_seq
     - KEYIP with dnum = 1, and with dnum = l, at l > 1
   * - ``c_set_change``
     - sm_seq
     - a command on another parameter set is accepted within 64 cycles of the
       previous done record
   * - ``c_slverr_key_fetch``
     - sm_seq
     - a MUL_RELIN sees an AXI error after its first key limb was requested
       and before its last one was

The exact fraction t c / q is never one half, because q is odd. The tie cover
point therefore takes the hardware's view: an estimate S within its own error
bound of one half, which is what a fraction of exactly one half would give.

.. list-table:: Serious rows of the design review
   :header-rows: 1
   :widths: 6 30 14 50

   * - Row
     - Cover point
     - Checker
     - Hit when
   * - 1
     - ``c_ws_load_waits``, ``c_ws_column_waits``
     - sm_seq
     - a workspace LOAD or column pass at the head of its queue waits for a
       limb ready bit
   * - 2
     - ``c_modup_short_digit``
     - sm_seq
     - MODUP starts on the last digit of an uneven split
   * - 3
     - ``c_desc_page_end``, ``c_record_page_end``
     - sm_dma
     - a descriptor fetch or record write at the last slot of a 4 KiB page
   * - 4
     - ``c_halt_queued``, ``c_resume_queued``
     - sm_cmd
     - the ring halts, and is resumed, with a command still queued
   * - 5
     - ``c_reset_mid_traffic``
     - sm_dma
     - reset asserted with read and write bursts outstanding
   * - 6
     - ``c_barrett_minus_2p``
     - sm_ntt
     - the stage 4 select of a Barrett reducer takes r - 2p
   * - 9
     - none
     - 
     - the fault is the size of the synthesized scratchpad, which only
       ``make synth`` shows
   * - 11
     - ``c_relin_back_to_back``
     - sm_seq
     - a MUL_RELIN follows a done MUL_RELIN within 64 cycles, as in the
       circuit test
   * - 12
     - ``c_abort_units_busy``
     - sm_seq
     - an abort starts while an NTT pass and a column pass run
   * - 13
     - ``c_spad_hold_last_word``
     - sm_dma
     - the last word of a read burst waits for its bank
   * - 15
     - ``c_table_write_refused``
     - sm_cmd
     - a table write gets SLVERR while commands are active and the ring runs

.. list-table:: Other cover points
   :header-rows: 1
   :widths: 30 14 56

   * - Cover point
     - Checker
     - Hit when
   * - ``c_op_mul``, ``c_op_mul_relin``
     - sm_seq
     - a command of each opcode is accepted
   * - ``c_status_done``, ``c_status_axi_error``, ``c_status_bad_param``
     - sm_seq
     - a record of each status is handed to sm_cmd
   * - ``c_bad_opcode``, ``c_bad_set_invalid``, ``c_bad_logn``, ``c_bad_l``,
       ``c_bad_dnum``, ``c_bad_k``, ``c_bad_t``, ``c_bad_run``,
       ``c_bad_align``, ``c_bad_p_run``, ``c_bad_directory``
     - sm_seq
     - each validation rule fails alone
   * - ``c_read_interleave``
     - sm_dma
     - a read beat of one ID arrives inside a burst of another
   * - ``c_read_id_reuse``
     - sm_dma
     - a read ID is issued again within 15 cycles of its release
   * - unnamed covers of ``sm_dma_chk``
     - sm_dma
     - all 32 read IDs and all 32 write IDs outstanding, among others
   * - ``c_cmd_ring_wrap``, ``c_cpl_ring_wrap``, ``c_full_wait``
     - sm_cmd
     - the command ring and the completion ring wrap, the engine waits for
       completion-ring room
   * - ``c_ntt_own_client_waits``
     - sm_spad
     - a client waits while sm_ntt owns a group
   * - ``c_keyip_one_digit``, ``c_keyip_one_digit_acc``,
       ``c_keyip_two_digits``, ``c_keyip_two_digits_acc``
     - sm_seq
     - KEYIP over one and two digits, with and without ``acc_in``
   * - ``c_estimate_zero``, ``c_estimate_max``
     - sm_bconv
     - a conversion's fraction estimate v is 0, or equals its input count
   * - ``c_abort_held_request``
     - sm_bconv
     - an abort while a tile read or write of sm_bconv waits for its bank
   * - ``c_value_checked``
     - sm_modred
     - a reducer output is compared with x mod p
   * - ``c_fold_high``
     - sm_mac_red
     - a sum from 2^62 to 2^63 - 1 enters a MAC reducer group
