=============
Design review
=============

The architecture was reviewed against the requirements before the RTL was
written, and the same reading was repeated on the specification later. Each row
gives a case that failed on the plan, its severity, the fix that the
specification carries, and the test or run that covers it. Test names are
entries of ``dv/tests/tests.list`` run by ``make test``. The Status column
gives the result of the last ``make test`` run on both builds, and the
known-issues list of the README names every row whose test fails.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 18 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - A strong pulsar makes every level of one bin a candidate in the same
       cycle, or a job runs with zero thresholds and W = 1. Five records per
       cycle reach a FIFO that is written once per cycle with no backpressure
       after issue, and four are lost.
     - high
     - The candidate FIFO holds one entry per bin with a level mask and every
       accepted sum, is written once per cycle and drains up to one beat of
       records per cycle.
     - ``all_levels``, ``all_sums``
     - passes
   * - R2
     - Quota 100 with zero thresholds. Once the quota runs out every candidate
       is dropped, but credit was returned only on FIFO reads, so credit falls
       by five per bin and issue stops for good, hanging every queue.
     - high
     - One credit per issued item, returned at the quota filter when the item
       leaves without a FIFO entry.
     - ``quota_then_ordinary`` (cycle watchdog)
     - passes
   * - R3
     - Job A with W = 8 followed at once by job B with W = 1, or an issue stall
       one cycle after B's first bin while A is being flushed. Decisions of A
       and B fall in one cycle out of order, or B's window is split by an
       inserted empty entry.
     - high
     - Every bin is decided at the same depth for every W, W masks neighbours
       only, and empty entries enter only after a job's last item.
     - ``back_to_back_w``
     - passes
   * - R4
     - W = 8 read as eight bins on each side, so a model written from "a
       window of up to 8 bins" disagrees with the RTL.
     - medium
     - W is the total width, 1 to 8, spanning k - floor(W/2) to
       k - floor(W/2) + W - 1.
     - ``plateau_edges``, ``random_spectra``
     - passes
   * - R5
     - Quanta J and J/2 on J-bin spectra gave 60/40 instead of 67/33, because
       a queue gained quantum only on visits where it could not pay.
     - high
     - A ready queue gains its quantum on every visit, and quanta are no
       larger than the smallest spectrum.
     - ``fairness_weights``, ``fairness_mixed``
     - passes
   * - R6
     - A queue whose candidate ring cannot reserve its quota keeps gaining
       quantum, then takes every dispatch when its host catches up, and its
       deficit wraps.
     - medium
     - Only a ready queue gains. Other blocked states freeze the deficit, and
       the deficit saturates.
     - ``ring_blocked_release``
     - passes
   * - R7
     - A descriptor fails validation while an earlier job of its queue runs.
       Its completion was written at once, the head passed the running job's
       slot, the host refilled it, and the running job's completion then
       overwrote the new descriptor.
     - high
     - Invalid descriptors are dispatched in turn as zero-bin jobs, and a
       queue's completions are written in dispatch order.
     - ``invalid_behind_long``
     - passes
   * - R8
     - Abort while the head descriptor read is outstanding, then re-enable.
       The stale read returns first on the same ARID and is dispatched into
       the new ring. An abort in the dispatch cycle let the job complete
       normally.
     - medium
     - The stale read is dropped on return and abort done waits for it. Abort
       wins over a same-cycle dispatch.
     - ``abort_phases``
     - passes
   * - R9
     - A candidate write returns SLVERR. The completion waited for an OKAY
       last B, so it was never written and every queue stopped.
     - medium
     - The completion follows the job's last B whatever its response, with
       status WRITE_ERROR.
     - ``write_error``
     - passes
   * - R10
     - A queue at zero thresholds with a large quota holds issue back while
       its records drain, and DRR charged only bins, so the other queues lost
       engine time without limit.
     - medium
     - Cycles in which issue waits for candidate credit are charged to the
       job's queue when it ends.
     - ``isolation``
     - passes
   * - R11
     - A queue's candidate ring base or size is rewritten while its jobs are in
       flight, which splits or misplaces records.
     - low
     - Ring base and size are writable only while the queue is disabled and
       idle, with PSLVERR otherwise.
     - ``ring_regs_busy``
     - passes

Second review
=============

