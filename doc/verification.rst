=========
Test plan
=========

Rousay-HSU is verified at the top level by the testbench ``rsy_tb``, which
places ``rsy_top`` as ``u_dut`` between an AXI4 memory model and a host model
that drives APB and serves the descriptor and candidate rings. Every record,
completion field, counter and spectrum burst is compared with the bit-exact
reference model, and every sum with the float64 model. Protocol rules of the
specification are checked by the memory model, by assertions in ``rsy_tb`` and
by the bound checkers of ``dv/checkers/``, which run in every test. The cover
module ``rsy_cover`` (``dv/tb/rsy_cover.sv``) is bound into ``rsy_top`` and
watches the ports and the internal nets. The same sources run in the simulator
(``make test``) and in Verilator, which measures line, branch and cover point
coverage (``make coverage``). The testbench itself is described in
``dv/tb/README.rst``. Unit testbenches (``dv/unit/``) and proofs
(``dv/formal/``) carry their own descriptions and are not part of this plan.

Tests run on fixed seeds in both builds. The single-queue tests are listed in
``dv/tests/tests.list``, the multi-queue tests in ``dv/tests/queue_tests.list``,
the tests written against planted faults in ``dv/tests/mutant_tests.list`` and
three seeds per build of the random test in ``dv/tests/random_tests.list``.
``make test`` and ``make coverage`` run all four lists. Many more seeds of the
random test run outside CI (see Random regression).

