=========================
Rousay-HSU interface
=========================

Rousay-HSU reads whitened power spectra over one AXI4 master, forms the
nested harmonic sums of every output bin, keeps the bins that pass a per-level
threshold and a local-maximum window, and writes candidate records and a
completion record per spectrum back over the same port. Software drives it
through an APB4 register bank and a descriptor ring per queue. This document
specifies everything seen at the ports, and it is the reference for the
testbench and its models.

Builds
======

Both builds come from one RTL tree. The build is selected by a define in its
file list (``RSY_LARGE`` in ``rtl/rsy_large.f``, ``RSY_SMALL`` in
``rtl/rsy_small.f``), which selects one localparam include file.

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
   * - Harmonics H
     - 32
     - 16
   * - Levels (N = 2, 4, .. H)
     - 5
     - 4
   * - Fraction bits F = log2 H
     - 5
     - 4
   * - Queues Q
     - 8
     - 4
   * - Maximum bins per spectrum
     - 2^23
     - 2^21
   * - AXI data width, bins per beat B
     - 512, 32
     - 256, 16
   * - Sum width
     - 21
     - 20
   * - Candidate records per beat
     - 4
     - 2

Ports
=====

There is one clock. APB runs on it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
       inside the block
   * - ``axi_ar*``
     - out
     - id 7, addr 40, len 8, size 3, burst 2
     - Read address channel (``axi_arvalid`` out, ``axi_arready`` in)
   * - ``axi_r*``
     - in
     - id 7, data 512/256, resp 2, last 1
     - Read data channel (``axi_rready`` out)
   * - ``axi_aw*``
     - out
     - id 7, addr 40, len 8, size 3, burst 2
     - Write address channel (``axi_awready`` in)
   * - ``axi_w*``
     - out
     - data 512/256, strb 64/32, last 1
     - Write data channel (``axi_wready`` in)
   * - ``axi_b*``
     - in
     - id 7, resp 2
     - Write response channel (``axi_bready`` out)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - Write data. ``apb_pstrb`` and ``apb_pprot`` are ignored and every
       write writes the whole register
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - Read data, ready, error
   * - ``irq``
     - out
     - Q
     - Level interrupt per queue

Reset
=====

The block has one reset domain. While the synchronized reset is asserted, and
for as long as ``rst_n`` is low, no port accepts or offers a transfer:
``axi_arvalid``, ``axi_awvalid``, ``axi_wvalid``, ``axi_rready`` and
``axi_bready`` are low, and ``apb_pready`` is low so that an APB access waits.
Reset clears all control state and forgets every outstanding AXI transaction,
so the memory side must be reset together with the block. Registers return to
the reset values in the register tables.

The synchronized reset is released two clock edges after ``rst_n`` rises, and
cycle R is the first cycle after the release. An APB access that is still open
in cycle R, because its setup phase or part of its access phase fell in reset,
is decoded from the held APB inputs and completes as the access that the master
presented, with ``apb_pready`` high in cycle R+2. An access whose setup phase is
in cycle R also completes in cycle R+2. The block issues no AXI transfer until
software enables a queue.

AXI use
=======

Reads
-----

Every read is an INCR burst with ``axi_arsize`` equal to the full data width
(6 in the large build, 5 in the small). ARID encodes the stream.

.. list-table::
   :header-rows: 1

   * - ARID
     - Use
     - Shape
   * - 0 to 63
     - Spectrum burst, one ID per outstanding burst
     - Up to 256 bytes, starting on a 256-byte boundary of the spectrum
   * - 64 + q
     - Head descriptor of queue q
     - 64 bytes at a 64-byte aligned address

At most 64 spectrum bursts and one descriptor read per queue are outstanding.
Bursts with different IDs may return in any order, and beats of different
bursts may interleave. ``axi_rready`` rises in the cycle after the
synchronized reset is released and then stays high, so the block accepts an R
beat on every cycle outside reset.

A spectrum of ``nbins`` bins is read by H address generators. Generator h
(1 to H) needs bins 0 to ``min(floor((nbins-1)*h/H) + 1, nbins-1)`` and reads
them in bursts that start at ``spectrum + 256*j`` for j = 0, 1, .. . A burst is
four beats (large) or eight beats (small) except the last burst of a
generator, which stops at the beat that holds the generator's last needed bin.
Because ``nbins`` is a multiple of B, no read passes the spectrum's last byte
and no burst crosses a 4 KB boundary. Every generator reads its own copy of the
bins, so a bin is read by several generators. The order of bursts between
generators is free.