These cases were found later by reading the plan and the requirements, and S6
in a directed simulation.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 18 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - S1
     - A drained queue still holds a fetched descriptor. Software disables it,
       moves its descriptor ring and enables it again, and the old descriptor
       is dispatched into the new ring, where its completion is taken for a
       new job. A read outstanding at the move has the same result.
     - high
     - An accepted descriptor-ring register write discards the held copy and
       resets the pointers, and idle requires that no descriptor read is
       outstanding.
     - ``ring_move_after_drain``
     - passes
   * - S2
     - A flooding queue that posts each job after the previous completion is
       found empty at the next visit, and clearing its deficit also cancels
       the debt charged for its flood. The other queue loses 14% of its share.
     - medium
     - An empty queue's deficit is cleared only when it is positive.
     - ``isolation_review`` (the case as found), ``isolation_sparse`` (equal
       quanta)
     - ``isolation_review`` passes. ``isolation_sparse`` fails and is a known
       issue, because a flooding queue below its quantum share is entitled to
       the engine time it takes.
   * - S3
     - The quota is raised above the candidate ring size after the head
       descriptor passed validation. The queue can never reserve it, no
       INVALID completion is written, and the queue stops silently.
     - medium
     - The quota is checked against the ring at every scheduler visit, and an
       invalid descriptor is ready without reserving candidate space.
     - ``quota_raised``
     - passes
   * - S4
     - A read error ends a job in the middle of a rising run of sums. The
       cut-off bin and its neighbours are decided against absent bins, and a
       false candidate is written.
     - medium
     - No record of a job is accepted from the moment its read error is
       marked, as for abort.
     - ``read_error_cutoff``
     - passes
   * - S5
     - The fate of undispatched descriptors after an abort was undefined, so
       the host, the model and the RTL could each skip or rerun a different
       descriptor.
     - medium
     - Abort drops only the on-chip copy, and fetching resumes after enable at
       the oldest undispatched descriptor.
     - ``abort_resume``
     - passes
   * - S6
     - An APB access whose setup phase fell in reset completed in the cycle
       after the release on word 0, so a CONFIG or QSTATUS read returned ID
       with OKAY, an unmapped read got no PSLVERR and an INTERVAL write got
       PSLVERR. The engine's bank handles the same case (C1).
     - medium
     - An access open at the release is decoded from the held APB inputs
       and completes in R+2, as in the engine's bank.
     - ``apb_reset_hold``, with the checker assertion
       ``a_held_access_at_release`` on every test
     - passes

Tree dedispersion engine
========================

The engine's architecture was reviewed in the same way before its RTL was
written, working the math through C = 4 and 8, k = 1 to 3 and s = 0 to 2, where
it held. Test names in this table are entries of ``dv/dd/tests/tests.list``,
run by ``make test`` in both builds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 18 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - D1
     - Input pitch 4,160 B (8-bit rows of 4,111 samples). Row 1 starts at
       base + 0x1040, and a 512-byte burst on that row's beat grid covers
       0x1E40 to 0x203F, crossing 4 KB. An output pitch of 8,000 B does the
       same on writes.
     - high
     - Every read and write burst lies inside one 512-byte aligned block, and
       a row's first and last bursts are cut at the block boundaries.
     - ``pitches``, with the checker assertions ``a_ar_block`` and
       ``a_aw_block`` on every test and a memory model that answers a 4 KB
       crossing with DECERR
     - passes
   * - D2
     - k = 4, C = 32, T_out = 32. Each row stream is 47 positions, and the
       writer took 32 per row per super-group, so output row 16 got 15 junk
       sums before t = 0, later super-groups shifted further, and junk sums
       saturated and were counted.
     - medium
     - A super-group's stream ends with one empty position so that the next
       starts on lane 0, and positions T_out and later are marked invalid,
       neither written nor counted.
     - ``super_groups`` (every k at the smallest T_out), ``saturation``
       (full-scale data at shift 0, count against the model)
     - passes
   * - D3
     - Output buffer on single-port macros in four row banks. W reads one beat
       per cycle while the assemblers write, and with writes winning W lost
       32 of every 160 cycles, capping throughput at 0.80 of peak.
     - medium
     - One beat write and one beat read per cycle, banks interleaved by row,
       W sent in row order and winning its bank, assemblers double-buffered.
     - ``throughput_wide``, ``throughput_wide_stall``,
       ``throughput_narrow_stall``, with the output writer's checker
       assertion ``a_w_busy`` (W is offered within two cycles of a burst's
       AW) on every test
     - passes
   * - D4
     - A table job behind a running job read its table only at its start, so
       its first row read came 200 to 450 cycles after the previous
       completion against the 32-cycle target. Below a T_out of about 635 the
       per-super-group table reads also starved the generators.
     - medium
     - The first 512-byte table burst is read once the descriptor is
       validated, the table is read in 512-byte bursts into a buffer ahead of
       the walker, and a table may not lie in an earlier job's output.
     - ``start_gap_table``, ``throughput_table``
     - passes
   * - D5
     - s = 0, k = 4, T_out = 4,096, L = 4,200, o(0) = 104. Row 0 needs samples
       up to 4,199, but the fetch reads to 4,214 and ended the job with RANGE
       while a model written from the math produced every output.
     - low
     - RANGE is defined on the fetch window (start + T_out + 2^k - 1 > L) in
       the specification and both models.
     - ``range_edges`` (offsets that just fit and that pass by one sample at
       i = 0 and at i = 2^k - 1), ``tables``
     - passes

