===================================
Dedispersion engine test plan
===================================

The tree dedispersion engine is verified at the top level by the testbench
``rsy_dd_tb``, which places ``rsy_dd_top`` as ``u_dut`` between the AXI4 memory
model ``u_hbm`` and a host model that drives APB and serves the descriptor
ring. Every output beat, completion record, counter and burst is compared with
the bit-exact model ``rsy_dd_ref_pkg``, and chains of passes over the whole
tree are compared with the NumPy model ``rsy_dd_taylor.py``, which sums every
channel along the staircase directly and knows nothing of passes. Protocol
rules of the specification are checked by the memory model, by assertions in
``rsy_dd_tb`` and by the bound checkers of ``dv/dd/checkers/``, which run in
every test. Each unit is also tested alone on a bench of its own
(``dv/dd/unit/``). The testbench itself is described in
``dv/dd/tb/README.rst``.

Testbench
=========

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Part
     - File
     - Role
   * - Testbench top
     - ``dv/dd/tb/rsy_dd_tb.sv``
     - Clock, reset, instances, port monitor, reset and interrupt
       assertions, cycle watchdog, test dispatch by ``+TEST``
   * - Host model and scoreboard
     - ``dv/dd/tb/rsy_dd_tb_pkg.sv``
     - APB master, descriptor ring, service by polling or by interrupt, the
       checks of every completed job, final counter checks
   * - Bit-exact model
     - ``dv/dd/models/rsy_dd_ref_pkg.sv``
     - Descriptor layout and the twelve validation rules, pass math,
       rounding and saturation, RANGE, expected read and write bursts
   * - Tree model
     - ``dv/dd/models/rsy_dd_taylor.py``
     - Full tree by direct summation, run on the files the chain tests write
   * - Memory model
     - ``dv/models/rsy_hbm.sv``
     - AXI4 slave with latency, R stalls, random ready, B delay and injected
       SLVERR or DECERR, which also checks the engine's burst rules
   * - Bound checkers
     - ``dv/dd/checkers/``
     - Port and flow assertions on ``rsy_dd_top``, and one checker per unit
       on the interfaces of the specification
   * - Cover module
     - ``dv/dd/tb/rsy_dd_cover.sv``
     - Cover points of the test plan, bound into ``rsy_dd_top`` (see Cover
       points)
   * - Tests
     - ``dv/dd/tests/rsy_dd_tests.svh``, ``rsy_dd_error_tests.svh``,
       ``rsy_dd_long_tests.svh``, ``rsy_dd_reg_tests.svh``,
       ``rsy_dd_ctl_tests.svh``, ``rsy_dd_random_tests.svh``,
       ``rsy_dd_cover_tests.svh``
     - Functional and performance tests, error, abort and reset tests, the
       largest job, register, control and counter tests, the cycle timing
       of descriptor fetch, abort and BUSY, and a random job stream with
       faults

A test builds each descriptor together with its rows and table, and the
reference model computes every expected sample, burst and count before the
job is posted. The monitor gives every row read and output write to the oldest
job whose completion record has not had its B, and compares every output
sample with the model as its W beat passes. When ``DESC_HEAD`` passes a job,
the host reads its record and checks the status, tag, counts, cycle bounds,
the row, table and output bursts as sets, and for status OK every output row
in memory. A job that stopped early may show only a subset of the expected
bursts, each at most once. In ``largest_job`` the model is not computed whole,
so its output samples are compared in memory rather than at the port, one
stretch of output times at a time.

The memory model fails the test on a burst type, size or length the
specification does not allow, a burst that leaves its 512-byte block, a reused
row ARID, a second descriptor read, more bursts outstanding than the build
allows, a wrong WLAST and a payload that changes before its ready. The
testbench asserts that no AXI valid or ready, no ``apb_pready`` and no ``irq``
is high in reset, that ``axi_rready`` stays high after it, that the control
outputs are never unknown, and that every APB access has one wait state. An
access left open across the release of reset must have two, which the
register checker (``a_two_waits``) and the top-level AXI checker
(``a_apb_wait``) check.

Stops and starts are judged at the ports. A stop watch in the error tests
runs in every test and applies the stop cycles and the record rule of
Stopping a job to every job stopped by an error R beat, an error B or an
abort, and job starts are taken from the completion records. The flow
checker keeps the checks that need internal nets: the record's status
against the units' own stop events (``a_record_status``), a stopped job's
AR and AW against ``job_stop``, and ``STATUS.ABORT_DONE`` against its event
and a second ABORT write (``a_abort_done_rise``, ``a_abort_done_cleared``).
Some register tests still read nets inside ``u_dut``: ``counters``
(``job_active``, ``out_done``, ``tree_wait_ring``, ``tree_wait_out``),
``wait_out_handshake`` (``tree_out_valid``, ``out_tree_ready``),
``status_busy`` (``job_active``, ``regs_enable``), ``irq_meet``
(``job_ev_halt``, ``job_ev_abort_done``) and ``counter_carry``
(``job_active``). The counter tests preset or move the halves of a 64-bit
counter through ``u_dut.u_regs.u_<counter>.low_q`` and ``high_q``.

Running the tests
=================

Tests are listed in ``dv/dd/tests/tests.list``, one run per line: name, build,
seed, then plusargs or the word ``random-init``. Every test runs in both
builds, and some run on further seeds in one of them. A run passes when the
simulator exits cleanly and prints ``TEST <name> PASS``, which it does only
when no check has failed. A run that reaches the
cycle watchdog, an unknown test name or a missing model file fails.

``random-init`` starts every two-state variable of ``rsy_dd_top`` at a value
drawn from the seed and adds ``+RANDOM_INIT``. The tests run with it fail
unless some register of the engine did hold a random value before the reset.

``make test-dd`` runs the list in both builds and is part of ``make test``.
``make test-dd-checkers`` runs the checker self-test, and ``make
test-dd-job``, ``-fetch``, ``-rtn``, ``-tree``, ``-out`` and ``-regs`` run the
unit benches.

Two seeded runs are kept outside CI (``dv/dd/regress.mk``). ``make
regress-dd`` runs ``random``, ``random_start`` and ``random_faults`` on 50
seeds per build from seed 3000, and ``make throughput-dd`` runs the eight
performance tests on 5 seeds per build from seed 4000 and gives each test's
lowest, mean and highest figure against its target. ``SEEDS`` sets the number
of seeds of either. A seed that fails in ``regress-dd`` is kept by adding it
to ``tests.list``, as seed 3000 of ``random_start`` was.

``dv/dd/tests/known_failures.list`` names the runs that fail on the current
RTL (name, build, an optional ``seed=N``, reason). They are reported as
``KNOWN`` and do not fail ``make test-dd``, and a listed run that passes is
reported as such. A failing test stays in the list until the RTL is fixed.