Features and tests
==================

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or rule (specification section)
     - Tests
     - Checked by
   * - Harmonic sums of every level, exact and within N/2 LSB of float64
       (The math)
     - ``all_sums``, ``random_spectra``
     - Reference model, float64 model
   * - Interpolation ties, clamp at the last bin, bins below N (The math)
     - ``low_bins``, ``end_clamp``
     - Reference model
   * - Threshold, window W = 1 to 8, plateau yields its lowest bin, absent
       window bins at both ends (Thresholds and peaks)
     - ``plateau_edges``, ``random_spectra``, ``all_levels``
     - Reference model
   * - Spectra of one beat and jobs with no candidate (Memory formats)
     - ``smallest``
     - Reference model, charge field equal to 0
   * - Back-to-back jobs with a change of W, issue stalls at job boundaries
       (Internal interfaces, Credit loop)
     - ``back_to_back_w``
     - Reference model, stalls at two boundaries or more, both job slots
       busy, a credit stall with the next job dispatched
   * - Every level of one bin a candidate in the same cycle
     - ``all_levels``, ``all_sums``
     - Reference model, cycle watchdog
   * - Spectrum read pattern, burst shapes, outstanding limits, 4 KB and ring
       end splits of writes, partial strobes (AXI use)
     - Every test
     - Memory model, burst-by-burst comparison with the generator pattern
   * - Throughput of at least 0.95 bins per cycle, alone and back to back
       (Throughput)
     - ``throughput``, ``throughput_b2b``
     - ``THROUGHPUT`` line measured on ``sched_disp_valid`` and ``hsum_*``
   * - Reset quiet ports, APB access in the first cycle after release, register
       reset values (Reset)
     - ``reset_mid_traffic``, ``reset_all_queues``
     - ``rsy_tb`` assertions, host model
   * - APB accesses set up in the cycle before ``rst_n`` falls, while it is
       low, in the cycle it rises and in the cycle before R, held until they
       complete, and an ordinary access
       set up in R: reads of ``CONFIG``, of queue 1's ``QUANTUM``, ``QSTATUS``
       and ``DESC_SIZE`` and of an unmapped address, writes of ``INTERVAL`` and
       of the last queue's ``QUANTUM`` (Reset, Registers)
     - ``apb_reset_hold``
     - ``apb_pready`` low in reset and high exactly in cycle R+2, PRDATA and
       PSLVERR of the register tables, each write read back by an ordinary
       access with the other registers unchanged, no AXI request
   * - Random initial state of datapath registers
     - ``random_init``
     - Reference model
   * - Register map, access types, PSLVERR, counters, interrupts (Registers)
     - ``registers``, ``header_map``
     - Host model, ``sw/rsy_regs.h`` compared through APB
   * - 64-bit counters read LO then HI across a carry into the HI half
       (Registers)
     - ``counter_carry``
     - ``BINS`` and ``READ_BEATS`` preset near 2^32 and compared with the host's
       and the memory's counts. ``BUSY`` read while the carry falls between
       the LO and the HI read, which the test must reach
   * - Charge of every job, exact against the credit stalls of its bins, and
       the lower bound on stalls of a job that accepts many records
       (Candidate credit)
     - Every test, ``charge_bound``
     - Scoreboard against ``lkp_count_stall_credit`` and ``STALL_CREDIT``.
       In ``charge_bound`` each job runs alone, so the charge must equal the
       rise of ``STALL_CREDIT`` and the bound is checked with ``STALL_LANE``
   * - DRR shares within 0.02 and the wait bound (Queues and scheduling)
     - ``fairness_weights``, ``fairness_mixed``
     - Shares over 64 dispatched spectra, and no other queue dispatched twice
       between two dispatches of a queue whose quantum covers its spectrum
   * - DRR shares within 0.02 for weights whose round-robin cycle does not
       fit a 64-spectrum window (Queues and scheduling)
     - ``fairness_window``, a known failure
     - Worst deviation over every window of 64 completions after the first
       32, which fails above 0.02
   * - Wait of a queue whose quantum is below its spectrum size (Queues and
       scheduling)
     - ``wait_small_quantum``
     - Dispatches of each other queue between two dispatches of the queue,
       at most ``ceil(nbins / QUANTUM)`` and reaching it
   * - Every charge subtracted once from its own queue's deficit, also when
       charges of one queue come close together (Queues and scheduling)
     - Every test, ``random_queues``
     - Scheduler checker (``a_charge_*``), which keeps the exact sum of the
       charges waiting for each queue. The unit bench's ``turnover`` and
       ``stacked`` tests and the charge proofs of ``dv/formal/sched/`` check
       the same rule, and only they bring two charges of one slot within 39
       cycles
   * - Blocked queues keep their deficit, empty queues keep a negative
       deficit, the deficit saturates, credit stalls are charged to the queue
     - ``ring_blocked_release``, ``isolation``, ``isolation_sparse``,
       ``isolation_review``, ``isolation_interval``, ``deficit_saturation``
     - Bin rates of the other queues
   * - Per-spectrum quota, quota on the last bin, per-interval quota and its
       restart on a write to ``INTERVAL``, quota raised above the ring
       (Candidate rings and quotas)
     - ``quota_then_ordinary``, ``quota_last_item``, ``quota_interval``,
       ``interval_rewrite``, ``quota_raised``
     - Drop counts in completion records and counters
   * - A slow host stalls only its own queue
     - ``ring_full_own``
     - Progress of the other queues
   * - Abort in every phase of a job, including a completion write in
       flight, and fetch resumes at the oldest undispatched descriptor (Queue
       controls)
     - ``abort_phases``, ``abort_completion_outstanding``, ``abort_resume``
     - Records are a prefix of the expected ones, ABORT_DONE, no later write
   * - Abort in each of the 30 cycles before and after its queue's dispatch and
       in the dispatch cycle itself, where the abort wins (Queue controls)
     - ``abort_at_dispatch``
     - Each trial replays a calibration run from reset up to the abort, so the
       dispatch cycle is known. No dispatch from the abort's cycle on,
       completion status, ABORT_DONE and its interrupt, and the next
       descriptor read. The test fails unless one abort reached the
       scheduler (``cand_q_abort``) in the calibrated dispatch cycle
   * - Abort whose PREADY cycle falls in each of the 12 cycles before and
       after the first AWVALID of its job's completion record, and in that
       cycle itself (Queue controls)
     - ``abort_at_completion``
     - Each trial replays a calibration run from reset. The memory holds the
       job's record responses for 40 cycles, so every record is written
       before the sweep window. Status ABORTED exactly when PREADY is three or
       more cycles before the trial's first AWVALID, with the other words as
       calibrated and the charge no higher, otherwise the completion words
       and AWVALID cycle as calibrated. ABORT_DONE not before the completion
       response, its interrupt, re-enable and the next descriptor read, and
       the other queue's job as calibrated. The test fails unless both
       outcomes occur, and prints the boundary as ``ABORT_BOUNDARY``
   * - Read errors on spectrum and descriptor beats, error B on candidate and
       completion writes (Errors)
     - ``read_error_cutoff`` (SLVERR, and DECERR with ``+DECERR``),
       ``slverr_one_stream``, ``desc_decerr`` (DECERR, and SLVERR with
       ``+SLVERR``), ``write_error``, ``completion_write_error``
     - Status codes, counters, halt bits, other queues unaffected
   * - Invalid descriptors complete in queue order (Queues and scheduling)
     - ``invalid_behind_long``
     - Completion order and status INVALID
   * - Ring registers refused while the queue is not idle, ring moved after a
       drain (Queue controls)
     - ``ring_regs_busy``, ``ring_move_after_drain``, ``registers``
     - PSLVERR, registers unchanged, no stale dispatch
   * - Every queue at once with random jobs, quotas, errors and queue controls
       (all sections above)
     - ``random_queues``
     - Reference model and the rule bounds of Random regression

