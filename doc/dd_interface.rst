=====================================
Tree dedispersion engine interface
=====================================

The tree dedispersion engine (``rsy_dd_top``) reads a beam's filterbank from
memory over one AXI4 master, computes Taylor tree sums for every dispersion
trial in passes of up to log2 R tree steps, and writes one time series per
trial back over the same port. Software drives it through an APB4 register
bank and one descriptor ring. Each descriptor is one pass. A chain of passes
whose step counts add up to log2 C gives the full tree. This document
specifies everything seen at the ports, and the interfaces between the units,
and it is the reference for the testbench and its models.

Builds
======

Both builds come from one RTL tree. The build is selected by a define in its
file list (``RSY_LARGE`` in ``rtl/rsy_dd_large.f``, ``RSY_SMALL`` in
``rtl/rsy_dd_small.f``), which selects one localparam include file
(``rtl/include/rsy_dd_params_large.vh`` or ``_small.vh``). Names below in
capitals are the localparams of those files without their ``RSY_DD_`` prefix.

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
   * - AXI data width, bytes per beat
     - 512, 64
     - 256, 32
   * - 16-bit samples per beat S (``BEAT_S16``)
     - 32
     - 16
   * - Network rows R, steps per pass k
     - 16, 1 to 4
     - 8, 1 to 3
   * - Output samples per cycle (2R)
     - 32
     - 16
   * - Channels C = 2^c
     - 16 to 4,096 (c = 4 to 12)
     - 8 to 1,024 (c = 3 to 10)
   * - Samples per row L
     - 1 to 2^24
     - 1 to 2^22
   * - Row rings
     - 16 of 4 KB
     - 8 of 4 KB
   * - Outstanding row read bursts
     - 64
     - 32
   * - Outstanding output write bursts
     - 64
     - 32
   * - Beats per 512-byte burst
     - 8
     - 16

The clock target is 450 MHz (2222 ps) in both builds.

Ports
=====

There is one clock and one reset domain. APB runs on the clock.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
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
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Reset
=====

While the synchronized reset is asserted, and for as long as ``rst_n`` is low,
no port accepts or offers a transfer: ``axi_arvalid``, ``axi_awvalid``,
``axi_wvalid``, ``axi_rready``, ``axi_bready`` and ``irq`` are low, and
``apb_pready`` is low so that an APB access waits. Reset clears all control
state and forgets every outstanding AXI transaction, so the memory side must be
reset together with the block. Registers return to their reset values.

The synchronized reset is released two clock edges after ``rst_n`` rises. An
APB access started in the first cycle after release completes normally. The
block issues no AXI transfer until software sets ``CTRL.ENABLE``.

AXI use
=======

Every burst is INCR with ``axi_arsize`` or ``axi_awsize`` equal to the full
data width, and every burst lies inside one 512-byte aligned address block, so
no burst crosses a 4 KB boundary.

Reads
-----

.. list-table::
   :header-rows: 1

   * - Read
     - ARID
     - Length
     - Outstanding
   * - Descriptor
     - 64
     - 64 bytes (1 beat large, 2 small)
     - at most 1
   * - Offset table
     - 65
     - up to 512 bytes, cut at 512-byte blocks
     - free, returned in order because the ID is shared
   * - Row burst
     - 0 to 63 (large), 0 to 31 (small)
     - up to 512 bytes, cut at 512-byte blocks
     - at most 64 (large), 32 (small), one per ID

``axi_rready`` rises in the cycle after the synchronized reset is released and
then stays high. Bursts of different IDs may return in any order and their
beats may interleave.

The engine reads the fetch window of each input row (see The math) from the
beat that holds its first byte to the beat that holds its last byte, as a
sequence of bursts cut at every 512-byte block boundary. A beat that holds no
sample of the window is never read. The order of bursts between rows is free.

Writes
------

Every write uses AWID 0, every beat has all strobes high, and W beats follow AW
order. W beats of a burst are offered only after its AW has been offered. At
most 64 (large) or 32 (small) output bursts are outstanding. Output row r of a
job is ``2 * T_out`` bytes at ``OUT_BASE + r * OUT_PITCH``, written as
bursts cut at every 512-byte block boundary, each byte exactly once. The order
of bursts between rows is free.

The completion record is one 64-byte write over the job's descriptor slot (one
beat in the large build, two in the small). It is issued after the B response
of the job's last output burst.

Responses
---------

SLVERR and DECERR are both treated as errors (see Errors).

Memory formats
==============

All fields are little-endian. Word n of a structure is the 32-bit word at byte
offset 4n. Samples are unsigned, 8 or 16 bits, sample t of a row at byte
offset ``t`` (8-bit) or ``2t`` (16-bit) from the row's start.

Filterbank and output rows
--------------------------

Input row r (0 to C-1) starts at ``IN_BASE + r * IN_PITCH`` and holds L
samples. Output row r starts at ``OUT_BASE + r * OUT_PITCH`` and holds T_out
16-bit samples. Rows are numbered as in The math, so input row r of a first
pass is channel r, channel 0 being the highest frequency.

Descriptor
----------