Writes
------

Every write is an INCR burst of full-width beats. AWID is the queue number for
candidate records and completion records alike. Candidate records of one job
are written in (bin, level) order to consecutive record slots of the queue's
candidate ring, each record exactly once. A burst holds records of one job
only, is at most 16 beats long, and never crosses a 4 KB boundary or the end of
the candidate ring. A beat that is only partly filled with records has the
other bytes' strobes low. W beats of a burst are sent only after its AW has
been accepted. The completion record is one 64-byte write (one beat
in the large build, two in the small) with all strobes high. At most 16 write
bursts are outstanding, and W beats follow AW order.

Responses
---------

SLVERR and DECERR are both treated as errors. See Errors.

Memory formats
==============

All fields are little-endian. Word n of a structure is the 32-bit word at byte
offset 4n.

Spectrum
--------

A spectrum is ``nbins`` unsigned Q8.8 powers, two bytes each, bin 0 first, at a
256-byte aligned address.

Descriptor
----------

A descriptor is 64 bytes in the queue's descriptor ring. Unlisted words are
ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - Spectrum address bits 31:0
   * - 1
     - 7:0
     - Spectrum address bits 39:32
   * - 2
     - 23:0
     - ``nbins``
   * - 3
     - 3:0
     - Window width W
   * - 4
     - 15:0, 31:16
     - Beam, DM trial
   * - 5
     - 31:0
     - Job tag, returned in the completion record
   * - 6 + L - 1
     - 23:0
     - Threshold T_N of level L (N = 2^L), L = 1 .. levels

A descriptor is valid when all of these hold, otherwise it is invalid:

* the spectrum address is a multiple of 256,
* ``nbins`` is a multiple of B, at least B, and at most the build's maximum,
* W is from 1 to 8,
* the queue's ``QUOTA_SPECTRUM`` is not larger than its candidate ring
  (``2^CAND_SIZE`` records), checked at the scheduler visit that dispatches it.

Candidate record
----------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 22:0
     - Bin k
   * - 1
     - 20:0
     - Sum S_N(k)
   * - 2
     - 15:0, 31:16
     - Beam, DM trial
   * - 3
     - 3:0, 10:8
     - Queue, level L (N = 2^L)

Other bits are zero. Record r of the queue's candidate ring is at
``CAND_BASE + 16 * (r mod 2^CAND_SIZE)``.

Completion record
-----------------

The completion record is written over the job's own descriptor slot.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 2:0, 31
     - Status, done (always 1)
   * - 1
     - 31:0
     - Job tag
   * - 2
     - 31:0
     - Candidate ring index of the job's first record, or for a job that
       wrote none the index its first record would have had. Word 2 plus
       word 3 equals word 2 of the queue's next job, unless an accepted CAND
       register write comes between the two
   * - 3
     - 31:0
     - Records written
   * - 4
     - 31:0
     - Records dropped by the per-spectrum quota
   * - 5
     - 31:0
     - Records dropped by the per-interval quota
   * - 6
     - 31:0
     - Output bins issued
   * - 7
     - 31:0
     - Cycles charged for candidate credit
   * - 8 to 15
     -
     - Zero

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - OK
     - Every bin was processed
   * - 1
     - INVALID
     - The descriptor failed validation. No spectrum was read and no record
       was written
   * - 2
     - READ_ERROR
     - A spectrum burst returned SLVERR or DECERR
   * - 3
     - WRITE_ERROR
     - A candidate write returned SLVERR or DECERR
   * - 4
     - ABORTED
     - The queue was aborted while the job was in flight

Where several apply, the status is the first of INVALID, ABORTED, READ_ERROR,
WRITE_ERROR in that order.

The math
========

Input powers P(i) are unsigned Q8.8. For level L (N = 2^L, L = 1 .. levels)
and output bin k (0 to ``nbins``-1):

.. math::

   S_N(k) = \sum_{h=1}^{N} P\left(\frac{k h}{N}\right)

The index ``k*h/N`` is exact. Its integer part is ``i = (k*h) >> L`` and its
fraction is ``f = (k*h) mod N``. The term is

