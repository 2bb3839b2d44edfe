Test plan
=========

Expected values come from the Python model in ``dv/model`` or, in a unit
bench, from an independent implementation. None is taken from the design. The
model and the top-level testbench were written from ``interface.rst`` without
reading the RTL. Results and open items are kept in the README and in
``known_issues.rst``.

Each simulation starts from random state. The top-level tests
and the unit run scripts pass ``+verilator+rand+reset+2`` with the seed of the
run (``+verilator+seed+N``). A variable of the design that no reset sets then
starts at a value drawn from the seed, while the state of the bench is declared
or reset.

Builds
------

The tests run on these builds of ``sm_top`` (``dv/tests/conftest.py``).

========= =============== ============ ========= ==============
Build     ``BUTTERFLIES`` ``LOGN_MAX`` ``L_MAX`` ``AXI_DATA_W``
========= =============== ============ ========= ==============
default   16              14           8         256
narrow    16              14           8         128
small     4               12           2         128
mid       8               13           4         256
lmax3     16              12           3         256
lmax5     8               12           5         128
lmax6     16              13           6         256
lmax7     4               12           7         128
b4        4               14           8         256
b8        8               14           8         256
========= =============== ============ ========= ==============

The lmax builds run ``mulrelin_l1`` and the acceptance cases at l = ``L_MAX``,
and b4 and b8 run acceptance cases at N = 2^13 and 2^14.

CI and make regress
-------------------

CI runs ``make test``, which is the suite without the items that carry the
pytest mark ``regress``, and ``make regress`` runs every item. CI simulates two
models of tb_top, default and small. The small build has four butterflies,
``LOGN_MAX`` = 12, ``L_MAX`` = 2 and the 128-bit port, so it is the cheapest
model to build and run and the one that shows the narrow port. The other eight
builds, and every item on them, run in ``make regress`` only, although
``make lint`` still checks every shipped build in CI.

We chose the CI items so that every unit bench, every corner case of the
requirements and every top-level feature runs at least once, on the smallest
build and case that shows it. Most scenarios run on ``mulrelin_l1`` (one
MUL_RELIN with l = dnum = 1), which simulates in a few CPU seconds. A scenario
that needs several digits or primes runs on ``mulrelin_l4_d3`` or on a random
case of the small build. The unit benches run in full, with every build and
seed of their ``run.sh``.

.. list-table:: Corner cases of the requirements in CI
   :header-rows: 1
   :widths: 26 30 44

   * - Corner
     - CI item
     - Reason
   * - Primes just below 2^31
     - ``test_case[prime_high-default]``
     - The largest allowed prime is in its q base (``test_prime_corners``).
       The case has l = 8, which of the two CI builds only default takes
   * - The smallest allowed prime
     - ``test_case[prime_low-default]``
     - As above, with the smallest prime
   * - t x / q within 2^-50 of one half
     - ``test_case[scale_edge-default]``
     - The crafted inputs fall on both sides of one half, and as near as a
       fraction can come (1/(2q), because q is odd), checked by
       ``test_scale_edge_band``
   * - l = 1 and dnum = 1
     - ``test_case[mulrelin_l1-default]``, ``[mulrelin_l1-small]``
     - The smallest command, decrypted on both builds
   * - dnum = 1 and dnum = l at l > 1
     - ``test_random_case[small-s301]``
     - Two sets with l = 2, one with dnum = 1 and one with dnum = 2, on the
       small build. ``two_sets`` also has l = dnum = 2 at N = 2^13, and the
       prime cases split l = 8 into three uneven digits
   * - Set change between back-to-back commands
     - ``test_case[two_sets-default]``,
       ``test_directed_case[chained_commands-two_sets]``
     - N, l and dnum change between commands of one doorbell
       (``test_set_changes``). The chained run also reads earlier results
       from memory
   * - SLVERR in the middle of a key fetch
     - ``test_key_fetch_middle[key_middle_small]``
     - The failing read comes between a quarter and three quarters of the
       key bursts. The small build at l = 2 is the cheapest case with a key
       of several limbs