A descriptor is 64 bytes in the descriptor ring. Unlisted words and bits are
ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0, 1
     - 31:0, 7:0
     - ``IN_BASE``, input filterbank address bits 31:0 and 39:32
   * - 2, 3
     - 31:0, 7:0
     - ``OUT_BASE``, output address
   * - 4, 5
     - 31:0, 7:0
     - ``TABLE_BASE``, offset table address
   * - 6
     - 31:0
     - ``IN_PITCH``, bytes from one input row to the next
   * - 7
     - 31:0
     - ``OUT_PITCH``, bytes from one output row to the next
   * - 8
     - 24:0
     - L, samples per input row
   * - 9
     - 24:0
     - T_out, output samples per row
   * - 10
     - 3:0
     - c, log2 of the channel count C
   * - 10
     - 7:4
     - s, the input level
   * - 10
     - 10:8
     - k, steps of this pass
   * - 10
     - 16:12
     - Shift, 0 to 15
   * - 10
     - 20
     - Narrow: input samples are 8 bits (otherwise 16)
   * - 10
     - 21
     - Table: add the offset table to each row's start
   * - 11
     - 31:0
     - Job tag, returned in the completion record

A descriptor is valid when all of these hold, and invalid otherwise. The rules
are numbered because the tests name them.

1. ``IN_BASE`` and ``OUT_BASE`` are multiples of 64, and so is ``TABLE_BASE``
   when Table is set.
2. ``IN_PITCH`` and ``OUT_PITCH`` are multiples of 64.
3. c is from log2 R to the build's maximum (4 to 12 large, 3 to 10 small).
4. k is from 1 to log2 R.
5. s + k is at most c.
6. The shift is at most 15.
7. Table is set only with s = 0.
8. T_out is a nonzero multiple of S.
9. L is from 1 to the build's maximum.
10. ``T_out + (2^k - 1) * 2^s`` is at most L.
11. Each input row ends inside its pitch: ``ceil(L * b / 64) * 64`` is at most
    ``IN_PITCH``, where b is 1 for narrow input and 2 otherwise.
12. Each output row ends inside its pitch: ``2 * T_out`` is at most
    ``OUT_PITCH``.

Offset table
------------

The table is C unsigned 16-bit entries at ``TABLE_BASE``, entry r for input
row r. It is read only when Table is set. The table must not lie in the output
of an earlier job still to complete, because its first burst can be read
before that job completes.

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
     - Saturated output samples
   * - 3
     - 31:0
     - Cycles A - J, where J is the job's start and A the first cycle its
       completion AW is offered
   * - 4
     - 31:0
     - Output samples written (W beats of output bursts times S)
   * - 5 to 15
     -
     - Zero

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - OK
     - Every output row was written
   * - 1
     - INVALID
     - The descriptor failed validation. Nothing was read or written
   * - 2
     - RANGE
     - A row's fetch window passed its row length
   * - 3
     - READ_ERROR
     - A row or table burst returned SLVERR or DECERR
   * - 4
     - WRITE_ERROR
     - An output write returned SLVERR or DECERR
   * - 5
     - ABORTED
     - Software aborted the job

Where several apply, the status is the first of ABORTED, INVALID, READ_ERROR,
RANGE, WRITE_ERROR in that order, so an invalid descriptor that is running when
an abort reaches it completes with status ABORTED. A job's start is the cycle
in which it becomes the running job (see Jobs), which comes after the previous
completion's B and after the last beat of its own descriptor read, and at most
40 cycles after the later of the two while ENABLE is set. A job's cycle count
is therefore at least A minus the cycle in which its first row AR is first
offered, and at most A minus the cycle of the later of the previous
completion's B and its own descriptor's last R beat. A table job can start
before its first table burst has returned, so its count also holds that wait.

The math
========

Levels and rows
---------------

A filterbank of C = 2^c channels is C rows. The tree works in levels. At level
s the channels are grouped into C/2^s subbands of 2^s adjacent channels, each
with 2^s trials, and row ``u * 2^s + j`` holds trial j of subband u. Level 0 is
the filterbank. One step merges subbands 2m and 2m+1 of level s into subband m
of level s+1:

.. code-block:: text

   Y[m, d](t) = X[2m, floor(d/2)](t) + X[2m+1, floor(d/2)](t + ceil(d/2)),
   d = 0 .. 2^(s+1) - 1

After c steps, row d is the sum of every channel along a straight sweep of d
samples across the band, the lowest channel being read d samples later than
channel 0. The integer staircase of the steps is part of the definition.

A pass
------

A job is one pass of k steps from level s to level s+k. For output row
``g * 2^k + e`` with ``g = m * 2^s + j`` (merged subband m, input trial j,
g = 0 .. C/2^k - 1) and e = 0 .. 2^k - 1:

.. code-block:: text

   Y(t) = sum over i = 0 .. 2^k - 1 of
          X[(m * 2^k + i) * 2^s + j](t + i*j + c(i, e) + o(i))

   c(i, e) = sum over l = 1 .. k of bit (l-1) of i
             times ceil(floor(e / 2^(k-l)) / 2)

for t = 0 .. T_out - 1. o(i) is the offset table entry of the input row
``(m * 2^k + i) * 2^s + j`` when Table is set (s is then 0 and j is 0), and 0
otherwise. A pass equals k single steps exactly, because every sum is an exact
integer before rounding, so passes with shift 0 and no saturation chain into
the full tree.

Fetch window and RANGE
----------------------

Input row i of group g is read over its fetch window, the
``T_out + 2^k - 1`` samples starting at sample ``i*j + o(i)``. The engine reads
the whole window even where a row needs fewer samples. Without a table, rule
10 keeps every window inside its row. With a table, a row whose window ends
past the row (``i*j + o(i) + T_out + 2^k - 1 > L``) ends the job with status
RANGE. The walker checks every row of a super-group before it hands any row of
that super-group to the generators, so no burst of the failing row's
super-group or of a later one is read.