.. code-block:: text

   term = round_half_even(((N - f) * P(i) + f * P(i + 1)) / N)

where ``P(i+1)`` is replaced by ``P(nbins-1)`` when ``i + 1 = nbins``. Because
``k*h/N <= k``, the integer part never passes ``nbins``-1, and the clamp only
meets terms with f = 0, whose weight on ``P(i+1)`` is zero. Rounding is to the
nearest integer with ties to even. Each term is an unsigned 16-bit integer,
and sums are exact integers of the sum width. Levels nest: ``S_N`` equals
``S_N/2`` plus the terms with odd h, and the hardware forms them that way, so
for every h the term is identical at every level in which it appears.

Thresholds and peaks
====================

A bin k is a candidate on level N when ``S_N(k) > T_N`` and it is the local
maximum of its window on that level. The window has width W (1 to 8) and spans
bins ``k - floor(W/2)`` to ``k - floor(W/2) + W - 1``. Bin k is the local
maximum when ``S_N(k) > S_N(j)`` for every window bin j < k and
``S_N(k) >= S_N(j)`` for every window bin j > k, so a plateau yields its lowest
bin. Window bins outside 0 to ``nbins``-1 are absent and do not take part.
W = 1 disables suppression.

Queues and scheduling
=====================

Each queue q has a descriptor ring of ``2^DESC_SIZE`` 64-byte entries at
``DESC_BASE``. Software writes descriptors and then writes ``DESC_TAIL``. The
engine keeps a fetch pointer and the visible head ``DESC_HEAD``. All ring
pointers are free-running 16-bit counters, the slot of pointer p is
``p mod 2^DESC_SIZE``, and the ring is empty when the pointers are equal.
Software must not let ``DESC_TAIL - DESC_HEAD`` exceed the ring size.

The scheduler holds the head descriptor of every enabled queue on chip. It
reads the descriptor at the fetch pointer (ARID 64 + q) when the ring is not
empty and no descriptor is held or being read, and advances the fetch pointer
when the read returns.

There are two job slots. A job slot is free when its previous job has written
its completion record and all of its read bursts have returned. Jobs enter the
slots alternately. On a free slot the scheduler runs deficit round-robin,
visiting queues in order, at most one visit per cycle and at most one dispatch
per visit. At a visit, queue q is:

* ready when it is enabled, not draining, not halted, holds its head
  descriptor, and either the descriptor is invalid or the candidate ring can
  reserve ``QUOTA_SPECTRUM`` records. A ready queue adds ``QUANTUM`` to its
  deficit, which saturates at ``QUANTUM + 2^23``. It is dispatched when its
  deficit is then at least the job's charge (``nbins``, or zero for an invalid
  descriptor), and the charge is subtracted.
* empty when it is enabled, holds no descriptor, has no descriptor read
  outstanding and its ring is empty. A positive deficit is cleared, and a
  negative deficit is kept.
* blocked otherwise. The deficit is unchanged.

The deficit is a signed 26-bit value. When a job ends, every cycle in which
the issue stage held back a bin of that job for lack of candidate credit is
subtracted from its queue's deficit, so a queue that floods the candidate
writer pays for the engine time it takes.

With every queue backlogged and each quantum no larger than the smallest
spectrum, each queue's share of dispatched bins equals its quantum over the sum
of quanta. Fairness is measured over 64 dispatched spectra as each queue's
fraction of the bins, which must lie within 0.02 (absolute) of
``QUANTUM_q / sum(QUANTUM)``.

The fairness target is met for weights whose deficit round-robin cycle is 64
spectra long, so that every window holds one whole cycle
(``fairness_weights``), and for equal quanta on spectra of mixed sizes
(``fairness_mixed``). It can be missed for other legal weights, as below. Each
round dispatches a queue whose quantum covers its spectrum, but a queue with a
smaller quantum only in some rounds, so a window that holds more of the rounds
without those queues gives the larger quanta more than their share. The
deviations below are the worst over every window of 64 consecutive completions
after the first 32, with every queue backlogged with 1,024-bin spectra
(``fairness_window``, which ``make test`` runs as a known failure). They depend
on the order in which the queues' deficits start, which the descriptor read
latencies at start-up set, and are those of the seeds that ``make test`` runs.