.. list-table:: Top-level features in CI and in make regress only
   :header-rows: 1
   :widths: 22 42 36

   * - Feature
     - CI items
     - Only in ``make regress``
   * - MUL_RELIN and MUL end to end, decrypted
     - ``mulrelin_l1`` on default and small, ``two_sets`` (three
       MUL_RELIN and a MUL), ``prime_low``, ``prime_high`` and
       ``scale_edge``, which also run MUL
     - The other model cases (``mul_l8``, the ``mulrelin_l8`` and
       ``mulrelin_l4`` cases, ``t_max``), ``util_n14``, ``e2e_seed01`` and
       ``e2e_seed02``, the chained commands of ``e2e_seed01`` and the lmax
       builds
   * - 128-bit port
     - Every small-build item: ``mulrelin_l1``, the scenarios without case
       data, random cases, error runs, resets and memory order
     - The narrow build, which repeats the directed scenarios at 16
       butterflies
   * - Rings and ring control
     - ``ring_wrap``, ``cpl_ring_full``, ``table_write_while_active``,
       ``ring4096``, ``set_write_while_halted``, ``stop_same_cycle``,
       ``w1c_same_cycle`` and ``axil_write_read`` on default,
       ``ring_wrap64``, ``cpl_ring_page_end``, ``enable_clear`` and
       ``ring_resize`` on default and small
     - The narrow copies
   * - Error paths
     - SLVERR on each region of ``mulrelin_l1``, on beat 9 of the input
       bursts of ``mulrelin_l4_d3``, and in the last output burst
       (``test_cover.py``). ``err_desc_fetch`` and ``err_record_fatal``
       with SLVERR on default and small and DECERR on default. One
       ``slverr_column`` run per column pass kind (``TEN2.1``, ``Z2.3``,
       ``CP2.0`` and ``ACCP0.0``). ``rw_error``, ``fatal_after_command``,
       ``fatal_rules``, ``bad_param`` and ``test_output_error`` on default
       and small, and the random errors of the small build
     - The other five column errors, the ``mulrelin_l4_d3`` key error, the
       random errors and error rules on default and mid, ``rw_error_mid``,
       and ``key_middle`` at 40, 55 and 70 %
   * - Resets
     - ``reset_mid_traffic`` on default and small, ``reset_running_small``,
       ``reset_halted`` and ``axil_first_cycle_after_reset`` on default and
       small
     - ``reset_fatal``, ``reset_running`` on default and mid, and the random
       resets of the default and mid builds
   * - Memory order and backpressure
     - The three stress variants and the slow stores on ``mulrelin_l1``,
       ``memory_order_small``, ``in_place`` over a (``mulrelin_l1``) and over
       b (``mulrelin_l4_d3``), and the memory profiles of the random cases
     - The stress variants on ``mulrelin_l4_d3``, the slow stores on
       ``two_sets``, ``memory_order`` on default and mid, and ``in_place``
       on ``mul_l8``
   * - Random acceptance cases
     - ``small-s301``, ``small-s302`` and ``default-s111``
     - The other sixteen seeds, among them those at N = 2^14 and those of
       the mid, narrow, b4, b8 and lmax builds
   * - Workspace residues
     - ``mulrelin_l1`` on default and small
     - ``mulrelin_l4_d3`` on mid
   * - Bench self-checks
     - The BFM self-test at both widths and the eight checker violations
     - None

A new test runs in CI unless it is marked ``regress``, with
``pytest.mark.regress`` on the test or on one parameter, or with
``regress_unless`` of ``conftest.py`` in a parameter list. The tests of the
rotation engine join either side in the same way. ``make coverage`` measures
the CI subset, so an item that is the only one to hit a cover point, or whose
removal takes lines or branches below 90 %, must stay in CI.

Top level
---------

The top-level bench (``dv/tb``) plays a case generated by the model. It writes
the tables and rings over AXI4-Lite, runs the steps of the case, compares every
output word and completion record with the model, and hands the dumped result
back to the model to be decrypted. The memory BFM returns reads with random
latency up to beyond 300 cycles, out of order across IDs and interleaved,
deasserts ready at random, returns write responses out of order, injects SLVERR
or DECERR by address, and checks 4 KiB crossings and write windows.

In the error tests the BFM also checks the traffic after the first error of
the failing command, which is the first SLVERR or DECERR since its descriptor
fetch. It counts the bursts whose address is first presented after the cycle
of that beat's or response's handshake and before the command's record, leaving
out the record and the next descriptor fetch, and fails the test on a fourth
write or a fifth read. When the record is presented, every write burst must
have sent all its data beats, with ``WLAST`` on the last one. Every word that
the command writes into its output region must equal the word that was there
before the command or the model's result at that address. A watch that ends
without an error or without a record fails too. The BFM sees only the port, so
it cannot tell a burst that the engine queued before the error from one it
issued afterwards, and a new burst within the counts passes.