Random regression
=================

``random_queues`` runs every queue of the build at once (8 in the large build,
4 in the small) until each has posted its budget of jobs and every posted job
has completed. Each queue has a host process of its own that waits a random
time, then posts descriptors, serves its rings or takes a queue control
action. All random choices come from the test's seed through the testbench's
own generator, so a seed gives the same run in the simulator and in
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stimulus
     - Range
   * - Jobs per queue
     - Uniform over half to one and a half times 12 (large) or 20 (small), or
       ``+RANDOM_JOBS``
   * - Spectrum length
     - 1 to 8 beats (35%), 9 to 64 (40%), 65 to 192 (20%) and 256 to 768 (5%),
       in units of 32 bins, so 32 to 24,576 bins
   * - Spectrum contents
     - Noise with a pulsar, uniform powers, ramps, and noise floored at 1
   * - Threshold of each level
     - 0, noise based at 0 to 8 standard deviations, uniform over 0 to 400 N,
       the largest sum or ``0xffffff``. One job in ten has every level at 0
   * - Window W
     - 1 to 8
   * - Rings and quotas, drawn again at every ring move
     - ``DESC_SIZE`` 2 to 6, ``CAND_SIZE`` 6 to 14, ``QUANTUM`` 64 to 2,048 or
       8,192 to 40,000, ``QUOTA_SPECTRUM`` 0, 1 to 48, up to half the ring,
       the whole ring, or above the ring (every descriptor invalid)
   * - Per-interval quota
     - ``INTERVAL`` 0 or 64 to 4,096 cycles for the run, ``QUOTA_INTERVAL`` 0
       or 1 to 64 per queue
   * - Invalid descriptors
     - 7% of jobs: spectrum address off 256 bytes, ``nbins`` not a multiple
       of B, 0 or above the maximum, W of 0 or 9 to 15
   * - Read errors
     - 6% of jobs read SLVERR or DECERR on one random beat of their own
       spectrum. 1% of descriptors answer their read with an error
   * - Write errors
     - One beat of a quarter of the candidate rings (within its first 256
       records) answers writes with an error, on queues without a
       per-interval quota. 1% of descriptor slots answer the completion write
       with an error
   * - Queue controls
     - Disable and enable and drain in 0.6% of host actions each, abort in
       0.4%, at any time. Ring moves in 0.3%, taken only one time in five
       while descriptors are posted
   * - Quick slot turnover
     - In 0.3% of host actions a zero-bin job and two jobs of one or two beats
       are posted together, and the queue is aborted as soon as the last of
       them is dispatched, so that jobs of one slot end close together while
       the visits of other queues run
   * - Host service
     - A host action follows a wait of 4 cycles up to the queue's limit,
       which is 20 to 300 cycles for 70% of queues and 500 to 3,000 for the
       rest. Posting takes 30% of actions and service 67%. In 0.8% of actions
       ``CAND_HEAD`` is held back for 1,000 to 30,000 cycles
   * - Memory
     - Read latency 200 to 450 cycles throughout. R stalls of 20 to 1,500
       cycles, B latency of up to 1,500 cycles, and AR, AW and W ready rates
       changed every 200 to 4,000 cycles

A queue that halts (``HALT_DESC`` or ``HALT_COMPLETION``) is recovered by
software's own sequence: disable, wait for ``IDLE``, settle the completions
below ``DESC_HEAD`` and move both rings. Descriptors still posted at a ring
move are discarded by the specification's rule for DESC register writes, and
none of them may be dispatched later. Every other posted descriptor must
complete exactly once, in ring order.