Features and tests
==================

Sections in parentheses are those of the specification.

The math and the data path
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Checked by
   * - Every k and s, C from R to the build's largest, both sample widths,
       every shift with ties, saturation and its count (The math)
     - ``shapes``, ``levels``, ``channels``, ``widths``, ``shifts``,
       ``saturation``
     - Reference model on every W beat and in memory, saturation count
       exact for jobs with status OK
   * - Windows at every lane of a beat, several super-groups, samples outside
       the windows never used (The math, Super-groups)
     - ``lanes``, ``super_groups``, ``outside_windows``
     - Reference model, samples outside the windows set to their largest
       value
   * - Passes chained into the full tree (A pass)
     - ``chains``, ``pulse``
     - Reference model, then the tree model on the final rows, and for
       ``pulse`` the only peak at the pulse's trial and time
   * - Offset table, tables over several 512-byte blocks, the largest L with
       offsets up to 0xFFFF (Offset table, Fetch window and RANGE)
     - ``tables``, ``row_length_max``
     - Reference model, expected table and row bursts
   * - One pass at the build's largest L with the largest T_out that rule 10
       leaves, every output row written whole (Descriptor, The math)
     - ``largest_job``
     - Every output sample in memory against the reference model run on the
       same times, the record's counts and cycles, every row and output
       burst exactly once, and L or T_out one step larger invalid in the
       model
   * - Pitches, placements, 40-bit addresses, unlisted descriptor bits
       (Memory formats)
     - ``pitches``, ``wide_pitches``, ``spare_bits``
     - Reference model, expected bursts
   * - Burst shapes, IDs, 512-byte blocks, outstanding limits, W after AW,
       full strobes (AXI use)
     - Every test
     - Memory model, monitor, top-level AXI checker
   * - Completion record fields, cycle count bounds (Completion record)
     - Every test
     - Host model at ``DESC_HEAD``
   * - Throughput targets, first row read within 32 cycles of the previous
       record's B, table jobs at the rate of jobs without one (Performance,
       Jobs)
     - ``throughput_wide``, ``throughput_wide_stall``,
       ``throughput_narrow_stall``, ``start_gap``, ``start_gap_table``,
       ``throughput_table``, ``throughput_table_behind``
     - Rates and gaps measured at the ports against the targets.
       ``start_gap_table`` also prints the gap to the first table AR after
       the B (none when the burst came back before it) and requires the
       first table AR 9 cycles after the descriptor's last beat
   * - The throughput targets at every residue of ``OUT_PITCH`` modulo 512
       bytes, on 16-bit rows without R stalls and on 8-bit rows with 25% of
       R beats stalled (Performance, Descriptor)
     - ``throughput_pitch``
     - One job of the Performance shape per residue and row width, each run
       alone with a random 64-byte ``OUT_BASE`` and B responses 20 to 60
       cycles after the last W beat. Each rate, from the first row AR to the
       last output B, is printed and required to be at least 0.90 x 2R.
       ``make throughput-dd`` gathers the sixteen rates of a run in one row
   * - Random shapes, tables, placements, invalid descriptors and memory
       behaviour
     - ``random`` (five seeds, one of them in the small build only),
       ``back_to_back``
     - Reference model