In ``make regress`` each model case runs on the default build, and the cases
that fit and are not slow also run on the narrow, mid and small builds. The directed scenarios of
``test_directed_case`` also run on the narrow build (test names ending in
``-narrow``), where a limb moves in twice the beats. The scenarios without case
data run on the default, small and narrow builds. ``slverr_column``, the stress
and slow-store runs and ``in_place`` on ``mul_l8`` run on the default build
only.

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
     - MUL_RELIN at N = 2^14, l = 8, dnum = 2, bit-exact. ``make util`` runs
       it with 300-cycle reads and 10 % ready deassertion and fails above 1.3
       times the butterfly bound
   * - ``test_case_stress``
     - ``mulrelin_l1`` and ``mulrelin_l4_d3`` with slow memory (150 to 450
       cycles, 30 % stalls), fast memory (1 to 4 cycles, read bursts and
       write responses returned in issue order, checked at the port) and
       heavy stalls (60 %, with a skewed and slow register port)
   * - ``test_workspace_slow_stores``
     - Workspace write responses held back by 5,000 cycles on ``mulrelin_l1``
       and ``two_sets``, so that a workspace read that does not wait for its
       write response fails in the memory model
   * - ``chained_commands``
     - The commands of ``two_sets`` and ``e2e_seed01`` submitted together up
       to the next host step, so that they run back to back and read earlier
       results from memory
   * - ``reset_mid_traffic``
     - Resets early in the first command of the case, 8 to 400 bursts
       in. ``STATUS`` must read ``ACTIVE`` and ``RUNNING`` just before, no
       record may be written, and the bench waits until five bursts are open
       so that the port count (address handshakes less last read beats and
       write responses) is non-zero at the edge before reset. A ``STATUS``
       read left in flight must be dropped with no response. The first
       access after reset must be presented in the first cycle with
       ``rst_n`` high, every register then reads its reset value and nothing
       is fetched. The case then runs bit-exact
   * - ``axil_first_cycle_after_reset``
     - A read of ``ID``, then a write of ``IRQ_ENABLE``, each presented in
       the first cycle with ``rst_n`` high after a reset and completed
       correctly, with no register response valid in that cycle. Then the
       reset values, unmapped offsets and field widths of the map
   * - ``slverr_key_fetch``, ``slverr_input_fetch``,
       ``slverr_workspace_read``, ``slverr_workspace_write``,
       ``slverr_output_write``
     - An error response on the bursts of one region of the first command
       (key, input a, workspace reads, workspace writes or output), from a
       given burst on. For the key the given bursts (1, 5 and 7) fail the
       first limb or two of the key, and ``test_key_fetch_middle`` puts the
       error in the middle of the key fetch. The record, ``ERR_INFO`` and
       ``ERR_ADDR`` must name the first failing burst, the ring must halt,
       the traffic after the error is checked as described above, and the
       same command must run bit-exact after ``RESUME``. On
       ``mulrelin_l4_d3`` the input error is put on beat 9 of each failing
       burst only (``+err_beat=9``), so the record must still name the start
       of that burst
   * - ``err_desc_fetch``, ``err_record_fatal``
     - SLVERR or DECERR on a descriptor fetch (an ``AXI_ERROR`` record with
       tag zero, then a record with clear error fields for the next
       command) and on a record write (``FATAL`` with ``CMD_HEAD`` and
       ``CPL_TAIL`` unchanged and no fetch, then the refused record written
       again word for word after ``FATAL_CLEAR``)
   * - ``slverr_column``
     - SLVERR on one workspace limb that only a column pass reads (SCALE_A,
       SCALE_B, MODUP or PCONV), swept over nine limbs, failing tiles and
       memory timings of ``mulrelin_l4_d3``. The abort lands while sm_bconv
       streams tiles. The record must say ``AXI_ERROR`` with the failing
       burst, the ring must halt with a second command queued, the traffic
       after the error is checked, and the queued command must be bit-exact
       after ``RESUME``
   * - ``ring_wrap``
     - Five runs of the ``mulrelin_l1`` command through a two-entry command
       ring and a two-entry completion ring, so that both wrap
   * - ``ring_wrap64``
     - 131 commands with a bad opcode through a 64-entry command ring, which
       fills one 4 KiB page and wraps twice. Every fetch near the page end is
       checked against the 4 KiB rule
   * - ``cpl_ring_full``
     - The engine waits for completion-ring room
   * - ``cpl_ring_page_end``
     - A 64-entry completion ring placed at offset 0x800 of a page and wrapped
       twice, so 131 records include two in the last 32 bytes of the page.
       The ring is the only writable window and each slot is filled with a
       pattern before its record, so every word of every record is checked.
       Runs on the default, small and narrow builds and hits
       ``c_record_page_end``
   * - ``ring_resize``
     - Both rings are set to 8 entries and five commands with a bad opcode
       run to their records, which leaves every index at 5. The completion
       ring is then cut to 4 entries, where ``CPL_TAIL`` and ``CPL_HEAD``
       must read 1, the host writes ``CPL_HEAD`` with 1, and the ring goes
       back to 8 entries with both indices still at 1. The command ring
       follows in the same way, with ``CMD_TAIL`` written with the value it
       reads. For 5,000 cycles after that no burst, no interrupt and no
       ``STATUS`` bit may appear, and the next command must be fetched from
       slot 1 with its record in slot 1 as the only bursts. The sizes then
       go to 4 and back at index 2, where nothing may move. The bench
       derives every expected index from the values written and the size
       rule, not from the registers. Also runs on the rotation engine, on
       the default and small builds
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
     - ``CTRL.ENABLE`` cleared while a command runs. That command completes,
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
       and a read of another register returns its own value. A read of the
       register being written returns the old value unless its AR handshake
       comes in the cycle of the write's B handshake or later, as
       ``interface.rst`` specifies, and the test checks that rule from the
       handshake cycles it sees at the ports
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
       the record must name the read, the traffic after the errors is
       checked, and the command runs bit-exact after ``RESUME``
   * - ``test_accept.py::test_random_rule``, ``error_rules_key``,
       ``error_rules_ws_write``
     - A random case's first command fails on a key read (default build) or
       a workspace write (mid build) drawn from the seed, with a copy queued.
       ``RESUME`` and ``FATAL_CLEAR`` are written at random times while it
       runs and while its record's write response is held, and the ring must
       still halt. While halted, writes to ``ERR_INFO`` and ``ERR_ADDR`` and
       ``FATAL_CLEAR`` change nothing, ``RESUME`` keeps the error registers,
       the next descriptor fetch clears them, and the copy is bit-exact
   * - ``test_accept.py::test_output_error``
     - ``error_rules`` on ``mulrelin_l1`` with SLVERR on the write response
       of the output burst at ``ADDR_OUT`` only (``+target=out_first``), on
       the default and small builds. The BFM takes that address only once
       all its data beats are in, up to 64 cycles, and answers one cycle
       later, so the error arrives while later output bursts are still
       queued and two of them are presented after it. The record and
       ``ERR_ADDR`` must name ``ADDR_OUT`` with ``ERR_INFO`` 0x112, and the
       traffic after the error is checked as above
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
   * - ``test_accept.py::test_key_fetch_middle``
     - SLVERR or DECERR on the key read that follows 40 to 70 % of the key's
       full bursts, on random MUL_RELIN cases with two to four digits on the
       default, mid and small builds, with the checks of ``error_rules``.
       The test fails unless the failing read comes between a quarter and
       three quarters of the key bursts that the clean copy reads
   * - ``test_accept.py::test_in_traffic``, ``reset_running``
     - Resets while the first command of ``mulrelin_l1`` or
       ``mulrelin_l4_d3`` runs, at points drawn over all the bursts of a
       clean run of it, before its record and with a register read in
       flight. The first access after each reset (a read of ``ID`` or a write
       of ``IRQ_ENABLE``) must be presented in the first cycle with ``rst_n``
       high and must complete correctly. Every register then reads its reset
       value, nothing is fetched, and the command runs bit-exact once the
       host sets up again
   * - ``test_accept.py::test_in_traffic``, ``memory_order``
     - The first command under three memory behaviours in one run, each
       bit-exact: short latency without interleaving, latency up to 900
       cycles with interleaved read data and 40 % ready stalls, and 300-cycle
       reads with 10 % stalls. A monitor at the AXI4 port counts read bursts
       that end before an older burst of another ID, interleaved read beats,
       write responses out of order and the read IDs open at once, and the
       second behaviour must show each of them
   * - ``test_residues.py::test_workspace_residues``
     - After ``mulrelin_l1`` (highest primes, default and small builds) and
       ``mulrelin_l4_d3`` (lowest primes, mid build) the bench dumps the
       workspace, and every word of every limb must lie below the prime of
       that limb, region by region as the interface lays them out. The
       non-zero words of each region are printed, and a dump of zeros fails
   * - ``test_corners.py``
     - Checks without simulation that ``prime_low`` and ``prime_high`` hold
       the smallest and the largest allowed prime (found by trial division),
       that the crafted a of each ``scale_edge`` command puts coefficients
       within 2^-50 of one half and next to q/2, and that ``two_sets``
       changes set, N, l and dnum between commands of one doorbell. Because
       q is odd, a fraction of exactly one half cannot occur, and the nearest
       one is 1/(2q), which ``scale_edge`` reaches