The scoreboard checks each completion as follows. A job is aborted when it was
dispatched no later than three cycles after the QCTRL write and its completion
response came after the write. The three cycles allow for the write to reach
the scheduler. A completion counts as issued in the cycle its AW is first
offered, since its record is fixed from then on.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Status
     - INVALID for an invalid descriptor. ABORTED for an aborted job, except
       that a job whose completion write was issued before the abort reached
       the scheduler may also keep its own status. READ_ERROR for a job with
       an error beat, or ABORTED when it was aborted. Otherwise WRITE_ERROR
       exactly when the job's records touch a ring beat that answers an error,
       and OK otherwise
   * - Completion writes
     - Each completion is written to its own descriptor slot, in ring order.
       No completion write is left over at a ring move or at the end
   * - Completion words
     - Done bit, tag, first record equal to the host's ``CAND_TAIL``, words 8
       to 15 zero. The charge is checked by the host model's rule (exactly
       the credit stalls of the job's bins at issue, at most those for a cut
       job, 0 for an invalid descriptor) and is at most the cycles from
       dispatch to the completion write
   * - Records
     - Each record is a later candidate of the reference model than the one
       before it, with every field equal. A record in a beat that answered an
       error is not stored and is taken as the next candidate
   * - Drops of a job that ran to the end
     - Walking the model's candidates in order, a candidate is a per-spectrum
       drop once the job has accepted ``QUOTA_SPECTRUM`` records, otherwise a
       per-interval drop when it has no record. Both counts and the bins must
       equal the completion record's. Without a per-interval quota no
       candidate may be missing
   * - Drops of a cut job (ABORTED or READ_ERROR)
     - The same walk up to the last record. Past it, the reported drops may
       add up to the candidates that left the peak units no later than four
       cycles after the abort or the error mark (``rtn_fail_set``), all of the
       kind the walk has reached. The record count has the same limit, and the
       bins may not exceed ``nbins``
   * - Lost completion
     - The slot still holds the descriptor. The job's records, given by the
       next completion's first record or by ``CAND_TAIL``, pass the record
       check, and its drops widen the counter ranges below
   * - Per-interval quota
     - With one offset between the peak units and the filter (searched from -8
       to 24 cycles), no interval accepts more than ``QUOTA_INTERVAL`` records
       of a queue and every per-interval drop comes after the quota is used
       up. A queue with a lost completion is left out of this check
   * - Dispatch
     - Only descriptors of the queue's current ring, each once and in ring
       order, with ``nbins`` 0 for an invalid one. None while the latest QCTRL
       write that had three cycles to arrive disables, drains or aborts the
       queue, and none after a halt of the same ring
   * - Drain and abort
     - When ``DRAINED`` or ``ABORT_DONE`` is read, every dispatched job of the
       queue has had its completion response and, for ABORT_DONE, no
       descriptor read is outstanding. The queue writes nothing afterwards
   * - Halts and interrupts
     - The halt bits equal the non-stale descriptor read errors and the
       completion write errors seen on the ring. ERROR is raised only after
       one of them. A descriptor read requested up to three cycles after an
       abort counts as stale
   * - Counters at the end
     - ``DESC_HEAD``, ``CAND_TAIL``, ``RECORDS`` and ``WRITE_ERRORS`` exact.
       ``JOBS``, ``DROP_SPECTRUM``, ``DROP_INTERVAL`` and ``BINS`` within the
       slack of lost completions. ``READ_ERRORS`` within the jobs that ended
       READ_ERROR and those that had an error beat and ended ABORTED
   * - Memory
     - Every candidate ring holds the fill pattern outside settled records,
       checked at each ring move and at the end. Spectrum bursts and the read
       counters as in every test

The wait bound of the specification is checked on every dispatch whose
waiting time can be measured at the ports and nets. The window starts at the
latest of the queue's previous dispatch, its last QCTRL or ``CAND_HEAD`` write,
and the return of the descriptor that was dispatched. The window is used only
when the job is invalid or the ring could reserve the quota at its start
(counted from the completions and ``CAND_HEAD`` writes), the quantum covers
the job, and no job of the queue has yet reported a charge, because a charge
can leave the deficit negative. From 16 cycles after the start until the
dispatch, no other queue may be dispatched twice. The 16 cycles cover the
visit pipeline. The test fails when no window can be used. Progress of every
queue is bounded by the cycle watchdog (4,000,000 cycles, or ``+CYCLES``) and
by a limit of 300,000 cycles on every wait for a status bit.