.. list-table::
   :header-rows: 1

   * - Quanta
     - Large
     - Small
   * - 1024, 512, 512, 256, 256, 256, 128, 128 (small build 1024, 512, 128,
       128)
     - 0.0260
     - 0.0223
   * - 1024, 896, 768, 640, 512, 384, 256, 128
     - 0.0243
     - -

A queue q that is ready at each of its visits needs at most
``ceil((nbins + C) / QUANTUM_q)`` visits for a dispatch, where nbins is the size
of its head job and C is the sum of the charges subtracted from its deficit
since its previous dispatch. Every other queue is visited once between two
visits of q and can be dispatched at each visit, so between two dispatches of
q no other queue is dispatched more than that number of times. The
requirements' wait bound of one spectrum from each other queue is therefore met
only for a queue whose quantum is at least its spectrum size and that is not
charged. A queue with a quantum of 256 on 1,024-bin spectra waits for four
dispatches of each other queue in both builds (``wait_small_quantum``, run
by ``make test``).

Dispatch copies the descriptor, the queue number and ``QUOTA_SPECTRUM`` into
the job slot, and every later use of the job's configuration reads the slot.
Register writes therefore take effect for jobs dispatched afterwards, except
the queue controls, ``QUOTA_INTERVAL`` and ``INTERVAL``, which act at once.

An invalid descriptor is dispatched in turn as a zero-bin job. It reads
nothing, reserves no candidate space, writes no record, and its completion
record (status INVALID) takes its place in the queue's order.

Queue controls
--------------

``QCTRL.ENABLE`` gates scheduling and descriptor fetch only. Jobs already
dispatched run to completion when the queue is disabled.

``QCTRL.DRAIN`` stops dispatch from the queue. ``QSTATUS.DRAINED`` is set while
DRAIN is set and no job of the queue is in a job slot, and the DRAINED
interrupt is raised when it becomes set.

Writing 1 to ``QCTRL.ABORT`` aborts the queue:

* the queue's held descriptor copy is discarded, and the fetch pointer is set
  back to the oldest undispatched descriptor, so fetching resumes there once
  the abort is done and ENABLE is set. Abort does not cancel posted
  descriptors.
* a job of the queue in a job slot ends with status ABORTED. From the abort on
  none of its records is accepted, and records already written stand. The
  status is taken in the cycle before the job's completion record address is
  first offered on AW, and an abort reaches it from the second cycle after the
  cycle in which its QCTRL write has PREADY high. A job whose completion
  address is first offered no more than two cycles after that PREADY cycle
  therefore completes as if it had not been aborted.
* a dispatch of the queue in the same cycle does not happen.
* a descriptor read still outstanding is marked stale and its data is dropped
  when it returns.
* ``QSTATUS.ABORT_DONE`` and the ABORT_DONE interrupt are set when no job of
  the queue is in a job slot and no descriptor read of the queue is outstanding.
  Until then the queue neither fetches nor dispatches, whatever ENABLE holds.
  An ENABLE written with ABORT, or while the abort is in progress, takes
  effect when ``ABORT_DONE`` is set, and the queue then fetches and dispatches
  again. ``QSTATUS.ABORT_DONE`` stays set until the next ``QCTRL`` write with
  ABORT or ENABLE set.
* an error response to a stale descriptor read is dropped with its data and
  does not halt the queue.

``DESC_BASE_LO``, ``DESC_BASE_HI``, ``DESC_SIZE``, ``CAND_BASE_LO``,
``CAND_BASE_HI`` and ``CAND_SIZE`` can be written only while the queue is idle,
which is when ``QCTRL.ENABLE`` is 0, no job of the queue is in a job slot and
no descriptor read of the queue is outstanding (``QSTATUS.IDLE``). A write at
another time is refused with PSLVERR and changes nothing. An accepted write to
a DESC register sets ``DESC_HEAD``, ``DESC_TAIL`` and the fetch pointer to 0,
discards the held descriptor and clears the queue's halt bits. An accepted
write to a CAND register sets ``CAND_HEAD`` and ``CAND_TAIL`` to 0.

Candidate rings and quotas
==========================