``test_corners.py`` also runs four cases whose buffers sit right after a
workspace reserved for a larger parameter set, as a host does when it sizes
one workspace for its largest set. A spec with ``workspace_reserve`` gets
the workspace first at ``WS_BASE``, sized by the interface's formula for the
shape it names, and every other buffer after it. ``test_buffers_after_workspace``
runs a MUL_RELIN at l = 1, k = 2, dnum = 1 and t = 2 in three cases.
``mulrelin_n14_after_ws`` is at N = 2^14 on the default build, behind 196
limbs (l = 8, k = 10, dnum = 1 at N = 2^14). ``mulrelin_n12_after_ws`` is at
N = 2^12 on the small build, behind 64 limbs (l = 2, k = 4, dnum = 1).
Ciphertext a starts on the first page after the workspace in both, and
``mulrelin_n12_out_after_ws`` puts the output there instead, with the inputs
after it. ``test_rot_input_after_workspace`` runs ``rot_n13_after_ws``, a
ROTATE by step 0 at N = 2^13, l = 1 and dnum = 1, with its input after the
4 MiB workspace of l = 8 and dnum = 1 at N = 2^14. Each test checks the
reserved size against the formula and the placement against the register
writes and descriptors of the case, then runs it, compares the output word
for word and decrypts it, and any assertion fails it. All four run in CI,
and in ``make regress`` the three multiply cases also run through
``test_case`` like every other case.