Each run prints the shortest time between the charges of two jobs of one job
slot, and counts the pairs that came within 64 cycles with visits between
them. Every charge is followed into its queue's deficit by the scheduler
checker (``a_charge_*`` in ``dv/checkers/rsy_sched_chk.sv``), and the
testbench fails a charge for an empty slot or a second charge of one job. The
scheduler keeps every charge without that rule, which is a check of the
lookup unit only.

``make regress SEEDS=N JOBS=J`` runs N seeds per build, starting at seed 1000
(``SEED_BASE``), J at a time. It prints a line per run and ends with one
summary line that counts the runs of each build. It fails when a run fails
that is not listed in ``dv/tests/known_failures.list``, which can name one seed
with ``seed=N``.

``make regress SEEDS=200 JOBS=2`` ran seeds 1000 to 1199 of each build with
the result below. It was run again after the scheduler kept its waiting
charges per queue and gave the same runs and every total in the second table
again.

.. list-table::
   :header-rows: 1

   * - Build
     - Runs
     - Passed
     - Failed
     - Known failures
   * - large
     - 200
     - 200
     - 0
     - 0
   * - small
     - 200
     - 200
     - 0
     - 0

.. list-table::
   :header-rows: 1

   * - Totals of those runs
     - Large
     - Small
   * - Jobs completed, including lost completions
     - 14,177
     - 11,904
   * - OK, INVALID, READ_ERROR, WRITE_ERROR, ABORTED
     - 9,215, 2,000, 710, 391, 1,734
     - 7,523, 1,773, 594, 345, 1,575
   * - Completion writes that answered an error
     - 127
     - 94
   * - Records checked
     - 1,686,054
     - 1,230,927
   * - Records dropped per spectrum, per interval
     - 10,997,764, 1,551,213
     - 7,336,804, 1,133,379
   * - Aborts (quick turnovers included), with spectrum bursts of the queue
       outstanding, with writes outstanding
     - 6,471, 1,109, 311
     - 3,207, 1,127, 254
   * - Quick slot turnovers, aborted at their last dispatch
     - 2,722, 2,714
     - 1,354, 1,351
   * - Pairs of charges of one slot within 64 cycles with visits between
       them, shortest time between two charges of one slot
     - 96, 39 cycles
     - 76, 39 cycles
   * - Drains, disables, ring moves
     - 5,677, 5,610, 565
     - 2,728, 2,742, 287
   * - Halts on a descriptor read error, on a completion write error
     - 156, 121
     - 130, 92
   * - Posted descriptors discarded by a ring move
     - 5,037
     - 4,190
   * - Dispatches checked against the wait bound, left out
     - 6,467, 7,710
     - 5,505, 6,399
   * - Queues checked against the per-interval quota, left out after a lost
       completion
     - 307, 5
     - 162, 2
   * - Cycles simulated
     - 30,170,451
     - 28,142,462

Cover points
============

Cover points are SystemVerilog ``cover property`` statements (``c_`` names)
and covergroup bins (``cg_`` names) in ``rsy_cover``. A covergroup row covers
every bin below it. They observe the ports, the nets named in the
specification's section "Internal interfaces", and the counter event nets
``lkp_count_stall_lane`` and ``lkp_count_stall_credit``, which pulse in the
cycles that the ``STALL_LANE`` and ``STALL_CREDIT`` registers count. Some
points need state that no net shows, and ``rsy_cover`` keeps shadow counts for
them:

* the issue credits, 64 after reset, less one per ``lkp_term_valid`` item,
  plus ``cand_credit_return``,
* the items held in the candidate unit, one more per item that leaves the peak
  units and one less per returned credit,
* the read tags in use (``pref_tag_valid`` less ``rtn_tag_free_valid``), and
  the bursts of each job slot (``pref_tag_job`` less ``rtn_land_job``),
* the kind of every write burst, which is a completion record when its first
  beat has every strobe high and the done bit (word 0 bit 31) set.

The shadow counts carry assertions (``a_credit_range``,
``a_cand_items_range``, ``a_tags_range``, ``a_slot_bursts_range``) so that a
count that leaves its range fails the test instead of producing a false hit.

A point is hit in a build when some run of that build hits it. It must be hit
in every build named in the Builds column.