Each queue has a candidate ring of ``2^CAND_SIZE`` 16-byte records at
``CAND_BASE``. ``CAND_TAIL`` is advanced by the engine and ``CAND_HEAD`` is the
doorbell that software writes after consuming records. Both are free-running
32-bit record counters. The ring's free space is
``2^CAND_SIZE - (reserved tail - CAND_HEAD)``, where the reserved tail is
``CAND_TAIL`` plus the quotas reserved by the queue's dispatched jobs. Dispatch
reserves ``QUOTA_SPECTRUM`` records, and at completion the unused part is
returned. A job therefore never finds its ring full, and a queue whose host is
slow stalls only its own dispatch.

Candidates leave the peak units in (bin, level) order, and every candidate
passes the quota filter in that order:

1. A candidate of an aborted or failed job is dropped and not counted.
2. Otherwise, when the job has accepted ``QUOTA_SPECTRUM`` records, it is
   dropped and counted as a per-spectrum drop.
3. Otherwise, when ``QUOTA_INTERVAL`` is not 0, ``INTERVAL`` is not 0 and the
   queue has accepted ``QUOTA_INTERVAL`` records in the current interval, it is
   dropped and counted as a per-interval drop.
4. Otherwise it is accepted and written.

Intervals are consecutive windows of ``INTERVAL`` cycles, counted by a
free-running counter that restarts with each write to ``INTERVAL``. Every
queue's interval count is cleared at each interval boundary and by each write
to ``INTERVAL``. A candidate that reaches the filter in the cycle of a
boundary still counts in the old interval. A write to ``QUOTA_INTERVAL``
applies to candidates that reach the filter from the second cycle after the
write.

Completion
----------

After the last B response of a job's candidate writes has returned, whatever
its response, the engine writes the completion record over the job's
descriptor slot. After that write's B response it advances ``CAND_TAIL`` past
the job's records, advances ``DESC_HEAD`` by one, sets the DONE interrupt and
frees the job slot. Completion records of all queues are written in dispatch
order, so a job's completion AW is issued after those of all jobs dispatched
before it. The updates above follow the B responses, which the memory can
return in another order between queues. ``CAND_TAIL`` and
``DESC_HEAD`` never move at other times, so software may read every record
below ``CAND_TAIL`` and every completion below ``DESC_HEAD``, and may reuse a
descriptor slot as soon as ``DESC_HEAD`` has passed it.

Candidate credit
----------------

The issue stage issues at most one bin per cycle and holds one of 64 credits
for every bin it issues. The credit returns when the bin leaves the quota
filter with no accepted record, or when the candidate writer takes the bin's
records from the candidate FIFO. The writer takes at most one beat of records
(four in the large build, two in the small) per cycle.

Between a job's first and last issued bin, every cycle in which the issue
stage issues nothing is either a lane stall, counted by ``STALL_LANE``, or a
credit stall, in which every lane is ready but no credit is left, counted by
``STALL_CREDIT``. The charge of a job (completion word 7) is the number of
credit stalls in which the bin held back is one of the job's bins. A job that
ends with status OK or WRITE_ERROR is therefore charged exactly the credit
stalls of its bins, an invalid descriptor is charged 0, and a job ended by
READ_ERROR or ABORTED is charged at most the credit stalls of its bins.

A job of ``nbins`` bins that accepts A records stalls, lane and credit stalls
together, for at least

.. code-block:: text

   ceil((A - 64 * levels) / R) - nbins

cycles between its first and its last issued bin, where R is the number of
records per beat. When its last bin is issued, at most 63 earlier bins still
hold a credit, so the writer has taken every record except those of at most
64 bins, at most R records per cycle.

Errors
======

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
     - Reported
   * - Invalid descriptor
     - Zero-bin job, no reads, completion in queue order
     - Status INVALID
   * - SLVERR or DECERR on a spectrum beat
     - The job ends at issue. Its other bursts drain and are discarded. From
       the error on none of its records is accepted, and records already
       written stand
     - Status READ_ERROR, ``READ_ERRORS`` counter
   * - SLVERR or DECERR on a descriptor read
     - The queue halts and fetches nothing more until a DESC register write
     - ``QSTATUS.HALT_DESC``, ERROR interrupt
   * - Error B on a candidate write
     - The job continues and completes after its last B
     - Status WRITE_ERROR, ``WRITE_ERRORS`` counter
   * - Error B on a completion write
     - ``DESC_HEAD`` and ``CAND_TAIL`` still advance, the job slot is freed,
       and the queue halts, neither fetching nor dispatching, until a DESC
       register write
     - ``QSTATUS.HALT_COMPLETION``, ERROR interrupt
   * - Abort
     - See Queue controls
     - Status ABORTED, ``QSTATUS.ABORT_DONE``, ABORT_DONE interrupt
   * - Quota exhausted
     - Records dropped
     - Counters and completion record