Rounding and saturation
-----------------------

Narrow samples are widened to 16 bits with zeros. The sum of the 2^k terms is
exact (at most 20 bits). With shift n it is divided by 2^n and rounded to
nearest with ties to even:

.. code-block:: text

   q = sum >> n;  r = sum mod 2^n;  h = 2^(n-1)
   if n > 0 and (r > h or (r == h and q is odd)): q = q + 1

The result saturates to 65,535. Every output sample that saturates, and only
those of rows and times that are written (t below T_out), is counted in the
completion record and in ``SAT_SAMPLES``. A sample is counted when the W beat
that carries it is accepted, so a stopped job counts only the beats it wrote.

Super-groups
------------

The engine computes R output rows at a time. Super-group q (q = 0 ..
C/R - 1) holds the R/2^k groups ``g = q * R/2^k .. (q+1) * R/2^k - 1`` and
produces output rows ``q*R .. q*R + R - 1``. Network row p (0 .. R-1) carries
input row i = p mod 2^k of group ``q * R/2^k + floor(p / 2^k)``. Super-groups
are processed in order. The output of a super-group follows from the math
alone, so the super-group order is seen at the ports only through the order of
reads and the RANGE rule.

Jobs
====

Descriptor ring
---------------

The descriptor ring holds ``2^DESC_SIZE`` 64-byte descriptors at
``DESC_BASE``. Descriptor n is at ``DESC_BASE + 64 * (n mod 2^DESC_SIZE)``.
Software writes descriptors and advances ``DESC_TAIL`` (a free-running 16-bit
index). The engine advances ``DESC_HEAD`` past a descriptor after its
completion record has been acknowledged, so software may reuse a slot as soon
as ``DESC_HEAD`` has passed it.

Descriptor n is posted while ``(DESC_TAIL - n) mod 2^16`` is from 1 to
``2^DESC_SIZE``. The engine keeps a fetch pointer F, the index of the next
descriptor to read, which is ``DESC_HEAD`` plus one for a running job and plus
one for a held descriptor. It reads descriptor F only while F is posted. A
``DESC_TAIL`` equal to F, behind F, or more than ``2^DESC_SIZE`` ahead of F
therefore stops fetching, and the 16-bit indices never wrap into a run of old
slots. Software must keep at most ``2^DESC_SIZE`` descriptors posted beyond
``DESC_HEAD``. A tail written further ahead is taken as behind, and nothing
more is fetched until it is corrected.

Fetch and order
---------------

While ``CTRL.ENABLE`` is set, the ring is not halted and no abort is being
completed, the engine reads the descriptor at its fetch pointer whenever that
descriptor is posted and the engine holds no descriptor. It validates the
descriptor and holds it. The held descriptor becomes the running job (its
start) when there is no running job, ``CTRL.ENABLE`` is set and no read of the
previous job is outstanding. Jobs run strictly one at a time in ring order.
A job's first row read is offered only after the previous job's completion
record has received its B response, so a pass can read what the previous
pass wrote.

When the held descriptor is valid and has Table set, its first table burst is
read as soon as it has been validated, even while the previous job runs. The
remaining table bursts are read during the job, ahead of the rows that need
them.

The job's configuration is copied at its start, and no register write changes
a running job. An invalid descriptor becomes the running job in turn, reads
and writes nothing but its completion record, and completes with status
INVALID.

The start rule counts from the previous completion record's B response to the
job's first row AR. When the job's descriptor has returned its last R beat by
that B and, with Table set, its first table burst has returned its last R beat
by that B too, the job's first row AR is first offered within 32 cycles of the
B. The job's first table burst is not counted by the rule. It is read when the
descriptor is validated, with its AR first offered 9 cycles after the
descriptor's last R beat, or later while another AR waits for ``axi_arready``
or a table read of the running job waits to be offered, so a descriptor that is
held in time has its first table burst back before the B. When that burst
returns after the B, the first row AR waits for its last beat. Every
``DESC_TAIL`` write, whether or not it withdraws the held descriptor, keeps
that descriptor's first table AR from being first offered in cycle P+2, where P
is the write's PREADY cycle. When the descriptor stays posted, an AR due in P+2
is first offered in P+3.

Completion
----------

After the B response of the job's last output burst, whatever its response,
and once every read of the job has returned, the engine writes the completion
record. After that write's B response it advances ``DESC_HEAD`` by one, counts
the job, sets ``IRQ_STATUS.DONE`` and, if the status is not OK, also
``IRQ_STATUS.JOB_ERROR``. Only then can the next job start.

Controls
--------

``CTRL.ENABLE`` gates descriptor fetch and job start. A running job completes
when ENABLE is cleared. No job starts after the PREADY cycle P of a CTRL write
that clears ENABLE, as every write of ABORT does, until ENABLE is set again. A
job can still start in cycle P, and ENABLE reads 0 from cycle P+1 (see Register
reads).

A descriptor read whose AR has not been offered is withdrawn when ENABLE is
cleared, when ABORT is written and when the ring halts. No descriptor AR is
first offered later than two cycles after the PREADY cycle of that CTRL write,
or two cycles after the completion B that halts the ring. A descriptor AR
offered by then is completed, and its descriptor is validated and held as
usual (after an abort it is dropped when it returns).