Jobs and controls
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Behaviour
     - Tests
     - Checked by
   * - Descriptors read in ring order, one held beside the running job,
       ``DESC_HEAD`` and ``DESC_TAIL`` through 0xFFFF (Descriptor ring,
       Fetch and order)
     - ``enable_gate``, ``tail_wrap``
     - Every descriptor AR against the next index's slot, no read of index
       n before the record B of index n - 2
   * - ENABLE gates fetch and start, a running job completes when it clears
       (Controls)
     - ``enable_gate``, ``ring_busy``
     - No AXI request while ENABLE is clear, no descriptor AR later than two
       cycles after the write, the next job not started
   * - A descriptor request not yet offered is withdrawn when ENABLE clears,
       ABORT is written or the ring halts, and an AR already offered is
       completed (Controls)
     - ``desc_withdraw``, ``enable_gate``, ``abort_sweep``,
       ``abort_twice``, ``halt_clear``; job unit ``withdraw``,
       ``withdraw_halt``; fetch unit ``desc_wait``
     - At the top level, no descriptor AR first offered later than two
       cycles after the PREADY cycle of the ENABLE or ABORT write (until
       ABORT_DONE after an abort), or after the completion B that halts
       the ring. ``halt_clear`` also counts from the last beat of a
       descriptor read that returned an error. ``desc_withdraw`` holds the
       first job's row AR at the port with ARREADY low, so the next
       descriptor's request waits behind it, and clears ENABLE or writes
       ABORT 0 to 5 cycles after that descriptor's doorbell. Only the
       first descriptor may be read before ENABLE is set again, the next
       job must not run, and fetching must resume at its slot. It also lands the doorbell from 8
       cycles before to 4 after a completion B that halts the ring, every
       offset from 3 before to 3 after required. In the job bench, each
       withdrawal against the testbench's bookkeeping and
       ``a_req_withdrawn``. In the fetch bench, ``fetch_idle`` low while a
       descriptor AR waits at the port
   * - Abort at six points through a table job, with row reads, table reads
       and output writes all open, and with the record AW's first offer from
       P + 1 to P + 8, where P is the PREADY cycle of the abort (Controls)
     - ``abort_sweep`` (two seeds)
     - Status by the P + 2 rule, both sides of the boundary required,
       ENABLE cleared, ABORT_DONE interrupt only once the memory holds no
       read or write, no fetch or start before it, ``STATUS.ABORT_DONE``
       set and then cleared by ENABLE, then every job that completes OK
       after ENABLE exact
   * - ENABLE written while an abort is in progress takes effect when the
       abort completes, with ``STATUS.ABORT_DONE`` set as usual, and the
       next CTRL write that sets ENABLE clears it (Controls)
     - ``abort_enable``, ``abort_sweep`` (one round); job unit
       ``abort_enable``
     - At the top level, with ENABLE written right after the ABORT write,
       CTRL reads ENABLE set and STATUS reads ABORT_DONE set once the
       interrupt has come, and the ring fetches again. ``abort_enable``
       also requires no fetch before the interrupt, fetching resumed at the
       held slot, ABORT_DONE still set after the held job and after a CTRL
       write of 0, and cleared by the next write of ENABLE. It then puts
       the ENABLE write's PREADY from 6 cycles before to 2 after the
       ABORT_DONE interrupt of an abort that waits only on a descriptor
       read. ABORT_DONE must stay set when the write came 3 or more cycles
       before the interrupt and be cleared when it came at most one cycle
       before, and the job must complete OK. In the job
       bench, ``job_abort_done`` set at the end of every such abort and
       cleared by the next ``regs_enable_set``, ``a_abort_done_cleared`` and
       ``a_abort_done_kept``
   * - A descriptor read whose last beat comes before the abort's PREADY
       cycle has returned, so its error halts the ring, and one whose last
       beat comes in that cycle or later is dropped (Controls)
     - ``desc_error_abort``, ``abort_dropped_reads``; job unit ``abort``,
       ``abort_halt``
     - At the top level, ``desc_error_abort`` puts an SLVERR or a DECERR
       on the descriptor read's last beat at every cycle from P - 4 to
       P + 2. A beat before P must halt the ring with ``HALT_DESC`` and
       the HALT interrupt, a beat in P or later must be dropped without a
       halt, ABORT_DONE must come in both cases, and the job must complete
       OK after the restart or ENABLE. In ``abort_dropped_reads`` a
       descriptor read still open when the abort write completes is
       dropped with its SLVERR, without a halt. In the job
       bench, an error read whose last beat reaches the unit in the cycle of
       ``regs_abort`` halts the ring (``abort_halt``), error reads ending
       later are dropped (``abort``), and ``a_error_halts``
   * - Abort with a descriptor read open (answered SLVERR) and with a held
       job's first table burst open (answered DECERR) (Controls)
     - ``abort_dropped_reads``
     - No halt, no read error, both jobs run once enabled again
   * - A stopped job issues no new read or output burst, and its record
       follows in the cycle the rule gives (Stopping a job)
     - Every test, ``stop_quiet``
     - The stop watch at the ports: no output AW first offered in the stop
       cycle X or later, no row or table AR after X (after X - 1 for a
       table error), the record AW in the latest of X + 1, the last R beat
       plus 4 and the last output B plus 2. ``stop_quiet`` stops jobs by row
       SLVERR, row DECERR on one beat, a later table burst's DECERR, an
       output SLVERR and an abort, each required with reads or writes still
       to come, and by RANGE, which only the flow checker judges
   * - The record follows the job's last read and last B (Completion,
       Errors)
     - Every test, ``read_errors``, ``write_errors``, ``stop_quiet``
     - Monitor (row reads and output B), ``drain_watch`` in the memory at
       the record's first AW offer, ``stop_quiet`` also for the job's table
       reads
   * - ABORT written after the running job's record AW was offered and
       before its B (Controls)
     - ``abort_record``
     - The job keeps the status of the model, ABORT_DONE only after the
       record's B with ENABLE clear, at least one of four rounds with the B
       after P + 1, then a job exact after ENABLE
   * - A second ABORT write after an abort has completed, and while one
       still has reads and writes open (Controls)
     - ``abort_twice``
     - The ABORT_DONE interrupt again after the second write, STATUS polled
       until each interrupt with ABORT_DONE never shown earlier where it was
       clear, nothing fetched or started before it, the jobs after ENABLE.
       The flow checker requires the bit to fall after the second write
   * - Status priority of ABORTED, READ_ERROR, RANGE and WRITE_ERROR
       (Completion record)
     - ``status_priority``, ``range_write_error``
     - Status against the stop events seen at the ports (RANGE counted first
       when the job's row reads ended before its error beat returned), and
       RANGE with an output write error in both orders, the job's last row
       AR standing in for RANGE. In ``status_priority`` the read
       error returns after RANGE or a write error has stopped the job, so it
       also checks that an error on a read dropped after the stop counts for
       the status and ``READ_ERRORS``
   * - A short job that fails ends around the next job's start, and the
       next job runs exactly (Jobs, Stopping a job)
     - ``start_race``
     - Jobs that fail as INVALID, by RANGE at row 0, by SLVERR on the first
       row burst and by ABORT 0 to 3 cycles after their start, each from
       reset with the next job posted. AWREADY held back from the failing
       record, the memory latency, the shapes and the error beat are swept
       so that every gap between the two starts, from the shortest seen to
       3R + 16 cycles more, occurs for every kind. The next job's samples,
       bursts and record must match the model, its start must follow the
       failing record's B within 40 cycles, and the failing job's status
       and record must be right
   * - ``DESC_TAIL`` written back past a fetched or held descriptor, and
       behind the running job (Descriptor ring, Withdrawing descriptors)
     - ``tail_back``
     - The write's PREADY P swept from 6 cycles before the next
       descriptor's AR to 6 after, and from 6 before its start to 4 after.
       The job must run exactly when its start in a free run is by P + 1,
       and otherwise read its slot no later than P + 2, leave
       ``DESC_HEAD`` and its slot alone and be read again once posted again
   * - No job starts after the PREADY cycle P of a CTRL write that clears
       ENABLE, ABORT included. A held descriptor waits for ENABLE, or is
       discarded by the abort and fetched again after ABORT_DONE (Fetch
       and order, Controls)
     - ``start_enable_clear``
     - Job A running with job B held behind it, and a CTRL write of 0 or of
       ABORT with its PREADY 0 to 6 cycles after the B of A's record, each
       round from reset with one fixed memory latency. B's start is taken
       from its record and its first row AR. B must start exactly when its
       start in a free run is by P, and then in the same cycle as in the
       free run. Otherwise, after CTRL 0, B must not run and ``DESC_HEAD``
       must stay at 1 until ENABLE is written again, and B then starts
       after that write without another descriptor read. After ABORT, B
       must not run or be fetched before the ABORT_DONE interrupt, and its
       slot must be read again after ENABLE, while a B that had started
       by P completes ABORTED. Every record is checked against the model.
       The ABORT rounds with B held hit ``c_abort_held``
   * - A table AR of a held descriptor discarded by ABORT or by
       ``DESC_TAIL`` written back is first offered no later than P + 1, and
       the read is dropped when it returns (Controls, Withdrawing
       descriptors)
     - ``table_discard``
     - Job A running and table job B held behind it, whose first table AR
       falls 9 cycles after the last beat D of its descriptor read, with
       the discarding write's PREADY P swept from D + 4 to D + 11 for
       either write, once with ARREADY high and once with ARREADY low for
       30 cycles from P + 1. No table AR of B may be first offered after
       P + 1, one due by P must be offered in its cycle with ARREADY high,
       one offered in P + 1 with ARREADY low must wait and be completed,
       and B must not run. B's first table burst is answered with DECERR,
       which must neither stop A nor count as a read error. B's table is
       rewritten before B is enabled or posted again, so that a job run on
       the dropped beats fails the output check. B must then be read again
       and complete OK on the new table. The ABORT rounds hit
       ``c_abort_held`` and ``c_abort_reading``, and those with B's table
       read open at the abort ``c_abort_table``

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Error
     - Tests
     - Checked by
   * - Invalid descriptor, each rule broken alone (see the table below),
       between valid jobs (Descriptor, Errors)
     - ``invalid_rules``, ``invalid``, ``random``
     - Status INVALID, in ring order, no read or write but the record (the
       rows, output and table of the broken descriptors lie in a range that
       no AR or AW may touch), record cycles at most 40, the valid job on
       the rule's edge exact
   * - RANGE one sample past the row at i = 0 and i = 2^k - 1, for k = log2 R
       and k = 2, and the same entries just fitting (Fetch window and RANGE)
     - ``range_edges``
     - Status RANGE, no burst of the failing super-group or later, its
       output rows unchanged, the next job exact
   * - RANGE in super-group 12 after earlier super-groups were written, at
       i = 0 and i = 2^k - 1
     - ``range_after_output``
     - Written bursts read back from memory after the next job, rows from
       super-group 12 on unchanged
   * - SLVERR on every beat of a row burst, DECERR on one beat of a row
       burst, SLVERR on a later table burst, DECERR on the first table burst
       (Errors)
     - ``read_errors``, ``stop_quiet``
     - Status READ_ERROR, ``READ_ERRORS``, ``IRQ_STATUS.JOB_ERROR``, no row
       read open at the record, the next job exact (its rows differ, so a late
       beat in a ring would show)
   * - SLVERR and DECERR on an output B (Errors)
     - ``write_errors``, ``stop_quiet``
     - Status WRITE_ERROR, ``WRITE_ERRORS``, every offered burst answered
       before the record, the jobs before and after exact
   * - SLVERR and DECERR on a descriptor read, DECERR on its last beat only
       (Errors)
     - ``ring_halts``, ``halt_clear``, ``register_spec_map``
     - ``HALT_DESC``, ``IRQ_STATUS.HALT`` and ``irq``, ``DESC_HEAD`` not
       past the failed index, no descriptor AR and no start during the halt,
       the refused descriptor run after the restart
   * - SLVERR and DECERR on a completion B (Errors)
     - ``ring_halts``, ``halt_clear``, ``register_spec_map``
     - ``DESC_HEAD`` advanced, ``JOBS`` counted, ``HALT_COMPLETION``, the held
       job not started, restart
   * - Saturations of a stopped job counted only for the samples it wrote
       (Rounding and saturation)
     - ``stopped_saturation``; output unit ``stop_saturation``
     - Record against the saturated samples in the bursts written, for a row
       SLVERR, RANGE and an abort. In the output bench, every sample
       saturated and jobs stopped by an abort or an output error, the
       record and the sum of ``out_sat_inc`` against the beats written. The
       output checker's ``a_sat_inc``, ``a_sat_beat`` and ``a_sat_settled``
       and the network checker's ``a_sat_full`` run in every test
   * - Row, table and descriptor read errors, output and completion B
       errors and invalid descriptors mixed at random into a job stream,
       with aborts, ENABLE gaps, the halts they cause and at most one reset
       (Errors, Controls)
     - ``random_faults`` (three seeds per build)
     - Every job's status against the one its port events allow, ABORTED
       by the P + 2 rule unless the job was fetched again, a descriptor
       error halting the ring unless the abort rule drops it, the output
       of a stopped job against the model in every burst answered OKAY and
       untouched in the others, no descriptor AR first offered more than
       two cycles after an ABORT or ENABLE-clearing write before ENABLE is
       set again, and with the engine quiet the interrupt bits, halt bits
       and counters against the records
   * - A row read error, an output write error and an abort while output
       bursts wait for their AW, with AWREADY held low from the job's first
       output AW for up to 160 cycles or the B responses held back for 72
       to 480 cycles, on long jobs, and on short jobs with the AW hold
       released from 40 cycles before the stop to 8 after it (Stopping a
       job)
     - ``stop_drain``
     - No output AW first offered in X or later and no row AR after X,
       every output AW offered before X taken and given all its W beats,
       the record AW from the latest of X + 1, the last R beat plus 4 and
       the last output B plus 2 to 32 (large) or 64 (small) cycles after
       it, the status, the stopped output against the model and the next
       job exact. The record must come in exactly that cycle unless output
       waited at the stop, which is taken as an output AW waiting or the
       write limit reached in X - 1, or a hold in the 64 cycles before X.
       For a job with output waiting the stop watch is switched off after
       X, because it expects the exact cycle
   * - SLVERR and DECERR on the second, a middle or the last table burst of
       a job with the build's largest C, on one beat or every beat, with
       AWREADY held low or ready in 10 or 30 percent of cycles (Stopping a
       job)
     - ``stop_table``
     - The checks of ``stop_drain``, with no row or table AR after X - 1

Descriptor rules
----------------

``invalid_rules`` breaks each rule alone, as the model confirms, and follows
each broken descriptor with a valid one on the rule's edge. ``invalid`` breaks
each rule once more on a different base descriptor, each followed by a valid
job.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Rule
     - Broken in ``invalid_rules``
     - Valid edge
   * - 1
     - ``IN_BASE`` 32 bytes off, ``OUT_BASE`` 16 off, ``TABLE_BASE`` 8 off
       with Table set
     - Aligned bases, and an unaligned ``TABLE_BASE`` without Table in
       ``spare_bits``
   * - 2
     - ``IN_PITCH`` and ``OUT_PITCH`` 32 and 16 bytes past a multiple of 64
     - Pitches that are multiples of 64
   * - 3
     - c = log2 R - 1 and the build's largest c + 1
     - c = log2 R
   * - 4
     - k = 0 and k = log2 R + 1
     - k = 1 and k = log2 R
   * - 5
     - s + k = c + 1
     - s + k = c
   * - 6
     - Shift 16 and 31
     - Shift 15
   * - 7
     - Table with s = 1
     - Table with s = 0
   * - 8
     - T_out 0 and S / 2
     - T_out = S
   * - 9
     - L = 0 (also breaks rule 10) and the build's largest L + 1
     - The build's largest L
   * - 10
     - L one sample short of ``T_out + (2^k - 1) * 2^s``
     - L equal to it
   * - 11
     - ``IN_PITCH`` 64 bytes short of the row
     - ``IN_PITCH`` equal to the rounded row
   * - 12
     - ``OUT_PITCH`` 64 bytes short of ``2 * T_out``, and 0
     - ``OUT_PITCH`` equal to ``2 * T_out``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Behaviour (Reset)
     - Tests
     - Checked by
   * - Every output quiet while in reset
     - Every test, ``reset_traffic``, ``reset_registers``, ``apb_in_reset``
     - Testbench assertions, and in these tests every cycle of reset. In
       ``reset_registers`` also the moment ``rst_n`` falls, at a random point
       of a cycle. The job checker's ``a_quiet_after_reset`` also holds the
       job unit's start, active and table outputs low for two cycles after
       the release
   * - Reset in mid-traffic, with reads and writes open
     - ``reset_traffic``, ``reset_registers``
     - Ports quiet, memory model reset with the block, jobs after the reset
       exact, counters from zero
   * - An APB access in the first cycle after the release
     - ``reset_traffic`` (read), ``reset_registers`` (a read after a reset in
       traffic, a write after a reset alone)
     - One wait state, no PSLVERR, the value read or written
   * - Every register back at its reset value, after a reset alone and a
       reset in traffic with the ring, interrupt, status and counter
       registers away from theirs
     - ``reset_registers``
     - Every register of the map read back
   * - A run from a random start state
     - ``random_start`` (seeds 108 and 3000), ``random_start_map``
     - ``ID``, ``STATUS``, ``IRQ_STATUS``, ``DESC_SIZE``, or every register
       of the map, then jobs exact
   * - An APB access left open across the release of reset
     - ``apb_in_reset``; register unit ``reset_access``
     - At the top level, a read of ``CONFIG`` and a write of ``IRQ_ENABLE``
       whose setup phase falls in reset wait, complete after the release
       without PSLVERR on their own register, and have two wait states
       (``a_two_waits``, ``a_apb_wait``). The register bench also cuts the
       access phase with reset

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Behaviour (Registers)
     - Tests
     - Checked by
   * - Reset values, access types, whole-register writes whatever the
       strobes and protection, address bits 1:0 ignored
     - ``register_map``, ``register_spec_map``
     - Every register read, RO writes refused with PSLVERR, RW fields by
       their mask, ``IRQ_STATUS`` not set by writes
   * - PSLVERR and read data 0 on unmapped addresses, nothing changed
     - ``register_map``, ``register_spec_map``
     - Every unmapped word of the first 256 bytes and one word of every
       256-byte page above, then every register read back
   * - ``DESC_SIZE`` 1 to 15 only, ring writes clear the pointers
     - ``register_map``
     - PSLVERR and the value kept for 0, 16, 17, 19 and all ones
   * - Ring registers refused while not idle
     - ``ring_busy``, ``ring_busy_drain``, ``halt_clear``, ``table_busy``
     - PSLVERR and the registers unchanged with ENABLE set, with a job
       running after ENABLE cleared, with a descriptor read open and no job,
       while an abort drains, on a halted ring, and while a held table
       descriptor waits for its first table burst
   * - A halt cleared by a write of ``DESC_BASE_LO``, ``DESC_BASE_HI`` or
       ``DESC_SIZE`` alone, and not by ``DESC_TAIL`` or ENABLE
     - ``halt_clear``, ``ring_halts``
     - STATUS, ``DESC_HEAD`` and ``DESC_TAIL`` after each write,
       ``IRQ_STATUS.HALT`` kept until its own clear
   * - STATUS BUSY and IDLE against the engine's state
     - ``status_busy``
     - Every poll against jobs running, transfers open, descriptor last
       beats within 8 cycles, and a held valid table descriptor from its
       descriptor's last beat until its first table burst has returned, in
       the read's cycles and the two before. One stretch holds such a
       descriptor alone, with ENABLE clear and its table AR kept waiting by
       ARREADY low, and at least four polls must fall in it
   * - BUSY kept by a held table descriptor until its first table burst has
       returned, and by a descriptor AR waiting at the port (Registers, Job
       end)
     - ``table_busy``, ``status_busy``; fetch unit ``held_busy``,
       ``desc_wait``
     - At the top level, ``table_busy`` clears ENABLE while a table job's
       descriptor read is open, then places a STATUS read or a
       ``DESC_SIZE`` write at every cycle from the descriptor's last beat
       to 12 cycles past the last beat of the first table burst. BUSY set,
       IDLE clear and the write refused are required up to that beat, and
       BUSY clear, IDLE set and the write accepted from 8 cycles after it.
       In the fetch bench, ``fetch_idle`` low from a held descriptor's
       first cycle until its first table burst has returned, and while a
       descriptor AR waits, and ``a_held_table_busy``
   * - An event and a clearing write in one cycle, for every
       ``IRQ_STATUS`` bit
     - ``irq_clear`` (DONE, JOB_ERROR), ``irq_meet`` (HALT, ABORT_DONE)
     - Each round replays a run from reset and puts the clear's PREADY from
       three cycles before the event to three after. The bit stays set
       unless the clear comes later, and one round must meet the event's
       cycle
   * - ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE``
     - ``irq_clear``, ``irq_meet``, ``halt_clear``, ``register_spec_map``
     - The line after every enable change and event, for every bit
   * - ``JOBS``, ``READ_ERRORS``, ``WRITE_ERRORS``, ``OUT_SAMPLES`` and
       ``SAT_SAMPLES`` against the testbench's counts
     - ``counters``, and the final checks of every test
     - Completion records, W beats seen, the model's saturation counts
   * - ``BUSY``, ``WAIT_RING`` and ``WAIT_OUT`` against the testbench's counts
     - ``counters``
     - Cycles of ``job_active`` without ``out_done``, and pulses of
       ``tree_wait_ring`` and ``tree_wait_out``
   * - ``BUSY`` against the cycles from ``job_start`` to the record B
     - ``busy_span``; register unit ``busy_span``
     - Sum over every job, including an invalid one and a read error, both
       ends counted. In the register bench, every cycle of ``job_active``
       but that of ``out_done``
   * - ``WAIT_OUT`` against the network's output handshake
     - ``wait_out_handshake``
     - Cycles with ``tree_out_valid`` high and ``out_tree_ready`` low
   * - Carry into the HI half and the 64-bit wrap of every 64-bit counter
     - ``counter_carry``, ``counter_wrap``
     - LO halves preset near a carry, or both halves near all ones, then a
       job. ``BUSY`` is also read with its carry between the LO and the HI
       read
   * - A LO read holds the same counter's HI half
     - ``counter_hold``, ``counter_carry``
     - For each 64-bit counter the HI half is moved between the LO and the
       HI read, and the HI read must return the value held
   * - The C header against the register map
     - ``make lint``, ``register_spec_map``
     - ``dv/dd/scripts/check_regs_h.py`` compiles ``sw/rsy_dd_regs.h`` in
       both builds and compares every register offset, field, reset value,
       structure offset and build constant with a table written from the
       specification. ``register_spec_map`` compares the testbench's
       register constants with a map written out by hand and reads the
       engine at those offsets
   * - A read returns the state of its first access cycle, and a completion
       shows in ``DESC_HEAD`` 2 cycles and in ``JOBS``, ``IRQ_STATUS.DONE``
       and ``STATUS.BUSY`` 3 cycles after its B (Register reads)
     - ``reg_sample``
     - The B of one job from 5 cycles before a read's first access cycle to
       2 after, each from reset. The value must show the completion exactly
       when the B plus its delay is at most the first access cycle, so
       never for a B in the read's setup, first access or PREADY cycle

Unit benches
============

Each unit bench drives one unit alone with its bound checker in place and
computes its expected values from the specification, without reading the
RTL. Each bench's README describes its stand-ins and tests.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - Bench
     - What it checks
   * - ``rsy_dd_job``
     - ``dv/dd/unit/job/``
     - Validation against its own reading of the twelve rules, running job
       fields, ring order, status priority and the abort rule, halts,
       descriptor requests withdrawn on ENABLE clear, abort and halt, error
       reads around an abort, ``STATUS.ABORT_DONE`` with ENABLE written
       during an abort
   * - ``rsy_dd_fetch``
     - ``dv/dd/unit/fetch/``
     - Every row AR, stream start and table burst against the fetch window
       formulas, RANGE, slot order, ``fetch_idle`` for held table
       descriptors and waiting descriptor ARs
   * - ``rsy_dd_rtn``
     - ``dv/dd/unit/rtn/``
     - Ring contents after interleaved and failing bursts, fill notices, tag
       frees, beats dropped after a stop
   * - ``rsy_dd_tree``
     - ``dv/dd/unit/tree/``
     - Network outputs and their saturation flags against the pass math,
       wait pulses and slot frees
   * - ``rsy_dd_out``
     - ``dv/dd/unit/out/``
     - Every AW and W beat, the completion record and its saturation count
       of the beats written, stops and write errors, and the output rate at
       every residue of the pitch modulo 512 bytes
   * - ``rsy_dd_regs``
     - ``dv/dd/unit/regs/``
     - Every access, PSLVERR, ``irq`` and the ``regs_*`` outputs against a
       model of the register table, counter carries, accesses open across
       the release of reset, the span that ``BUSY`` counts

``make test-dd-checkers`` runs the checker self-test. A stimulus module drives
the two top-level checkers alone, first cleanly, when no assertion may fire,
then with one planted fault per assertion, each of which must be reported by
its own assertion.

Cover points
============

Cover points are ``cover property`` statements (``c_`` names) and covergroup
bins (``cg_`` names) in the cover module ``rsy_dd_cover``
(``dv/dd/tb/rsy_dd_cover.sv``), which is bound into ``rsy_dd_top`` as
``u_cover`` in every run. A covergroup row covers every bin below it. The
points watch the ports where the event shows there, and otherwise the nets of
the specification's internal interfaces (``job_*`` of Running job, ``regs_abort``,
``job_halt_*`` and ``job_ev_abort_done``, ``fetch_tag_*``, ``fetch_stream_*``,
``tree_slot_free``, ``tree_ring_read``, ``rtn_ring_grant``, the network output
handshake, ``tree_wait_ring``, ``out_record_offer``, ``out_wbeat`` and
``out_sat_inc``). Job fields are read in the cycle after ``job_start``.