An error affects only its own job or queue. The other job slot and the other
queues carry on unchanged.

Registers
=========

Every register is 32 bits wide. An APB access has one wait state, with
``apb_pready`` high in the second cycle of its access phase. An access that is
still open in cycle R completes in cycle R+2 (see Reset). An access to an
address that is not in the tables, a write to a read-only register, a write to
a queue ring register while the queue is not idle, and a ``DESC_SIZE`` or
``CAND_SIZE`` value out of range complete with PSLVERR, read as 0 and change
nothing. Queue blocks of queues that the build does not have are unmapped.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x52535900 + build
     - Bits 7:0 are 0x4C (L) in the large build and 0x53 (S) in the small
   * - 0x004
     - CONFIG
     - RO
     - build
     - 7:0 H, 11:8 levels, 15:12 queues, 20:16 log2 of the maximum bins,
       31:24 bytes per AXI beat
   * - 0x008
     - INTERVAL
     - RW
     - 0
     - Interval length in cycles, 0 disables the per-interval quota
   * - 0x00C
     - IRQ_SUMMARY
     - RO
     - 0
     - Bit q is ``irq[q]``
   * - 0x010, 0x014
     - BUSY_LO, BUSY_HI
     - RO
     - 0
     - Cycles in which a job slot held a job
   * - 0x018, 0x01C
     - STALL_LANE_LO, _HI
     - RO
     - 0
     - Cycles in which issue waited for a lane with a job ready to issue
   * - 0x020, 0x024
     - STALL_CREDIT_LO, _HI
     - RO
     - 0
     - Cycles in which issue had every lane ready but no candidate credit
   * - 0x028, 0x02C
     - READ_BURSTS_LO, _HI
     - RO
     - 0
     - Spectrum read bursts issued
   * - 0x030, 0x034
     - READ_BEATS_LO, _HI
     - RO
     - 0
     - R beats accepted

Counters are 64 bits wide and wrap. A read of a LO half captures the HI half
of the same counter into a holding register, and a read of the HI half returns
the held value, so a LO read followed by a HI read is coherent.

Queue registers
---------------

Queue q's block starts at ``0x100 + 0x80 * q``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - QCTRL
     - RW
     - 0
     - 0 ENABLE, 1 DRAIN, 2 ABORT (write 1 to abort, reads 0)
   * - 0x04
     - QSTATUS
     - RO
     - 0x2
     - 0 BUSY (a job in a slot or a descriptor read outstanding), 1 IDLE,
       2 DRAINED, 3 ABORT_DONE, 4 HALT_DESC, 5 HALT_COMPLETION
   * - 0x08
     - DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring address bits 31:6 in bits 31:6, bits 5:0 read 0
   * - 0x0C
     - DESC_BASE_HI
     - RW
     - 0
     - Address bits 39:32 in bits 7:0
   * - 0x10
     - DESC_SIZE
     - RW
     - 1
     - log2 of the ring entries, 1 to 15
   * - 0x14
     - DESC_TAIL
     - RW
     - 0
     - 15:0 tail doorbell
   * - 0x18
     - DESC_HEAD
     - RO
     - 0
     - 15:0 visible head
   * - 0x1C
     - QUANTUM
     - RW
     - 4096
     - 23:0 DRR quantum in bins
   * - 0x20
     - CAND_BASE_LO
     - RW
     - 0
     - Candidate ring address bits 31:6 in bits 31:6
   * - 0x24
     - CAND_BASE_HI
     - RW
     - 0
     - Address bits 39:32 in bits 7:0
   * - 0x28
     - CAND_SIZE
     - RW
     - 2
     - log2 of the ring records, 2 to 24
   * - 0x2C
     - CAND_HEAD
     - RW
     - 0
     - Records consumed by software
   * - 0x30
     - CAND_TAIL
     - RO
     - 0
     - Records written and completed
   * - 0x34
     - QUOTA_SPECTRUM
     - RW
     - 0
     - 23:0 records per job
   * - 0x38
     - QUOTA_INTERVAL
     - RW
     - 0
     - 23:0 records per interval, 0 for no limit
   * - 0x3C
     - IRQ_STATUS
     - W1C
     - 0
     - 0 DONE, 1 ERROR, 2 DRAINED, 3 ABORT_DONE. DONE is set by every
       completion, whatever its status. ERROR is set when the queue halts
       (``HALT_DESC`` or ``HALT_COMPLETION`` becomes set), and a job that
       ends READ_ERROR or WRITE_ERROR sets DONE only
   * - 0x40
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x44
     - JOBS
     - RO
     - 0
     - Completion records written
   * - 0x48, 0x4C
     - BINS_LO, BINS_HI
     - RO
     - 0
     - Output bins issued, including bins of an aborted or failed job issued
       before it ended
   * - 0x50
     - RECORDS
     - RO
     - 0
     - Candidate records accepted
   * - 0x54
     - DROP_SPECTRUM
     - RO
     - 0
     - Records dropped by the per-spectrum quota
   * - 0x58
     - DROP_INTERVAL
     - RO
     - 0
     - Records dropped by the per-interval quota
   * - 0x5C
     - READ_ERRORS
     - RO
     - 0
     - Jobs ended by a read error
   * - 0x60
     - WRITE_ERRORS
     - RO
     - 0
     - Error B responses on candidate and completion writes