Writing 1 to ``CTRL.ABORT`` aborts the engine:

* ENABLE is cleared.
* a running job stops in cycle P+3 (see Stopping a job), where P is the
  cycle in which the CTRL write has PREADY high, and completes with status
  ABORTED. A job whose completion AW is first offered in cycle P+2 or earlier
  completes with the status it had, and a job whose completion AW is first
  offered later completes with status ABORTED.
* a held descriptor is discarded and the fetch pointer is set back to it, so
  fetching resumes there when the ring is enabled again. A descriptor read
  still outstanding is dropped when it returns, with its response. A
  descriptor read is still outstanding if its last R beat comes in cycle P or
  later. One whose last beat came earlier has returned, so an error response
  on it halts the ring. No table AR of the discarded descriptor is first
  offered after cycle P+1, and every table read of it is dropped when it
  returns.
* ``STATUS.ABORT_DONE`` and ``IRQ_STATUS.ABORT_DONE`` are set once no job is
  running and no read or write is outstanding. Until then the engine neither
  fetches nor starts a job, whatever ENABLE holds.
* a CTRL write that sets ENABLE clears ``STATUS.ABORT_DONE`` if it is set in
  the cycle after the write's PREADY cycle, and writing ABORT again clears it.
  An ENABLE written earlier, while the abort is still in progress, takes
  effect when the abort completes. ``STATUS.ABORT_DONE`` is then set as
  usual, and stays set until the next such CTRL write.

Withdrawing descriptors
-----------------------

Software withdraws posted descriptors that have not started by writing
``DESC_TAIL`` back. Let P be the PREADY cycle of that write. The new tail
applies from cycle P+1, and every descriptor that it leaves unposted and that
has not started by then is withdrawn:

* a descriptor read whose AR has not been offered is not offered. No
  descriptor AR for a withdrawn slot is first offered later than P+2.
* a descriptor read whose AR has been offered completes at the port and is
  dropped when it returns, with its response, so an error response on it does
  not halt the ring. A read whose last R beat came in cycle P-1 or earlier has
  returned before the write, and an error response on it halts the ring as
  usual.
* a held descriptor is discarded, and its table reads end as they do after an
  abort (see Controls).

A job whose start is in cycle P+1 or earlier runs and completes as usual. Its
start is the cycle from which its completion record counts its cycles. A
withdrawn descriptor is neither run nor completed, so ``DESC_HEAD`` does not
pass it and no completion record is written over its slot. The fetch pointer
stays at, or is set back to, the first withdrawn descriptor, and fetching
resumes there with a new read of that slot once ``DESC_TAIL`` posts it again.

A tail written back behind a job that has started does not stop that job. It
completes, ``DESC_HEAD`` passes ``DESC_TAIL``, and the engine fetches nothing
until ``DESC_TAIL`` is written ahead of the fetch pointer again.

Errors
======

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
     - Reported
   * - Invalid descriptor
     - Completed in turn, nothing read or written
     - Status INVALID
   * - A row's fetch window passes its row length (table)
     - The job stops before that row's first read
     - Status RANGE
   * - SLVERR or DECERR on a row or table beat
     - The job stops
     - Status READ_ERROR, ``READ_ERRORS``
   * - SLVERR or DECERR on an output B
     - The job stops
     - Status WRITE_ERROR, ``WRITE_ERRORS``
   * - SLVERR or DECERR on a descriptor read
     - The ring halts. The descriptor is not held and the fetch pointer does
       not advance
     - ``STATUS.HALT_DESC``, ``IRQ_STATUS.HALT``
   * - SLVERR or DECERR on a completion B
     - ``DESC_HEAD`` still advances, and the ring halts
     - ``STATUS.HALT_COMPLETION``, ``IRQ_STATUS.HALT``
   * - Abort
     - See Controls
     - Status ABORTED, ``STATUS.ABORT_DONE``, ``IRQ_STATUS.ABORT_DONE``

A job that stops writes no further output burst and reads no further row or
table burst, as Stopping a job gives cycle by cycle. Every output beat written
holds exactly the samples that the math gives, so outputs already written
stand. Reads still outstanding return and are dropped, and a late beat never
lands in a ring slot of the next job. An error response on such a read still
counts for the job's status and ``READ_ERRORS``. The next job is unaffected.

Stopping a job
--------------

A job stops in its stop cycle X, which is counted at the ports from the event
that stops it. Where several events stop one job, the earliest X counts.

.. list-table::
   :header-rows: 1

   * - Event
     - Its cycle
     - X
   * - An R beat of a row or table burst of the running job with RRESP
       SLVERR or DECERR
     - E, with ``axi_rvalid`` and ``axi_rready`` high
     - E+3
   * - A B response of an output burst with BRESP SLVERR or DECERR
     - E, with ``axi_bvalid`` and ``axi_bready`` high
     - E+2
   * - 1 written to ``CTRL.ABORT``
     - P, the write's PREADY cycle
     - P+3

From the stop cycle on, the job offers no new transfer of its own:

* no output AW of the job is first offered in cycle X or later. An AW first
  offered earlier stays offered until it is accepted, and its burst gets all
  its W beats, so every output burst whose AW was offered is written whole.