Unit benches
------------

``dv/unit`` holds benches for the units that are hardest to reach from the
top. Each one has a ``run.sh`` that ``make test`` calls.

.. list-table::
   :header-rows: 1
   :widths: 14 52 34

   * - Bench
     - What it shows
     - Expected values
   * - sm_ntt
     - Every transform size and butterfly count, and passes below N = 2^12
     - ``ntt_ref.py``, a Python transform of its own, also compared with the
       model's
   * - sm_bconv
     - Every conversion and the scaling at the corners (with sm_scale),
       aborts while a tile read or write waits for a busy bank, a pass
       dropped by the shortest abort or a one-cycle reset as its last groups
       leave the elements, and the rotation builds (MODUP and PCONV only)
     - ``gen_bconv.py``, the conversion formulas in Python integers
   * - sm_dma
     - Random transfers against a reordering memory, errors, aborts and reset
       under traffic
     - Memory and scratchpad models in the bench
   * - sm_spad
     - Arbitration and NTT ownership
     - A reference memory in the bench
   * - sm_mac
     - The three operations
     - ``gen_vectors.py``
   * - sm_cmd
     - Registers at aligned and unaligned offsets, rings, error records, the
       error registers of each command, and ``RESUME`` and ``FATAL_CLEAR`` in
       every state
     - ``gen_vectors.py``
   * - sm_seq
     - Pass order and dependencies with behavioural units, for the multiply
       programs and the rotation build's ROTATE, CONJ and GALOIS
     - ``seqref.py``
   * - sm_auto
     - Every odd g at N = 2^12 and a sample at 2^13 and 2^14, the largest
       primes and the smallest, zeros and p - 1 under negation, backpressure,
       aborts and resets in a fill or a drain, and g and h of sm_auto_galois
       for every step at 2^12
     - The bench's own gather from e = r h mod 2N, checked against the
       model's ``automorphism`` on sample passes written by ``gen_vectors.py``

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