``irq[q]`` is high while ``IRQ_STATUS & IRQ_ENABLE`` of queue q is not zero. An
event and a write of 1 to the same IRQ_STATUS bit in the same cycle leave the
bit set. A write to ``QCTRL`` with ABORT set also writes ENABLE and DRAIN,
and ENABLE takes effect as given under Queue controls.

Performance
===========

Throughput
----------

Throughput is output bins per cycle, measured from a job's dispatch to its last
bin leaving the adder, with the memory latency uniform over 200 to 450 cycles
and 25% of R beats stalled at random. The target is at least 0.95 on a
2^20-bin spectrum, alone and across back-to-back jobs.

Isolation
---------

A flooding queue has every threshold at zero and W = 1, so every bin of its
spectra is a candidate on every level. The cut of another queue is the loss in
its output bins per cycle over a fixed window, against a run with the same
rings, quanta and quotas in which the flooding queue has ordinary thresholds.
The target is a cut below 5% for every other queue.

The flooding queue pays for the credit stalls it causes through its charge,
and this bounds the cut only while deficit round-robin gives that queue no
more engine time than its quantum share. A queue that posts each job only after
its previous completion stays below that share, so its charges cost it nothing,
and the per-interval quota must then limit its records instead. The target
holds with the settings below, measured on 1,024-bin spectra by ``make test``
(the test is named in each row).

.. list-table::
   :header-rows: 1

   * - Setting
     - Large
     - Small
     - Test
   * - Every queue backlogged, equal quanta of 1,024 bins
     - 1.59%
     - 3.17%
     - ``isolation``
   * - Two queues, the flooding queue posting each job after its previous
       completion with a quarter of the other queue's quantum
     - 0.96%
     - 2.72%
     - ``isolation_review``
   * - Two queues at equal quanta, the flooding queue posting each job after
       its previous completion, with ``QUOTA_INTERVAL`` at its quantum share of
       R records per cycle and ``INTERVAL`` of ``2 * 64 * levels / R`` cycles
       (160 in the large build, 256 in the small), so that one interval's
       quota fits in the candidate FIFO as whole flooding bins
     - 0.13%
     - -3.00%
     - ``isolation_interval``

The target is missed in these cases, which ``make test`` runs as known
failures.

.. list-table::
   :header-rows: 1

   * - Setting
     - Large
     - Small
     - Test
   * - Two queues at equal quanta, the flooding queue posting each job after
       its previous completion, no per-interval quota
     - 7.61%
     - 13.52%
     - ``isolation_sparse``
   * - As above, with ``QUOTA_INTERVAL`` at the flooding queue's share of R
       records per cycle over an ``INTERVAL`` of 1,024 cycles
     - -1.36% (met)
     - 6.46%
     - ``isolation_interval`` with ``+ISOLATION_INTERVAL=1024``

Internal interfaces
===================