Some points need state that no net shows, and ``rsy_dd_cover`` keeps shadow
counts for them:

* the row, table and descriptor reads open (AR less RLAST per ID range), the
  write bursts open, and the kind of each write burst, which is the completion
  record when its AW handshake comes in or after the ``out_record_offer``
  cycle, since B follows AW order on the one write ID,
* a held descriptor, from the OKAY last beat of a descriptor read that is not
  dropped by an abort in progress until ``job_start`` or ``regs_abort``,
* the offset table entries as read, by address, from the table ARs and their
  beats in order,
* the ring slots in use (``fetch_tag_valid`` less ``tree_slot_free`` per ring,
  cleared at ``job_start``), the ring of every row tag, and the kept output
  pairs of the job.

The counts carry assertions (``a_open_counts``, ``a_b_kind``,
``a_ring_slots``), so a count that leaves its range fails the test instead of
giving a false hit. A point is hit in a build when some run of that build hits
it, and it must be hit in every build of its Builds column. A bin that exists
in one build only (a lane beyond the small build's beat) is not required of
the other.

.. list-table::
   :header-rows: 1
   :widths: 26 44 10 20

   * - Cover point
     - Event
     - Builds
     - Test
   * - ``cg_pass.cp_s_k1``
     - A valid job starts with k = 1, one bin per s from 0 to the build's
       largest c less 1
     - large small
     - ``shapes``, ``levels``
   * - ``cg_pass.cp_s_k2``
     - As above with k = 2, s up to the largest c less 2
     - large small
     - ``shapes``, ``levels``
   * - ``cg_pass.cp_s_k3``
     - As above with k = 3
     - large small
     - ``shapes``, ``levels``
   * - ``cg_pass.cp_s_k4``
     - As above with k = 4, which only the large build has
     - large
     - ``shapes``, ``levels``
   * - ``cg_pass.cp_width``
     - A valid job starts with 16-bit and with 8-bit input, one bin each
     - large small
     - ``widths``
   * - ``cg_pass.cp_shift``
     - A valid job starts with shift n, one bin per shift from 0 to 15
     - large small
     - ``shifts``
   * - ``c_saturated_beat``
     - An output W beat holds a saturated sample (``out_sat_inc`` not 0)
     - large small
     - ``saturation``
   * - ``c_in_pitch_64``
     - A valid job starts with an ``IN_PITCH`` that is not a multiple of 512
     - large small
     - ``pitches``
   * - ``c_out_pitch_64``
     - A valid job starts with an ``OUT_PITCH`` that is not a multiple of 512
     - large small
     - ``pitches``
   * - ``c_table_window_first``
     - A table job completes OK with an entry of 0, so a window starts at
       sample 0 of its row
     - large small
     - ``tables``
   * - ``c_table_window_last``
     - A table job completes OK with an entry whose window ends on the row's
       last sample (``o(i) + T_out + 2^k - 1 = L``)
     - large small
     - ``tables``
   * - ``c_seam_smallest_tout``
     - In a job with T_out = S, the first kept output pair of super-group 1
       or later leaves the network
     - large small
     - ``super_groups``, ``channels``
   * - ``cg_row_start.cp_wide``
     - A row stream of 16-bit input starts at sample position p of its beat
       (``fetch_stream_lane``), one bin per p from 0 to S - 1
     - large small
     - ``lanes``
   * - ``cg_row_start.cp_narrow``
     - As above for 8-bit input, p from 0 to 2S - 1
     - large small
     - ``lanes``
   * - ``cg_status.cp_status``
     - A completion record is offered with status OK, INVALID, RANGE,
       READ_ERROR, WRITE_ERROR or ABORTED, one bin each
     - large small
     - ``invalid_rules``, ``range_edges``, ``read_errors``,
       ``write_errors``, ``abort_sweep``
   * - ``cg_read_error``
     - An R beat with SLVERR or DECERR, crossed with its read (row, table or
       descriptor)
     - large small
     - ``read_errors``, ``desc_error_abort``
   * - ``cg_write_error``
     - A B response with SLVERR or DECERR, crossed with its burst (output
       burst or completion record)
     - large small
     - ``write_errors``, ``range_write_error``, ``ring_halts``
   * - ``c_halt_desc``
     - ``job_halt_desc`` rises
     - large small
     - ``ring_halts``, ``desc_error_abort``
   * - ``c_halt_completion``
     - ``job_halt_completion`` rises
     - large small
     - ``ring_halts``, ``halt_clear``
   * - ``c_abort_quiet``
     - ``regs_abort`` with no job running, no descriptor read open and none
       held
     - large small
     - ``abort_twice``
   * - ``c_abort_fetch``
     - ``regs_abort`` with a descriptor read open and no job running
     - large small
     - ``abort_sweep``, ``desc_error_abort``
   * - ``c_abort_held``
     - ``regs_abort`` with a descriptor held
     - large small
     - ``abort_twice``, ``abort_sweep``
   * - ``c_abort_reading``
     - ``regs_abort`` with the job running and not stopped, its record not
       offered, row reads open and no output write open
     - large small
     - ``abort_sweep``
   * - ``c_abort_writing``
     - As above, with row reads and output writes open
     - large small
     - ``abort_sweep``
   * - ``c_abort_draining``
     - As above, with output writes open and no row or table read
     - large small
     - ``abort_sweep``
   * - ``c_abort_table``
     - As above, with a table read open
     - large small
     - ``abort_sweep``, ``abort_dropped_reads``
   * - ``c_abort_record``
     - ``regs_abort`` while the running job's record has been offered and
       its B has not come
     - large small
     - ``abort_record``
   * - ``c_reset_in_traffic``
     - ``rst_n`` falls with a read or a write open
     - large small
     - ``reset_traffic``
   * - ``c_obuf_full_w_held``
     - The output buffer does not take the network's output
       (``tree_out_valid`` high, ``out_tree_ready`` low) while a W beat waits
       for ``axi_wready``
     - large small
     - ``shapes`` and most others
   * - ``c_ring_full_wait``
     - A row burst is given to a ring whose eight slots were all in use at
       some cycle since that ring's previous burst of the job
     - large small
     - ``throughput_wide`` and most others
   * - ``c_ring_run_stall``
     - The network waits on a row reader (``tree_wait_ring``) in the cycle in
       which a read of ring r is refused, or the next, while the R beats of
       the cycles before have all gone to ring r, at least one whole burst
       of them (8 beats large, 16 small)
     - large small
     - ``throughput_table_behind`` (large seed 37, small seed 25),
       ``throughput_pitch`` (large)
   * - ``c_window_4k``
     - A row burst that is not the first of its stream starts on a 4 KB
       boundary, so the row's window crosses it
     - large small
     - ``pitches``

Some points are approximations of the event named in the requirements:

* ``c_obuf_full_w_held`` takes ``out_tree_ready`` low as a full output
  buffer. No net shows the buffer's level.
* ``c_ring_full_wait`` takes a ring's next burst after a full ring as proof
  that its generator waited. The generator's own request is not on a net.
* ``c_table_window_first`` and ``c_table_window_last`` look the entries up in
  the table as last read at each address, so a table rewritten at the same
  address by a later job between the reads and the record would be judged on
  the new entries.
* ``c_ring_run_stall`` is hit in two runs of the large build and one of the
  small, by the seeds of those runs rather than by a test written for it. In
  the large build ``random`` seeds 100 to 172 and ``throughput_table_behind``
  seeds 26 to 36 miss it, so a change of the RTL's timing can leave it unhit.

Coverage
========

``make coverage`` runs ``coverage-top`` for Rousay-HSU (see the Rousay-HSU
test plan) and then ``coverage-dd`` for the engine, and prints the figure line
of each. ``coverage-dd`` compiles ``rsy_dd_tb`` in both builds in Verilator
with line, branch and user coverage, without C++ optimization for the compile
time (``COVERAGE_COMPILE``), runs ``dv/dd/tests/tests.list`` less the tests
named in ``COVERAGE_DD_SKIP``, merges the data of every run and reports lines
and branches of every file under ``rtl/dd/`` and every cover point of the table
above with its hits in each build and the tests that hit it. The Rousay-HSU
figure covers ``rtl/`` outside ``rtl/dd/`` and ``rtl/macros/``, so the shared
files of ``rtl/common/`` count in that figure only.

``coverage-dd`` fails when a run fails that is not in the known-failures list,
when a build does not compile, when lines or branches under ``rtl/dd/`` are
under 90%, when a cover point of the table is missing from the data or has no
hit in a listed build, or when ``rsy_dd_cover`` has a point that the table
does not list. A missing data file, a line of a data file that cannot be
parsed, a waiver of a line that is hit and a skipped test that the list does
not hold also fail it. No line is waived (``COVERAGE_DD_WAIVERS`` is empty),
so the figures below count every line and branch. The data of each run stays
in ``build/coverage-dd/<test>_<build>_<seed>/coverage.dat``.

Four tests are left out of the coverage run (``COVERAGE_DD_SKIP``) to keep
the CI run short, and ``make test-dd`` runs them as usual. ``largest_job``
runs one job of the build's largest L for millions of cycles, and the
unoptimized coverage build had not finished either build's run after 265
seconds. ``throughput_pitch``, ``stop_table`` and ``tail_wrap`` took 180 to
451 seconds a run in the coverage build, against 1 to 20 seconds for most
tests. Merging the data of a full run of commit 0d25b8f without those three
gave the same lines, branches and cover points as with them, and the list
without all four reaches every line of ``rtl/dd/`` and every cover point in
both builds.

One branch is not hit. In ``rtl/dd/out/rsy_dd_out_sched.v`` the last
``else`` of the AW valid flags (no start, no record, no free cycle and
``axi_awvalid`` low) cannot be taken, because a held burst whose AW is not
offered is one that ``job_stop`` drops, which makes the cycle free. This was
found by reading the RTL, and the branch is counted as missed.

Results
-------

The figures below are from ``make coverage`` as ``.ci/run`` runs it, on a
fresh clone of commit 85d7f97 with 8 jobs, over 161 runs of the engine's list
(the four tests above left out). Every run passed, and a run of commit 0d25b8f
over 170 runs, with only ``largest_job`` left out, gave the same figures. The
engine's RTL in both commits is that of e0ab386, its last RTL change.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - Lines under ``rtl/dd/``
     - 90%
     - 100.0% (1456 of 1456)
   * - Branches under ``rtl/dd/``
     - 90%
     - 99.8% (615 of 616)
   * - Cover points hit in every listed build
     - every point
     - 202 of 202 (32 rows)

Most runs of the coverage build take under 20 seconds. The longest ones are
left out, as given above.

Proofs
======

``make formal`` runs every proof of ``dv/formal/dd_ring/`` and
``dv/formal/dd_out/`` beside Rousay-HSU's, in the small build. Each property
is also a concurrent assertion in a bound checker that runs in every engine
test. A property that spans units is proved in parts, each assuming what the
others prove. The assumptions, the assertions that check them in simulation,
the planted faults each proof was shown to fail on, and the exact form of
every property are in the two folders' ``README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Property
     - Proofs
     - Form
   * - A row ring slot is written only while it is given to the burst that
       fills it, and is never overwritten before the reader has left it
     - ``rtn_land``, ``fetch_slot``, ``reader_free``
     - unbounded
   * - Every R beat of a row burst lands exactly once, at its word of its
       own ring, or is dropped for an error or a stop
     - ``rtn_land``
     - unbounded
   * - No row, table or descriptor read leaves its 512-byte block
     - ``fetch_slot``, ``table_block``
     - unbounded
   * - A row reader partway through a stream never waits for a ring that no
       outstanding or coming burst will fill
     - ``ring_wait``
     - bounded, 20 cycles from reset
   * - An output buffer slot is rewritten only after its W beat, and every
       beat leaves W once, in burst and AW order
     - ``out_slot``
     - unbounded
   * - No output or record write leaves its 512-byte block
     - ``out_block``
     - unbounded
   * - A job starts only after the previous record's B with the row reads
       idle, row reads are taken only for a running job that has not
       stopped, and a record is offered once per job, after the B of every
       output burst
     - ``job_order``, ``out_record``
     - unbounded
   * - Progress in parts: the W path, the output address issue, the record,
       the job start after a record's B and the descriptor AR each respond
       within a stated bound when the memory answers within its own, and the
       network offers a pair within 41 cycles not counting ring waits
     - ``prog_w``, ``prog_sched``, ``out_record``, ``prog_job``,
       ``prog_ar``, ``prog_tree``
     - unbounded, memory waits of 3 cycles

Whole-job progress is not proved as one property. The parts above bound a
job's record and the next job's start, and the network's offer apart from
ring waits, but the ring waits and the output buffer's acceptance have no
proved bound, so that a job with output
reaches its record is checked only in simulation (``a_order_progress``, no 64
cycles without movement while the memory owes nothing). The ring wait proof
is bounded and leaves out a row waiting for its next stream. That a tag is
given to one burst at a time is assumed by the ring proofs and checked only in
simulation (``a_tag_unique``). No engine proof runs in the large build.

What is not tested
==================

* An APB access whose access phase is cut by reset, after a setup phase out
  of reset, is tested only in the register bench (``reset_access``).
  ``apb_in_reset`` starts both of its accesses in reset.
* Whether the HI holding register is shared between counters is not tested.
  Only a LO read followed by a HI read of the same counter is.
* ``WAIT_RING`` is compared only with the network's own ``tree_wait_ring``
  pulses. No net of the specification shows a row reader without a sample,
  so the testbench has no count of its own.
* ``busy_span`` takes each job's start from its completion record, as the
  specification defines it, while ``counters`` still compares ``BUSY`` with
  ``job_active`` and ``out_done``, which the engine drives.
* A RANGE stop has no event at the ports, so its stop cycle is judged only by
  the flow checker, and ``range_write_error`` takes the job's last row AR as
  the time of RANGE. A read error that is not the job's first stop event is
  not given its own stop cycle.
* In ``start_race`` a read error job cannot end sooner than about 37 cycles
  (large) or 38 (small) after its start, against 13 for INVALID, so for that
  kind the next start falls only on the later part of the failing job's
  output set-up.
* ``reg_sample`` places only the completion B against a read. The other
  delays of Register reads are not swept.
* In ``desc_withdraw`` the withdrawn request waits behind a row AR at the
  port, so no top-level test clears ENABLE or aborts while a descriptor AR
  itself waits unaccepted at the port. The fetch bench's ``desc_wait`` does.
* The last cycle that the withdrawal bound allows is reached only in the
  halt rounds of ``desc_withdraw``, where a descriptor AR is first offered
  two cycles after the halting completion B. No top-level run offers one in
  cycle P + 2 of an abort or two cycles after ENABLE is cleared, so those
  bounds are checked only as limits that the engine stays inside.
* ``halt_clear`` counts the bound of a descriptor read error from the read's
  last beat, because the specification gives that case no cycle of its own.
* ``desc_error_abort`` puts the error on the descriptor read's last beat
  only. An error on the first of the small build's two beats, with the last
  beat next to P, is not tested at the top level.
* An ENABLE write whose PREADY comes exactly two cycles before the
  ABORT_DONE interrupt is not judged by ``abort_enable``, because
  ``STATUS.ABORT_DONE`` can rise in the interrupt's first cycle or in the
  cycle before it.
* ``status_busy`` counts only a valid held table descriptor as busy, because
  an invalid one reads no table. Whether an invalid descriptor with Table set
  keeps BUSY while it is held is not tested.
* No top-level test aborts a halted ring or a running invalid descriptor, or
  writes a ring register in the cycle a halt or an abort completes.
* ``start_enable_clear`` places the write only around a start that follows
  the previous record's B with the descriptor already held. A start that
  waits on its own descriptor's last beat, or on a table burst, is not swept
  against the write.
* A ``DESC_TAIL`` write that leaves a held table descriptor posted, with PREADY
  7 cycles after the descriptor's last beat, delays its first table AR by one
  cycle, as Fetch and order states. The job unit bench drives the wait, but no
  top-level test places such a write.
* An error on the first table burst of a held job that is not aborted is
  simulated in ``read_errors`` only where that burst happens to be read
  while the job before it runs, and no top-level test requires it. The fetch
  bench's ``table_error`` does.
* The block has one reset. The memory model is always reset with the block,
  as the specification requires, so a memory that keeps responses across the
  engine's reset is not modelled.

Known failures
==============

``dv/dd/tests/known_failures.list`` and the known-failure lists of the unit
benches are empty.