.. list-table::
   :header-rows: 1
   :widths: 26 44 10 20

   * - Cover point
     - Event
     - Builds
     - Test
   * - ``cg_dispatch.cp_window``
     - A job with bins is dispatched with W equal to 1 to 8, one bin per value
     - large small
     - ``random_spectra``, ``plateau_edges``
   * - ``cg_dispatch.cp_queue``
     - A job of queue q is dispatched, one bin per queue of the build
     - large small
     - ``fairness_weights``
   * - ``cg_peak.cp_level1``
     - A bin is a candidate on level 1 (N = 2)
     - large small
     - ``all_levels``
   * - ``cg_peak.cp_level2``
     - A bin is a candidate on level 2
     - large small
     - ``all_levels``
   * - ``cg_peak.cp_level3``
     - A bin is a candidate on level 3
     - large small
     - ``all_levels``
   * - ``cg_peak.cp_level4``
     - A bin is a candidate on level 4
     - large small
     - ``all_levels``
   * - ``cg_peak.cp_level5``
     - A bin is a candidate on level 5, which only the large build has
     - large
     - ``all_levels``
   * - ``c_all_levels_hit``
     - A bin is a candidate on every level
     - large small
     - ``all_levels``
   * - ``c_plateau_hit``
     - A candidate is followed by the next bin of the same job with an equal
       sum on the candidate's level, with W of 3 or more so that the next bin
       is inside the window
     - large small
     - ``plateau_edges``
   * - ``c_hit_bin_zero``
     - A candidate at bin 0
     - large small
     - ``plateau_edges``
   * - ``c_hit_last_bin``
     - A candidate at bin ``nbins`` - 1
     - large small
     - ``end_clamp``
   * - ``c_hit_below_n``
     - A candidate on level L at a bin below N = 2^L
     - large small
     - ``low_bins``
   * - ``c_nbins_one_beat``
     - A job of B bins (one beat) is dispatched
     - large small
     - ``smallest``
   * - ``c_window_change_b2b``
     - The first bin of a job leaves the peak units after the last bin of the
       previous job, the job was dispatched before that last bin left, and
       the two jobs have different W
     - large small
     - ``random_spectra``, ``back_to_back_w``
   * - ``c_stall_lane_boundary``
     - Issue waits for a lane after a job's last item was issued, with the
       next job in the other slot
     - large small
     - ``back_to_back_w``
   * - ``c_stall_credit_boundary``
     - As above, but issue waits for candidate credit
     - large small
     - ``back_to_back_w``
   * - ``c_credit_zero``
     - The issue credits reach 0
     - large small
     - ``all_sums``
   * - ``c_cand_near_full``
     - At least 56 of the 64 credits are held by items in the candidate unit
       (quota filter and candidate FIFO)
     - large small
     - ``all_sums``
   * - ``c_charge_nonzero``
     - ``lkp_charge_valid`` reports a job charged one cycle or more
     - large small
     - ``back_to_back_w``
   * - ``c_quota_spectrum_drop``
     - A completion record counts a per-spectrum drop
     - large small
     - ``quota_then_ordinary``
   * - ``c_quota_last_item``
     - The candidates of a job that is not killed reach its
       ``QUOTA_SPECTRUM`` on its last bin, counted at the peak units
     - large small
     - ``quota_last_item``
   * - ``c_quota_interval_drop``
     - A completion record counts a per-interval drop
     - large small
     - ``quota_interval``
   * - ``cg_completion.cp_status``
     - A completion record with status OK, INVALID, READ_ERROR, WRITE_ERROR or
       ABORTED, one bin each
     - large small
     - ``all_sums``, ``invalid_behind_long``, ``read_error_cutoff``,
       ``write_error``, ``abort_phases``
   * - ``c_abort_desc_read``
     - A write of 1 to ``QCTRL.ABORT`` completes while a descriptor read of
       that queue is outstanding (AR seen, RLAST not yet)
     - large small
     - ``abort_phases``
   * - ``c_abort_bursts``
     - ``sched_slot_abort`` rises on a slot that has spectrum bursts
       outstanding
     - large small
     - ``abort_phases``
   * - ``cg_read_error``
     - An R beat with SLVERR or DECERR, crossed with its stream (spectrum or
       descriptor)
     - large small
     - ``slverr_one_stream``, ``read_error_cutoff`` with and without
       ``+DECERR``, ``desc_decerr`` with and without ``+SLVERR``
   * - ``c_b_error_cand``
     - An error B response to a candidate record burst
     - large small
     - ``write_error``
   * - ``c_b_error_completion``
     - An error B response to a completion record write
     - large small
     - ``completion_write_error``
   * - ``c_tags_exhausted``
     - All 64 read tags are in use
     - large small
     - ``throughput``
   * - ``c_read_out_of_order``
     - A spectrum burst ends (RLAST) while an older spectrum burst is still
       outstanding
     - large small
     - ``random_spectra``
   * - ``c_r_stall_mid_burst``
     - No R beat in the cycle after a beat that was not the last of its burst
     - large small
     - ``random_spectra``
   * - ``c_write_split_4k``
     - A candidate burst of a queue starts on a 4 KB boundary exactly where its
       previous candidate burst ended
     - large small
     - ``all_sums``
   * - ``c_write_ring_wrap``
     - A candidate burst of a queue starts below the end of its previous
       candidate burst, which is where the ring wraps to its start
     - large small
     - ``all_sums``
   * - ``c_write_partial_strobe``
     - A candidate beat with some strobes low
     - large small
     - ``random_spectra``
   * - ``c_pslverr_unmapped``
     - An APB access to an address in no register table ends with PSLVERR
     - large small
     - ``registers``
   * - ``c_pslverr_ring_busy``
     - A write to a ring base register, or an in-range write to a ring size
       register, ends with PSLVERR
     - large small
     - ``ring_regs_busy``, ``registers``
   * - ``c_reset_in_traffic``
     - ``rst_n`` falls while a spectrum burst is outstanding or a job slot
       holds a job
     - large small
     - ``reset_mid_traffic``
   * - ``c_both_slots_busy``
     - Both job slots hold a job
     - large small
     - ``random_spectra``