* a row or table AR of the job can still be first offered in cycle X, because
  the AR is chosen a cycle before it is offered, and none is first offered
  later. After an error on a table burst the last is X-1, because the row
  fetch sees the error a cycle ahead of the rest of the engine. An AR offered
  earlier stays offered until it is accepted.
* the completion record's AW is first offered no earlier than the latest of
  the cycles X+1, Er+4 and Eb+2, where Er is the last R beat of the job's row
  and table reads and Eb the B response of its last output burst, and at most
  32 cycles (large build) or 64 (small) after it. It comes in that cycle
  unless output data of the job was waiting for its AW at the stop, which the
  output writer clears at one group of rows per cycle. A job that had offered
  every output burst before X does not wait for X+1, and its record follows
  Er and Eb as for a job that completes normally. Output data can wait inside
  the engine before its AW is offered, so at the ports the record's cycle is
  known exactly only for a job that offered every output burst before X and
  had none of them held by AWREADY or by the outstanding write limit in the 32
  (large) or 64 (small) cycles before X.

A held descriptor whose first table burst, read before its start, returned
an error response stops as its job starts. It reads no row burst, writes no
output burst and completes with status READ_ERROR. A RANGE stop is found
inside the engine and has no event at the ports. It is bounded by the rule of
Fetch window and RANGE, and the AW and record rules above hold for it from its
own stop cycle.

Descriptor reads, the next job's first table burst and the completion record
are not transfers of the stopped job and go on as usual.

Halts
-----

A halted ring fetches and starts nothing. A job running when the ring halts
completes. A halt is cleared by an accepted write to ``DESC_BASE_LO``,
``DESC_BASE_HI`` or ``DESC_SIZE`` (see Registers), which needs ENABLE clear
and the engine idle, so software restarts a halted ring by clearing ENABLE,
waiting for ``STATUS.IDLE``, rewriting the ring registers, posting its
descriptors again from index 0 and setting ENABLE.

Registers
=========