The same proof shows progress, also unbounded. While the entry at the head is
owed progress, its record response comes within a fixed number of the
engine's own cycles, which leave out the cycles in which sm_dma or sm_seq
holds it up. When sm_dma and sm_seq answer within given bounds, it comes
within a bound in cycles, and ``CMD_HEAD`` moves in the cycle after.
``dv/formal/README.rst`` gives both bounds and how they follow from the engine
states.

The properties of both proofs are also bound as concurrent SVA
(``sm_seq_order_chk`` and ``sm_cmd_ring_chk``) in the top-level testbench and in
the sm_seq and sm_cmd unit benches. In simulation the ring checker asserts the bound in own cycles
(``a_progress``), the record write request two cycles after a completion taken
with room in the completion ring (``a_record_after_status``) and the index
update in the cycle after an OKAY record response (``a_index_after_record``).
The response times of the benches are not bounded, so the bound in cycles is
checked by the proof only.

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

CI simulates its subset once. ``make test COVERAGE=1`` builds every bench with
``--coverage-line --coverage-user`` into ``build/cov`` and keeps one data file
per simulation, and ``make coverage`` merges and reports them. When the data are
missing, come from other sources or from a failed run, ``make coverage`` runs
``make test COVERAGE=1`` itself first. The target fails on a figure below its goal, a cover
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
checkers. They run in each simulation and are counted with
``--coverage-user``. The named ones below are listed in ``dv/cover/points``
(``c_full_wait`` excepted), and the other cover properties of the checkers
must be hit too.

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

The exact fraction t c / q cannot be one half, because q is odd. The tie
cover point therefore takes the view of the hardware, an estimate S within its
error bound of one half, which is what a fraction of exactly one half would
give.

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

Rotation engine
---------------

The rotation engine ``sm_rot_top`` runs on the same testbench. With
``SM_ROT_TOP`` defined (``dv/tb/tb_rot.f``) tb_top instantiates it in place of
``sm_top``, binds the protocol checker to it, expects ``ID`` 0x53520100,
writes the ``GALOIS`` word at descriptor bytes 40-43, sizes the workspace and
the key window by the rotation layout, and runs ``bad_param`` on the rotation
engine's own rules. Without the macro the bench builds and runs exactly as
before. ``dv/tests/test_rot.py`` builds it as ``tb_rot_<build>`` on the
default, narrow, small and mid builds.

The model adds the automorphism, Galois keys, g and h of a command and batch
encoding at t = 65,537 (``dv/model/smmodel/galois.py``, ``batch.py`` and
``rotation.py``). Its self-tests in ``test_model.py`` check the automorphism
against substitution, g and h for every step of the list below and for CONJ,
the range checks of the step and of g, the slots against direct evaluation of
the plaintext at the powers of psi, the round trip of encoding and decoding,
the direction of a rotation on the slots (the slots of ``sigma_g(m)`` for
``g = 5^s`` are those of m rotated left by s, written out with plain loops),
the Galois key identity, and key switching at four (l, dnum) pairs that
decrypts and decodes to the rotated slots. They also replay a rotation case
from its files alone.

A rotation case (``rot_*.json``) writes garbage where the engine must not
look: in ``ADDR_B``, descriptor bytes 44-63, the word of CONJ, the LIFT,
SCALE_A and SCALE_B directory words, and in some sets the t, k and B entry
fields. A command that must end in ``BAD_PARAM`` gets a doorbell of its own.
The bench clears its burst counts before it (``count``), checks that only the
descriptor fetch and the record went to memory (``ring_traffic 1 1``), and
resumes the halted ring. Its output region is no writable window. Every other
output is compared word for word, and ``decrypt_check.py`` decrypts it, decodes
its slots and compares them with the input slots moved as g says. At l = 1, q
is below t^2 and a plaintext with uniform slots would not decrypt, so those
commands draw plaintext coefficients from -8 to 8 and decode their slots from
them.