The engine's control logic was later read against its specification, working
operations that meet on one state in one cycle through the job control,
register bank, row fetch, read return and output writer. Each case below was
reproduced in simulation before it was fixed. Cases C1, C3, C5 and C6 also
settled points that the specification had left open, and the sentences added
for them are in its Registers and Controls sections. Unit-bench tests are named
as ``unit:test``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 18 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - C1
     - An APB access whose setup phase fell in reset completed after the
       release on address 0, so a STATUS read returned ID and a CTRL write got
       PSLVERR.
     - medium
     - An access open across the release is decoded from the held APB inputs
       with two wait states.
     - ``apb_in_reset``, ``reset_registers``, ``regs:reset_access``
     - passes
   * - C2
     - ENABLE cleared while a table descriptor's read was open. In the cycle
       before its first table read was requested, STATUS read IDLE and a
       ``DESC_SIZE`` write was accepted.
     - medium
     - A held table descriptor keeps BUSY until its first table burst has
       returned.
     - ``table_busy``, ``status_busy``, ``fetch:held_busy``
     - passes
   * - C3
     - A descriptor request waiting behind a stalled row AR was still offered
       22 cycles after an ABORT or an ENABLE clear.
     - medium
     - A descriptor request not yet offered is withdrawn on ENABLE clear,
       ABORT and a halt, and none is first offered later than two cycles
       after the write's PREADY or the halting B.
     - ``desc_withdraw``, ``random_faults``, ``job:withdraw``,
       ``job:withdraw_halt``, ``fetch:desc_wait``
     - passes
   * - C4
     - A job stopped by an error or an abort counted saturations of samples it
       never wrote (6,528 against 4,096 written).
     - low
     - Saturations are counted as the W beats that carry them are accepted.
     - ``stopped_saturation``, ``random_faults``, ``out:stop_saturation``
     - passes
   * - C5
     - A descriptor SLVERR whose last beat came in the cycle before an ABORT
       write's PREADY was dropped without a halt.
     - medium
     - A descriptor read whose last beat comes before the PREADY cycle has
       returned, and its error halts the ring.
     - ``desc_error_abort``, ``random_faults``, ``job:abort_halt``
     - passes
   * - C6
     - ENABLE written during an abort left ABORT_DONE set with ENABLE set, and
       a later ENABLE write did not clear it.
     - low
     - ENABLE written during an abort takes effect when the abort completes,
       and the next CTRL write that sets ENABLE clears ABORT_DONE.
     - ``abort_enable``, ``abort_twice``, ``job:abort_enable``
     - passes
   * - C7
     - BUSY counted the cycle after each completion record's B.
     - low
     - BUSY counts from a job's start through the cycle of its record's B.
     - ``busy_span``, ``regs:busy_span``
     - passes
   * - C8
     - A job stopped early (INVALID, RANGE on its first super-group, an early
       read error or an abort) whose completion B let the next job start in
       the cycle of its last output set-up row, or the cycle after. That row
       set ``cfg_run`` for the new job before its own set-up had written any
       row address, so the output writer took network pairs into stale buffer
       positions. The unit bench saw wrong data, writes outside the job's
       rows and hangs. The top-level ``start_race`` passed its own checks on
       the old ordering, and only ``a_run_after_setup`` reported it there.
     - high
     - ``job_start`` clears the scheduler's set-up state and wins over the
       last set-up row, so ``cfg_run`` rises only after the running job's own
       rows.
     - ``out:start_race``, ``start_race``, and ``a_run_after_setup`` of the
       scheduler's checker, which reports the old ordering planted in a copy
       by ``make test-dd-out-fault``
     - passes
   * - C9
     - An error response on a table burst stopped its job a cycle later than
       one on a row burst (``job_stop`` four cycles after the beat instead
       of three), so an output AW could still be first offered three cycles
       after the beat.
     - low
     - ``job_stop`` rises in the cycle of ``fetch_table_error``, so every
       error R beat gives the stop cycle E+3 of Stopping a job.
     - ``job:basic``, ``job:withdraw`` and ``job:tail_back``, which check
       ``job_stop`` in every cycle and fail on the old unit, and
       ``a_table_stop`` of the job checker. The stop watch of the top-level
       tests checks the figures at the ports, but ``stop_quiet`` also passes
       on the old unit, because no AW came in that cycle
     - passes
   * - C10
     - ``DESC_TAIL`` written behind the fetch pointer made the engine read
       the slots after it through the whole 16-bit index space, because
       fetching compared the pointer with the tail for inequality. A tail
       written back past a descriptor read in flight, being validated or
       held still ran that descriptor.
     - high
     - A slot is fetched only while the tail posts it (tail minus index from
       1 to ``2^DESC_SIZE``), and a read, validation or held descriptor whose
       slot the tail no longer posts is withdrawn, with its read dropped and
       its table reads discarded, as Withdrawing descriptors gives.
     - ``tail_back``, ``job:tail_back``, which also rewrites each withdrawn
       slot so that a stale read would run the wrong job, and
       ``a_request_posted``, ``a_start_posted`` and ``a_stale_no_request``
       of the job checker. Both tests fail on the old unit
     - passes
   * - C11
     - The specification gave a stopped job's completion record only as
       following the last B and the last read. The output writer drains the
       rows still waiting for their AW at one group per cycle after a stop,
       so the record can come up to 32 (large) or 64 (small) cycles after
       the rule's cycle. Found by reading. The seeded regression later showed
       records one cycle after the rule's cycle for jobs stopped with no
       output AW held at the ports.
     - low
     - Specification only. Stopping a job gives the record's cycle and this
       bound, keeps the drain, and says that the ports show the exact cycle
       only for a job that offered every output burst before the stop.
     - ``stop_drain``, which holds AWREADY or the B responses so that rows
       wait at the stop, and the stop watch of every top-level test, which
       checks the exact cycle where the ports show it and the bound
       elsewhere. The largest delay seen is one cycle, so the bound is
       checked but never approached
     - passes
   * - C12
     - The specification did not say which cycle a register read samples,
       and counted a table job's start rule without saying whether it waits
       for the first table burst.
     - low
     - Specification only, the RTL unchanged. A read returns the first
       access cycle's state with the delays of Register reads, and the
       start rule counts from the previous record's B to the first row AR,
       the first table burst being read at validation.
     - ``reg_sample``, ``start_gap``, ``start_gap_table``
     - passes
   * - C13
     - One pass at the Performance shape with ``OUT_PITCH`` 8,320 bytes (128
       mod 512). Rows four apart have the same block alignment, so every
       round of bursts held rows of one bank only, and W read that bank for
       32 cycles while its rows' held beats filled and stopped the network.
       The pass ran at 0.70 (large) and 0.68 (small) of 2R, and the same at
       384 mod 512. This revises the bank interleave of D3.
     - medium
     - Row r is placed in bank ``r[1:0] ^ {r[2], 0}``, and a round's rows
       are issued by bank row and then by bank instead of in row order. No
       bank map alone spreads every residue's rounds in the small build
       while rows go in row order.
     - ``throughput_pitch`` (every 64-byte residue of the pitch, 16-bit rows
       without stalls and 8-bit rows with stalls), ``out:rate_pitch``
     - passes
   * - C14
     - Job A's completion B response in cycle E, job J held, and a CTRL
       write of 0 with PREADY in E+2. ENABLE falls only after the PREADY
       cycle and the start is registered, so J started in E+3 and ran with
       ENABLE reading 0. With ABORT written instead, J started rather than
       being discarded and completed ABORTED.
     - medium
     - The register bank flags a CTRL write that clears ENABLE or sets
       ABORT in its PREADY cycle, and no job starts with the flag set.
       Controls states that no job starts after that cycle.
     - ``start_enable_clear``, with ``a_start_idle`` on every test,
       ``job:basic``, ``job:abort``, ``regs:ctrl``, ``prog_job``
     - passes
   * - C15
     - A held table descriptor discarded by ABORT or by ``DESC_TAIL``
       written back with PREADY in P, seven cycles after its descriptor's
       last beat. Its first table AR was first offered in P+2, outside
       every held or running job, and the specification gave no last
       cycle for it.
     - low
     - The held table request waits in the cycle after an abort, ring
       register or ``DESC_TAIL`` write, so no such AR is first offered after
       P+1, which the specification states.
     - ``table_discard``, with ``a_table_in_job`` and ``a_table_address``
       on every test, ``fetch:discard``, ``fetch:held_busy``
     - passes