Every register is 32 bits wide. Every APB access has one wait state:
``apb_pready`` is high in the second cycle of the access phase. An access that
is still open when the synchronized reset is released, because its setup phase
or part of its access phase fell in reset, is decoded from the held APB inputs
and has two wait states, with ``apb_pready`` high in the third cycle after the
release. An access to an address that is not in the table, a write to a
read-only register, a write to ``DESC_BASE_LO``, ``DESC_BASE_HI`` or
``DESC_SIZE`` while the engine is not idle, and a ``DESC_SIZE`` value out of
range complete with PSLVERR, read as 0 and change nothing.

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
     - 0x52534400 + build
     - Bits 7:0 are 0x4C (L) in the large build and 0x53 (S) in the small
   * - 0x004
     - CONFIG
     - RO
     - build
     - 7:0 R, 11:8 largest c, 20:16 log2 of the largest L, 31:24 bytes per
       AXI beat
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 ENABLE, 1 ABORT (write 1 to abort, reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0x2
     - 0 BUSY, 1 IDLE, 2 ABORT_DONE, 3 HALT_DESC, 4 HALT_COMPLETION
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - 0 DONE, 1 JOB_ERROR, 2 HALT, 3 ABORT_DONE
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x018
     - DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring address bits 31:6 in bits 31:6, bits 5:0 read 0
   * - 0x01C
     - DESC_BASE_HI
     - RW
     - 0
     - Address bits 39:32 in bits 7:0
   * - 0x020
     - DESC_SIZE
     - RW
     - 1
     - log2 of the ring entries, 1 to 15
   * - 0x024
     - DESC_TAIL
     - RW
     - 0
     - 15:0 tail doorbell
   * - 0x028
     - DESC_HEAD
     - RO
     - 0
     - 15:0 head
   * - 0x040
     - JOBS
     - RO
     - 0
     - Completion records acknowledged
   * - 0x044
     - READ_ERRORS
     - RO
     - 0
     - Jobs completed with status READ_ERROR
   * - 0x048
     - WRITE_ERRORS
     - RO
     - 0
     - Jobs completed with status WRITE_ERROR
   * - 0x050, 0x054
     - OUT_SAMPLES_LO, _HI
     - RO
     - 0
     - Output samples written (W beats of output bursts times S)
   * - 0x058, 0x05C
     - SAT_SAMPLES_LO, _HI
     - RO
     - 0
     - Saturated output samples
   * - 0x060, 0x064
     - BUSY_LO, _HI
     - RO
     - 0
     - Cycles in which a job was running
   * - 0x068, 0x06C
     - WAIT_RING_LO, _HI
     - RO
     - 0
     - Cycles in which the network had room at its output but a row reader
       had no sample
   * - 0x070, 0x074
     - WAIT_OUT_LO, _HI
     - RO
     - 0
     - Cycles in which the network held an output that the output buffer did
       not take

``STATUS.BUSY`` is set while a job is running, while any read or write is
outstanding, and while a descriptor is validated, which ends within 8 cycles of
its last beat. A held descriptor with Table set keeps BUSY set from its
validation until its first table burst has returned. ``STATUS.IDLE`` is set
when ENABLE is clear and BUSY is clear. The STATUS halt bits stay set until
cleared by a ring register write.

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. When an
event and a clearing write meet in one cycle, the bit stays set. ``irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

An accepted write to ``DESC_BASE_LO``, ``DESC_BASE_HI`` or ``DESC_SIZE`` sets
``DESC_HEAD``, ``DESC_TAIL`` and the fetch pointer to 0, and clears the halt
bits. ``DESC_TAIL`` can be written at any time.

Counters of 64 bits wrap. A job is running from its start to its completion
record's B response, and ``BUSY`` counts both of those cycles and every cycle
between them.

Software sees the register map in ``sw/rsy_dd_regs.h``.

Register reads
--------------

A read returns every bit as it stands in the first cycle of its access phase,
the cycle in which ``apb_psel`` and ``apb_penable`` are high and
``apb_pready`` is low. ``apb_prdata`` carries that value in the PREADY cycle.
A change that first shows in the first access cycle or earlier is read, and a
change that first shows in the PREADY cycle or later is not. A change shows
some cycles after the event at the ports that causes it, as the table below
gives. With these delays an event at the ports in the read's setup cycle, its
first access cycle or its PREADY cycle is never in the value read. Register
writes show sooner: a write whose PREADY cycle is P shows from P+1 or P+2, so
a read whose setup cycle is P+1 or later returns the written value and every
effect of the write on other registers.

.. list-table::
   :header-rows: 1

   * - Event at the ports, in cycle E
     - Registers
     - First cycle it shows
   * - The PREADY cycle of an accepted write
     - The register written, ``DESC_TAIL`` cleared by a ring register write,
       the IRQ_STATUS bits cleared, ``STATUS.IDLE`` through ENABLE, ``irq``
     - E+1
   * - The same
     - ``DESC_HEAD`` and the STATUS halt bits cleared by a ring register
       write, ``STATUS.ABORT_DONE`` cleared by a CTRL write
     - E+2
   * - The B response of a completion record (``axi_bvalid`` and
       ``axi_bready`` high)
     - ``DESC_HEAD``, ``STATUS.HALT_COMPLETION``
     - E+2
   * - The same
     - ``JOBS``, ``READ_ERRORS``, ``WRITE_ERRORS``, ``IRQ_STATUS.DONE``,
       ``JOB_ERROR`` and ``HALT``, ``irq``
     - E+3
   * - The same, with no other descriptor, read or write in progress
     - ``STATUS.BUSY`` clear, and ``STATUS.IDLE`` set if ENABLE is clear
     - E+3
   * - The last R beat of a descriptor read with an error response
     - ``STATUS.HALT_DESC``
     - E+3
   * - The same
     - ``IRQ_STATUS.HALT``, ``irq``
     - E+4
   * - A W beat of an output burst (``axi_wvalid`` and ``axi_wready`` high)
     - ``OUT_SAMPLES``, ``SAT_SAMPLES``
     - E+3
   * - A cycle counted by ``BUSY``, ``WAIT_RING`` or ``WAIT_OUT``
     - That counter
     - E+2

A read of IRQ_STATUS therefore sees a completion whose B came three or more
cycles before the read's first access cycle, and ``OUT_SAMPLES_LO`` counts
every W beat accepted three or more cycles before it. A write of 1 to an
IRQ_STATUS bit with PREADY in cycle P clears the bit from P+1, unless an event
of that bit would first show in P+1, in which case the bit stays set.

A read of a LO half returns the low 32 bits of the counter in the first
access cycle, and in the same cycle copies the high 32 bits of that value
into the counter's own holding register. A read of the HI half returns the
holding register, not the counter. A LO read followed by a HI read of the
same counter therefore returns one 64-bit value, whatever the counter does
between the two reads and whatever other registers are read between them.
Another LO read of the same counter replaces the held half. The holding
registers are cleared by reset, so a HI read with no LO read before it
returns 0.

Performance
===========

A pass with k = log2 R on 16-bit rows with C = 256 and T_out = 4,096 sustains
at least 0.90 x 2R output samples per cycle, from its first row read's AR to
its last output B, with the memory latency uniform over 200 to 450 cycles and
no R stalls, and at least 0.70 x 2R with 25% of R beats stalled at random.
With 8-bit input it sustains at least 0.90 x 2R with those stalls. A
super-group costs ``(T_out + 2^k) / 2`` network cycles for ``T_out / 2``
output cycles.

Units and internal interfaces
=============================

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``rsy_dd_regs``
     - APB registers, counters, interrupt
   * - ``rsy_dd_job``
     - Descriptor ring, fetch and validation, running job configuration,
       status, abort and halt
   * - ``rsy_dd_fetch``
     - Super-group walker, row addresses, R row generators, table read-ahead,
       fill arbiter, tag allocator, the AR channel
   * - ``rsy_dd_rtn``
     - Tag table, beat counters, the R row rings (RAM), routing of
       descriptor and table beats, error tagging, the R channel
   * - ``rsy_dd_tree``
     - R row readers with realignment and widening, lockstep advance,
       log2 R step stages, round, shift, saturate
   * - ``rsy_dd_out``
     - Beat assemblers, output buffer, output AW, W and B, completion record
   * - ``rsy_dd_top``
     - Reset synchronizer and the units, wired by name

Every signal below is named after the unit that drives it. A bus of one field
per row packs row p at bits ``[p*W +: W]``. Pulses last one cycle. Every unit
takes ``clk`` and the synchronized reset ``rst_n``.

Running job
-----------

``rsy_dd_job`` drives the running job's configuration from registers. The
fields are written in the cycle ``job_start`` is high and hold until the next
``job_start``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``job_start``
     - 1
     - Pulse: the held descriptor becomes the running job. Every unit clears
       its per-job state in this cycle
   * - ``job_active``
     - 1
     - From ``job_start`` to the completion record's B (inclusive)
   * - ``job_invalid``
     - 1
     - The running job's descriptor is invalid
   * - ``job_stop``
     - 1
     - The running job has stopped (RANGE, read or write error, abort). High
       from the stop cycle X of Stopping a job until the next ``job_start``.
       It rises in the cycle of ``fetch_table_error``, a cycle after
       ``rtn_row_error``, ``out_write_error`` or ``fetch_range``, and two
       cycles after ``regs_abort``
   * - ``job_status``
     - 3
     - Status so far, by the priority above
   * - ``job_in_base``, ``job_out_base``, ``job_table_base``
     - 40 each
     - Descriptor fields
   * - ``job_in_pitch``, ``job_out_pitch``
     - 32 each
     - Descriptor fields
   * - ``job_len``, ``job_tout``
     - 25 each
     - L, T_out
   * - ``job_c``, ``job_s``
     - 4 each
     - c, s
   * - ``job_k``
     - 3
     - k
   * - ``job_shift``
     - 4
     - Shift
   * - ``job_narrow``, ``job_table``
     - 1 each
     - Narrow, Table
   * - ``job_tag``
     - 32
     - Job tag
   * - ``job_desc_addr``
     - 40
     - Address of the job's descriptor slot

Next job preview
----------------

``rsy_dd_job`` shows the held descriptor to ``rsy_dd_fetch`` so that its first
table burst can be read early.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``job_next_table``
     - 1
     - A validated descriptor with Table set is held
   * - ``job_next_table_base``
     - 40
     - Its ``TABLE_BASE``
   * - ``job_next_c``
     - 4
     - Its c
   * - ``job_next_discard``
     - 1
     - Pulse: the held descriptor was discarded by an abort, a ring register
       write or a withdrawing ``DESC_TAIL`` write. Its table reads still
       outstanding are dropped when they return
   * - ``job_next_wait``
     - 1
     - The held descriptor's table request must not be taken this cycle (the
       cycle after an abort, a ring register write or any ``DESC_TAIL``
       write)