This section fixes what passes between the units. Inter-unit nets are named
after the unit that drives them. Per-slot, per-queue and per-lane buses are
flat vectors with element e at ``[e*W +: W]``. Lane h (1 to H) is element h-1.
Ring r is the ring of lane r+1. Job slot s has the thresholds of level L at
element ``s*levels + L - 1`` of ``sched_slot_thresh``.

Job slots and dispatch
----------------------

``rsy_sched`` owns the two job slots. ``sched_disp_valid`` pulses for one cycle
when a job enters slot ``sched_disp_slot``, and slots are used alternately
starting with slot 0 after reset. The slot's fields (``sched_slot_*``) are
valid from that cycle until the slot is freed and stay constant meanwhile,
except ``abort``, ``fail`` and ``kill`` (``abort | fail``), which are sticky
once set. ``sched_slot_nbins`` is 0 for an invalid descriptor. Each unit
follows jobs in dispatch order with its own alternating pointer.
``rtn_fail_set[s]`` pulses when an error beat of slot s arrives and sets
``sched_slot_fail[s]`` on the next cycle.

A slot is freed when ``cand_job_done[s]`` has pulsed (completion B returned)
and ``pref_job_idle[s]`` is high (the prefetcher has finished allocating for
the job and none of its bursts is outstanding).

Rings
-----

Each lane has one ring of eight 256-byte slots (1,024 bins) in
``rsy_pref``. Ring bin b is ring word ``b >> 4`` (0 to 63), held in bank
``(b >> 4) & 1`` of its pair at address ``{ring in pair, b >> 5}``. Pair p
holds ring p (ring in pair 0) and ring H-1-p (ring in pair 1). In the large
build beat j of slot s writes both banks at address ``{r, s, j}``. In the small
build it writes bank ``j & 1`` at address ``{r, s, j >> 1}``.

Slots of a ring are allocated and released in order. ``pref_ring_alloc``,
``pref_ring_landed`` and ``pref_ring_first`` give each slot's state, and
``pref_ring_rdptr`` the oldest allocated slot. Every job with nonzero bins
allocates at least one slot in every ring, and the first slot of a job has
``first`` set. A job whose generator had not yet started when the job was
killed allocates one slot that is landed at once without a read. A lane
releases the slot at ``rdptr`` with a one-cycle pulse on ``lkp_ring_release``,
only when that slot is landed. After a job ends, normally or killed, the lane
releases slots until the slot at ``rdptr`` is allocated with ``first`` set, and
only then starts the next job.

The router writes every beat of a burst whose job is not killed, and on RLAST
pulses ``rtn_land_*`` and ``rtn_tag_free_*`` whether or not the job was killed.
A slot is landed only by that pulse (or by the no-read allocation above), so a
returning beat never lands in a slot that was handed to another job.

Lane reads use ``lkp_rd_valid``/``lkp_rd_word``. A request is granted
(``pref_rd_grant``) in the same cycle when its bank has no router write and no
other granted lane; a lane whose request is not granted keeps it and retries.
Data appears on ``pref_rd_data`` with ``pref_rd_dvalid`` one cycle after the
grant.

Datapath
--------

``lkp_term_*`` carries one item per valid cycle: the job slot, output bin k,
the interpolated term of every lane, ``last`` on the job's final item, and
``nodata`` on an item that carries no bin. A job ended early (kill) or a
zero-bin job ends with a ``nodata`` item that has ``last`` set. ``hsum_*``
carries the same item with one sum per level, all levels in the same cycle.
Each ``rsy_peak`` instance passes every item through in order, with ``hit``
set when the bin is a candidate on its level. All instances emit the same item
in the same cycle.

Credit loop
-----------

The issue stage starts with ``RSY_CFIFO_DEPTH`` credits and spends one on
every item it issues. ``cand_credit_return`` returns 0, 1 or 2 credits per
cycle: one when an item leaves the quota filter without a FIFO entry (no
accepted record and not ``last``), and one when the write engine pops a FIFO
entry. When a job's final item is issued, ``lkp_charge_*`` reports the cycles
in which issue held back that job's bins for lack of credit.

Descriptor reads
----------------

``sched_ar_*`` is a valid/ready request that ``rsy_pref`` forwards to the AR
channel ahead of any spectrum burst. ``rtn_desc_*`` carries the returned beats
with the queue number, ``last`` and ``error`` (any beat's RRESP not OKAY).