A queue found empty with a negative deficit has no cover point. The deficit is
kept inside ``rsy_sched`` and no net shows it, and the visits at which a queue
is found empty cannot be told from the dispatch nets either. The nearest
observable event is a nonzero charge (``c_charge_nonzero``), and the behaviour
itself is checked by ``isolation_sparse`` through the bin rates.

Some points are approximations of the event named in the requirements, and
can be hit or missed for another reason:

* ``c_cand_near_full`` counts the quota filter and the candidate FIFO
  together, because the FIFO level alone is not visible on any net.
* ``c_quota_last_item`` counts candidates at the peak units, so in a job that
  also loses records to the per-interval quota it can fire although the
  per-spectrum quota was not reached.
* ``c_write_ring_wrap`` also fires when software moves a candidate ring to a
  lower address between two jobs, and ``c_write_split_4k`` also fires when a
  job's records end on a 4 KB boundary and the next job continues there.
* ``c_window_change_b2b`` takes two jobs as back to back when the second was
  dispatched before the first one's last bin left the peak units. The idle
  cycles between them are not limited, because the specification gives no
  figure for that gap.

Reading the results
===================

``make coverage`` runs ``coverage-top`` for Rousay-HSU and then
``coverage-dd`` for the dedispersion engine, which its own test plan
describes, and ends with the figure line of each. ``coverage-top`` compiles
both builds in Verilator with line, branch and user coverage, runs every line
of the three test lists but the long runs of ``throughput``,
``throughput_b2b``, ``isolation`` and ``isolation_review`` (``COVERAGE_SKIP``,
which ``make test`` runs as usual), merges the data and prints three parts:

* the result of every run, as in ``make test``,
* lines and branches of every file under ``rtl/`` but ``rtl/dd/`` (the SRAM
  macro models in ``rtl/macros/`` are excluded because they are behavioural
  stand-ins for the PDK macros), and the totals against the target of 90% of
  lines and of branches,
* every cover point with its hit count in each build, ``-`` where the build
  does not have it, and the tests that hit it, or ``ZERO`` and the build where
  a listed build has no hit.

The target fails when a run fails other than as its known-failures entry
expects, when lines or branches are under 90%, when a cover point of the table
above is missing from the data or has no hit in a listed build, or when
``rsy_cover`` has a point that the table does not list. A data file that is
named but missing, a line of a data file that cannot be parsed or a run folder
that names no build also fails it. A run that ends before it writes its data
adds no hits. The coverage data of each run stays in
``build/coverage/<test>_<build>_<seed>/coverage.dat``.

Results
=======