At ``job_start`` the held descriptor becomes the running job, so a first table
burst already read belongs to it.

Descriptor reads
----------------

``rsy_dd_job`` requests descriptor reads from ``rsy_dd_fetch``, which owns the
AR channel and gives them priority over table and row reads. ``rsy_dd_rtn``
passes every beat with ARID 64 back.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``job_desc_req``, ``fetch_desc_ack``
     - 1, 1
     - Request and acceptance (``axi_arvalid`` and ``axi_arready`` both high
       with ARID 64). The request is withdrawn without acceptance in the cycle
       after fetching stops or its slot is withdrawn. An AR already offered is
       still accepted, so the acceptance can come without the request, and a
       request made again for the same slot meanwhile is answered by that read
   * - ``job_desc_addr_req``
     - 40
     - Descriptor address
   * - ``rtn_desc_valid``
     - 1
     - An R beat with ID 64
   * - ``rtn_desc_data``, ``rtn_desc_resp``, ``rtn_desc_last``
     - DW, 2, 1
     - Its data, response and last flag

Table beats
-----------

``rsy_dd_rtn`` passes every beat with ARID 65 to ``rsy_dd_fetch``.
``rsy_dd_fetch`` reserves room for a table burst before its AR, so the beats
are always taken.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rtn_table_valid``
     - 1
     - An R beat with ID 65
   * - ``rtn_table_data``, ``rtn_table_resp``, ``rtn_table_last``
     - DW, 2, 1
     - Its data, response and last flag

Tags
----

Every row burst takes a tag (its ARID) and one ring slot. ``rsy_dd_fetch``
records the tag in ``rsy_dd_rtn``'s tag table in the cycle its AR is accepted,
and ``rsy_dd_rtn`` frees the tag after the burst's last beat.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fetch_tag_valid``
     - 1
     - A row burst's AR is accepted this cycle
   * - ``fetch_tag_id``
     - TAG_W
     - Its tag (ARID)
   * - ``fetch_tag_ring``, ``fetch_tag_slot``
     - ROW_W, 3
     - Ring and slot it fills
   * - ``fetch_tag_word``
     - BURST_W
     - Beat position of its first beat in the slot (address bits above the
       beat bits within the 512-byte block)
   * - ``rtn_tag_free``, ``rtn_tag_free_id``
     - 1, TAG_W
     - Pulse: the burst with this tag has returned its last beat, written or
       dropped
   * - ``rtn_row_error``
     - 1
     - Pulse: a beat of a row burst of the running job returned an error
       response

A ring slot holds one 512-byte block: beat w of the block is ring word
``slot * BURST_BEATS + w``. A burst fills only the words of the beats it
reads. Beats of a burst that returned an error, and every beat that returns
while ``job_stop`` is high, are not written.

Ring fill and free
------------------

Each ring is eight slots used in order. ``rsy_dd_fetch`` gives slots to bursts
in order and counts the free ones. ``rsy_dd_tree`` reads slots in the same
order and frees each after its last needed beat.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rtn_fill_valid``
     - 1
     - Pulse: every beat of a burst is written (at most one per cycle). A read
       of the slot issued in this cycle or later sees the data
   * - ``rtn_fill_ring``, ``rtn_fill_slot``
     - ROW_W, 3
     - Its ring and slot
   * - ``tree_slot_free``
     - R
     - Per ring, pulse: the reader has left one slot (in slot order)