The end-to-end target of the rotation engine is a rotate-and-sum circuit
(``rot_e2e_seed01``, defined in ``build_rotate_sum`` of ``case.py`` and shown
in the example of ``rotation.rst``). At N = 2^12, eight q primes, dnum = 2 and
t = 65,537 it encrypts N uniform slot values, runs eleven ROTATE commands
(steps 1, 2, 4 up to N/4) and one CONJ, and adds each command's output to its
input in the testbench, so that every command reads the sum that the addition
before it wrote. The bench compares every output and every sum word for word,
and ``decrypt_check.py`` decrypts and decodes every output and the final sum,
whose slots must all equal the sum of the input slots mod t. On seed 1
``gen_case.py`` reports a noise budget of 217 bits after the first command and
206 bits in the final sum, so the twelve key switchings and additions at l = 8
decrypt with a wide margin. ``test_model.py`` builds the case, replays it from
its files and decrypts it. ``dv/tests/run_rot_e2e.py`` runs twenty fixed seeds
as parallel jobs (``JOBS``, two by default), prints the seeds that decrypt and
decode to the plaintext evaluation against the target of 19 of 20, lists every
miss, and ends with ``N passed, M failed``. ``test_rot_e2e`` runs seed 1 in
``make regress``. It joins CI once the run time of CI has been measured again
on two cores with it included.

The cycle estimates below are 1.5 times the butterfly bound of the valid
commands at the build's butterflies. Runs marked regress are left to the long
regression (``pytest -m regress``), and every feature keeps a run outside it.

.. list-table::
   :header-rows: 1
   :widths: 32 48 10 10

   * - Run
     - What it shows
     - Cycles
     - Regress
   * - ``rot_l8_d2`` on default
     - ROTATE, CONJ and GALOIS at N = 2^12, l = 8, dnum = 2, a step of N/2
       and an even g
     - 668 k
     -
   * - ``rot_l8_d1_d5``, ``rot_l8_d3_d8`` on default
     - dnum = 1, 3 and l at l = 8, and the short digits of (8, 5), each pair
       back to back
     - 576 k, 818 k
     -
   * - ``rot_steps`` on small
     - Steps 0, 1, -1, N/2 - 1 and -(N/2 - 1), g = 1 and 2N - 1, a step of
       -N/2, at l = ``L_MAX`` = 2 and dnum = 1 with four butterflies and a
       128-bit port
     - 1.29 M
     -
   * - ``rot_two_sets`` on mid
     - Parameter-set changes between back-to-back commands (l = 4 with
       dnum = 3, l = 1, and N = 2^13) with eight butterflies, and g = 8193,
       valid at N = 2^13 and rejected at 2^12
     - 1.42 M
     -
   * - ``rot_overlap`` on default
     - Outputs 1 and 2 limbs from ``ADDR_A``, at and past the start of c1, in
       place, and before ``ADDR_A``, at l = 3
     - 553 k
     -
   * - ``bad_param``, ``axil_first_cycle_after_reset`` on default
     - Every validation rule of the rotation engine, opcodes 1 and 2
       included, and the ``ID`` value after reset
     - 80 k
     -
   * - ``ring_resize`` on default and small
     - Ring size writes that clear the index bits above the new size, with
       the same checks as on ``sm_top``
     - 20 k
     -
   * - ``test_rot_key_fetch_middle`` on ``rot_two_sets``, default
     - SLVERR on the Galois key read after half of the key's bursts, with
       the checks of ``error_rules``
     - 304 k
     -
   * - ``reset_mid_traffic`` on ``rot_steps``, default
     - Resets in the first command, then the whole case bit-exact
     - 325 k
     -
   * - ``rot_overlap_l8`` on default
     - Every output offset of 1 to 7 limbs from ``ADDR_A`` and from c1, and
       in place, at l = 8
     - 4.2 M
     - yes
   * - ``test_rot_e2e`` (``rot_e2e_seed01``) on default
     - The rotate-and-sum circuit on one seed, eleven ROTATE commands and a
       CONJ chained through testbench additions, decoded to the plaintext
       evaluation
     - 2.65 M
     - yes
   * - ``rot_steps``, ``rot_two_sets``, ``rot_l8_d2``, ``rot_overlap`` on
       other builds
     - The same cases on default, narrow and mid
     - 0.3 to 1.1 M each
     - yes
   * - Directed runs on rotation cases
     - ``reset_running``, ``slverr_input_fetch``, ``slverr_output_write``,
       ``slverr_workspace_write``, ``slverr_column`` on AC1 and ACCP,
       ``chained_commands``, ``in_place``, and the key fetch error on mid
       and at l = 8
     - 0.1 to 0.9 M each
     - yes

Every item of ``test_rot.py`` passes on ``sm_rot_top``: the 13 that
``make test`` runs in a two-core run of ``.ci/run``, and the other 18 in a
run of ``pytest -m regress dv/tests/test_rot.py`` made before the
rotate-and-sum item was added, which passed on its own.