The figures below are from ``make coverage`` as ``.ci/run`` runs it on a fresh
clone of commit 85d7f97, 103 runs. A run of commit 0d25b8f with the four long
tests included, 112 runs, gave the same figures. Each of the six known
failures runs to its end and adds its data like any other run.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - Lines under ``rtl/``
     - 90%
     - 99.5% (1885 of 1894)
   * - Branches under ``rtl/``
     - 90%
     - 99.2% (856 of 863)
   * - Cover points hit in every listed build
     - 63 of 63
     - 63 of 63

Netlist checks
==============

The netlists of both builds are checked against the RTL by three targets that
run outside CI. Each takes the build as ``BUILD=large`` or ``BUILD=small`` and
the netlist as ``NETLIST``, which defaults to the synthesized netlist of that
build (``build/synth/rsy_top.v`` or ``build/synth-small/rsy_top.v``) and can be
set to a routed netlist. In simulation the netlist runs with the ASAP7 cell
models without their timing, every register starts unknown, and the RAM macros
use the behavioural models of ``rtl/macros/``.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Target
     - Runs
     - Passes when
   * - ``make equiv``
     - The equivalence checker on the netlist and a reference elaborated from
       the build's file list, with the stage files that synthesis writes as
       hints
     - The checker proves the two equal. A difference, an undecided proof, a
       time-out (``EQ_BUDGET``, 3600 s) or a missing input fails
   * - ``make gate-test``
     - ``all_sums`` and ``random_spectra`` (``GATE_TESTS``) in ``rsy_tb``
       with the netlist in place of the RTL
     - Every test ends with its pass line and a zero exit, so every record,
       completion record and counter matched the reference model
   * - ``make gate-reset``
     - ``rsy_reset_tb`` (``dv/gate/``): ``rst_n`` low from time 0 for 6
       cycles with both buses idle and no queue enabled, then 2 cycles of
       synchronized reset and 400 cycles after it
     - No AXI VALID or READY output, ``apb_pready``, ``apb_pslverr`` or
       ``irq`` is unknown half a cycle after any clock edge of the run

The bound checkers and ``rsy_cover`` read RTL internals, so the netlist file
lists (``dv/gate/``) leave them out. They also define ``RSY_NETLIST``, which
drops the parts of ``rsy_tb`` that read nets inside ``u_dut``: the job timing,
``back_to_back_w``, ``random_init``, and the queue, random and mutant tests.
The assertions of ``rsy_tb`` on the ports stay.

The equivalence reference is elaborated from the tree the target runs in, so a
routed netlist is checked in a tree at the RTL revision that was laid out,
with that revision's synthesis stage files. Pulses on the clock and reset nets
are outside this check (see ``tools/README.rst``).
On 2 threads each equivalence run took between 1 and 5 minutes, depending on
the load of the machine. Both the equivalence check and ``gate-test`` fail on
a copy of the small synthesized netlist in which 20 XOR cells were
deliberately changed to XNOR. The results below are those of the netlists of
commit c1a3ddb, synthesized and laid out from one exported copy.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Command
     - Netlist
     - Result
   * - ``make equiv BUILD=large``
     - Synthesized
     - Equivalent
   * - ``make equiv BUILD=small``
     - Synthesized
     - Equivalent
   * - ``make equiv BUILD=large NETLIST=...``
     - Routed
     - Equivalent
   * - ``make equiv BUILD=small NETLIST=...``
     - Routed
     - Equivalent
   * - ``make gate-test BUILD=large``
     - Synthesized and routed
     - Pass: ``all_sums`` 20480 records, ``random_spectra`` 1007 records
   * - ``make gate-test BUILD=small``
     - Synthesized and routed
     - Pass: ``all_sums`` 8192 records, ``random_spectra`` 371 records
   * - ``make gate-reset BUILD=large``
     - Synthesized and routed
     - Pass: 408 cycles, every control output known
   * - ``make gate-reset BUILD=small``
     - Synthesized and routed
     - Pass: 408 cycles, every control output known

Open items
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status
   * - ``c_stall_credit_boundary`` margin
     - ``back_to_back_w`` hits it in only a few cycles of each run, so the
       margin is small. The test fails when it is not hit, so a change in
       write timing that removes it shows up as a test failure.
   * - A queue found empty with a negative deficit
     - No cover point, because no net shows the deficit (see Cover points).