Stream starts
-------------

Every row stream (the fetch window of one input row in one super-group) starts
in a new slot. ``rsy_dd_fetch`` tells ``rsy_dd_tree`` where, in the cycle it
offers the stream's first AR. At most eight streams per ring are announced and
not yet finished.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fetch_stream_valid``
     - R
     - Per ring, pulse: a new stream starts in the ring's next slot
   * - ``fetch_stream_word``
     - R x BURST_W
     - Beat position of the stream's first beat in its slot
   * - ``fetch_stream_lane``
     - R x LANE_W
     - Sample position of the window's first sample in that beat, in samples
       of the job's width (0 to 63 narrow, 0 to 31 wide in the large build)

Ring read port
--------------

``rsy_dd_rtn`` holds the rings on single-port RAMs. A write of an R beat wins
the ring's port, so a read request can be refused.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tree_ring_read``
     - R
     - Per ring, read request
   * - ``tree_ring_addr``
     - R x RING_AW
     - Ring word address
   * - ``rtn_ring_grant``
     - R
     - The request is taken in this cycle (combinational on the request)
   * - ``rtn_ring_data``
     - R x DW
     - Data of a granted read, in the next cycle

Network output
--------------

``rsy_dd_tree`` offers two output positions per row per cycle, in lockstep.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tree_out_valid``, ``out_tree_ready``
     - 1, 1
     - Handshake. The network advances only when both are high
   * - ``tree_out_keep``
     - 1
     - Both positions are output times t below T_out. When low the pair is
       taken and dropped
   * - ``tree_out_data``
     - R x 32
     - Row p: bits 15:0 time t (even), bits 31:16 time t+1
   * - ``tree_out_sat``
     - 2R
     - Row p: bit 2p is set when the sample of time t saturated, bit 2p+1
       for time t+1

Kept pairs arrive in order: super-group 0 times 0, 2, .. T_out-2, then
super-group 1, and so on. Row p of super-group q is output row ``q*R + p``.

Job end
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fetch_range``
     - 1
     - Pulse: a row's fetch window passes its row length
   * - ``fetch_table_error``
     - 1
     - Pulse: a table beat of the running job returned an error response
   * - ``fetch_rows_idle``
     - 1
     - No row burst and no table burst of the running job is outstanding
   * - ``fetch_idle``
     - 1
     - No read of any kind is outstanding, descriptor reads excepted, no
       held table descriptor waits for its first table burst to be requested,
       and no AR is offered
   * - ``out_write_error``
     - 1
     - Pulse: an output B returned an error response
   * - ``out_record_offer``
     - 1
     - Pulse: the first cycle the completion record's AW is offered.
       ``job_status`` is sampled in this cycle
   * - ``out_done``, ``out_done_resp``
     - 1, 2
     - Pulse: the completion record's B, and its response
   * - ``out_writes_idle``
     - 1
     - No write is outstanding

``rsy_dd_out`` starts the completion record when ``job_active`` is high, the
record has not been written, and either the job is invalid, or every output
burst of the job has its B, or ``job_stop`` is high with every offered burst
answered; in each case ``fetch_rows_idle`` must be high.

Per-job figures and counter events
----------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tree_wait_ring``, ``tree_wait_out``
     - 1, 1
     - Pulses for the ``WAIT_RING`` and ``WAIT_OUT`` counters
   * - ``out_wbeat``
     - 1
     - Pulse: a W beat of an output burst is accepted
   * - ``out_sat_inc``
     - SAT_INC_W
     - Saturated samples of the beat that ``out_wbeat`` marks, zero when it
       is low

``rsy_dd_out`` adds ``out_sat_inc`` to the job's saturation count in the
following cycle. The completion record's AW is offered at least three cycles
after the job's last output beat is accepted, because it waits for that
burst's B, so every written beat is in the count that the record samples.

Registers and job control
-------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``regs_enable``
     - 1
     - ``CTRL.ENABLE``
   * - ``regs_abort``
     - 1
     - Pulse: 1 written to ``CTRL.ABORT``, in the cycle after the write's
       PREADY cycle
   * - ``regs_enable_set``
     - 1
     - Pulse: 1 written to ``CTRL.ENABLE`` with ``CTRL.ABORT`` 0, in the
       cycle after the write's PREADY cycle
   * - ``regs_enable_clear``
     - 1
     - The PREADY cycle of a CTRL write with ENABLE 0 or ABORT 1
   * - ``regs_ring_write``
     - 1
     - Pulse: an accepted write to a ring register (base or size)
   * - ``regs_tail_write``
     - 1
     - Pulse: a write to ``DESC_TAIL``, in the cycle after the write's PREADY
       cycle
   * - ``regs_desc_base``, ``regs_desc_size``, ``regs_desc_tail``
     - 40, 4, 16
     - Ring registers
   * - ``job_head``
     - 16
     - ``DESC_HEAD``
   * - ``job_busy``, ``job_abort_done``, ``job_halt_desc``,
       ``job_halt_completion``
     - 1 each
     - STATUS bits
   * - ``job_ev_done``, ``job_ev_error``, ``job_ev_halt``,
       ``job_ev_abort_done``
     - 1 each
     - Pulses setting the IRQ_STATUS bits
   * - ``job_ev_read_error``, ``job_ev_write_error``
     - 1 each
     - Pulses with ``job_ev_done`` for the error counters
