=====================================
Tree dedispersion engine design notes
=====================================

The engine is six units under ``rsy_dd_top``, wired by name through the
interfaces of the specification's "Units and internal interfaces" section.
One job runs at a time. Every unit clears its per-job state in the cycle of
``job_start`` and loads the job's fields over the next one or two cycles, so
each unit starts from its own registered copy of the configuration. Data flows
in one direction: row reads leave the row fetch, their beats land in per-row
rings in the read return unit, the network reads the rings in lockstep and
hands two output samples per row per cycle to the output writer, which writes
them back in 512-byte blocks. This page records how the units are built, where
the RAMs sit, what holds the network back and which changes were made to meet
the 2222 ps clock.

Clocking and reset
==================

There is one clock. ``rsy_reset_sync`` asserts the internal reset at once and
releases it two edges after ``rst_n`` rises. Every control flop is reset by it.
Datapath registers that are written before they are read (descriptor words,
addresses of queued bursts, beat and pair registers, sums) are not reset. RAMs
sit behind ``rsy_ram_sp`` and ``rsy_ram_rf``, which map a 64 x 256 shape to
``fakeram7_64x256`` and build shapes of 4,096 bits or less from flops.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Structure
   * - ``rsy_dd_regs``
     - ``rsy_dd_regs``, ``rsy_dd_regs_counter``
     - APB bank with one wait state, 64-bit event counters in two halves,
       interrupt status
   * - ``rsy_dd_job``
     - ``rsy_dd_job``, ``rsy_dd_job_check``
     - Descriptor fetch pointer, one descriptor held while the previous job
       runs, a three-stage validator, the running job's registers, status,
       abort and halt
   * - ``rsy_dd_fetch``
     - ``rsy_dd_fetch``, ``_walk``, ``_table``, ``_gen``, ``_arb``,
       ``_tags``, ``_ar``
     - Super-group walker, table buffer, R row generators, fill arbiter, tag
       free list, AR register
   * - ``rsy_dd_rtn``
     - ``rsy_dd_rtn``, ``rsy_dd_rtn_ring``
     - R beat capture, tag table, R row rings
   * - ``rsy_dd_tree``
     - ``rsy_dd_tree``, ``_ctrl``, ``_reader``, ``_step``, ``_round``,
       ``_obuf``
     - Lockstep control, R row readers, log2 R step stages, rounding, output
       buffer
   * - ``rsy_dd_out``
     - ``rsy_dd_out``, ``_asm``, ``_buf``, ``_bank``, ``_sched``, ``_w``,
       ``_rec``
     - Beat assemblers, four buffer banks, burst scheduler, W path, write
       count and completion record

Job control and registers
=========================

``rsy_dd_job`` fetches one descriptor ahead of the running job. The slot
number is masked to the ring size a cycle before it is added to the ring base,
and the request is then held until the row fetch's AR register takes it. The
returned words load the descriptor registers, which stay still while
``rsy_dd_job_check`` applies the validity rules over three stages. A checked
descriptor is held, and it becomes the running job once the previous job's
completion B has returned and no row read of it is outstanding, while ENABLE is
set and the ring is neither halted nor aborting. ENABLE falls a cycle after the
PREADY cycle of the CTRL write that clears it, so ``rsy_dd_regs`` also flags
that write in its PREADY cycle (``regs_enable_clear``) and no job starts then.
The flag is decoded in the access's first cycle, from APB inputs that hold
until PREADY, so it reaches the start logic straight from a register.
A held descriptor with Table set is shown to the row fetch so that its first
table burst can be read early. An abort, a ring register write or a
withdrawing ``DESC_TAIL`` write discards the held descriptor in the cycle after the write's PREADY, a cycle
before the preview falls, so in that cycle the held request waits
(``job_next_wait``). Every ``DESC_TAIL`` write makes it wait, which keeps the
16-bit withdrawal compare off the AR channel at the cost of one cycle for a
first burst due in that cycle.

``rsy_dd_regs`` takes the APB address in the setup phase and answers with one
wait state. Each 64-bit counter is an ``rsy_dd_regs_counter`` whose high half
steps, on a carry out of the low half, to a value held ready a cycle ahead.

Row fetch
=========

The walker emits one network row a cycle, a super-group only when every
generator has room for a stream. For a table job it first reads the
super-group's slice of offsets from the table buffer and checks every row
against L (fetch, wait, check, ready), so a RANGE row stops the job before any
read of that super-group is granted. The row's first beat is formed over four
stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Emit
     - Network row to input row (subband, trial and member from c, s, k)
   * - 1
     - Start sample (i * j, or the table offset), and the pitch product plus
       the base as a carry-save pair, built from six 2-bit digits of the row
       number and the job's 3x pitch
   * - 2
     - Start byte, beat count, first lane, and the add of the address's low
       half
   * - 3
     - Add of the high half with the low half's carry
   * - 4
     - First beat, beat count and lane registered, then written to the row's
       generator

Each ``rsy_dd_fetch_gen`` queues two streams and cuts the active one into
bursts that end at a block boundary or at the stream's end. It requests a
burst while it has a free ring slot. ``rsy_dd_fetch_arb`` picks the requesting
generator with the fewest slots in use over a minimum tree (ties to the lower
row), holds the winner in a register until its grant, and queues two granted
bursts for the AR register. The AR register takes a descriptor read first,
then a table read, then a row read with a free tag. ``rsy_dd_fetch_tags`` is
a free list of the 64 (large) or 32 (small) row tags.

``rsy_dd_fetch_table`` holds two halves of 32 beats: the running job's table,
and the held job's first burst. At ``job_start`` the halves swap when that
first burst has been requested, so it belongs to the new job. The running job's next burst is
requested only when all of it fits in its half.

Read return
===========

``rsy_dd_rtn`` registers every R beat with its ID decoded. In the next cycle
the tag table gives the beat's ring, slot and word, and the beat, its address
and a one-hot ring select are registered for the ring write, so a beat reaches
its ring two cycles after it is accepted. The fill pulse of a burst goes out
with its last beat's write. Descriptor and table beats pass through the same
registers to the job control and the table buffer. Beats of a failed burst and
beats that return while ``job_stop`` is high are counted but not written.

Network
=======

The network advances in lockstep: ``rsy_dd_tree_ctrl`` takes one pair from
every reader in the same cycle, or none. A super-group's rows are fed from
time 0 to the end of the window, super-groups follow each other without a gap,
and R/2 zero pairs follow the last one. The step stages delay the stream by
R/2 pairs in all, so the first R/2 pairs out of the network are skipped.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Advance
     - ``rsy_dd_tree_ctrl``
     - Every reader has its next pair and a credit is free
   * - Pair
     - ``rsy_dd_tree_reader``
     - Two samples cut from the head beat (and the low bytes of the next beat
       when the pair straddles them), widened to 16 bits, and registered
   * - Step 1 to log2 R
     - ``rsy_dd_tree_step``
     - One adder level each. Row d of a block adds its A row at t and its B
       row ceil(d/2) samples later, held in a window of past pairs. Rows pass
       through in levels above k
   * - Round
     - ``rsy_dd_tree_round``
     - Shifted sum and round-up bit registered, then the increment and the
       saturation on the way into the output buffer
   * - Output buffer
     - ``rsy_dd_tree_obuf``
     - Eight entries and a head register, with the saturation flags and the
       keep bit beside the samples

Each ``rsy_dd_tree_reader`` takes stream starts into an eight-entry queue,
reads the stream's beats from its ring into a buffer of four beats ahead of
the pair it cuts. The ring's grant is registered, so a reader reads at most every
second cycle, and it frees a slot after reading the slot's last needed beat.

The network stalls when any one of these holds:

- A reader has no beat for its next pair, because its slot is not filled yet
  or because ring writes keep refusing its reads (``tree_wait_ring``).
- No credit is free. The credits count the output buffer's eight entries and
  its head register, so the network stops before the buffer can overflow,
  which happens while ``out_tree_ready`` is low (``tree_wait_out``).
- The job has not finished its set-up, has stopped, or is starting.

Output writer
=============

Each output row has an area of two 512-byte blocks in the output buffer. The
writer fills whole beats per row, writes them to the row's bank, and issues a
burst once every beat of it is in the buffer.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Assemble
     - ``rsy_dd_out_asm``
     - A kept pair is written into every row's fill register. The pair that
       ends a beat moves it, with its position and saturation count, into the
       row's hold registers
   * - Hold
     - ``rsy_dd_out_asm``
     - One beat per row in the large build, two in the small, because there
       a 16-beat burst read holds a bank longer than a beat takes to fill
   * - Bank write
     - ``rsy_dd_out_bank``
     - The lowest row with a held beat whose slot is free writes it, unless
       the W path reads the bank in that cycle
   * - Round
     - ``rsy_dd_out_sched``
     - The rows whose bursts end on the same beat go into the round queue as
       one mask. The head mask waits in a register
   * - Issue
     - ``rsy_dd_out_sched``
     - The head mask's first row in issue order is loaded into the AW slot
       once its burst is complete in the buffer, and the burst is committed
       in its first offered cycle
   * - Row update
     - ``rsy_dd_out_sched``
     - The row's next burst (address, length, beats left), then its start in
       the next super-group, one stage each
   * - W read
     - ``rsy_dd_out_w``
     - Committed bursts queue in eight entries. Their beats are read one a
       cycle into a four-entry beat FIFO ahead of W
   * - W and B
     - ``rsy_dd_out_w``, ``rsy_dd_out_rec``
     - A slot is freed as its beat is accepted on W. B responses are counted
       against the outstanding bursts

Bursts are issued in beat order. Within a beat they are taken by bank row
(the row number above bit 1) and then by bank, which orders row r as r with
bit 1 inverted where bit 2 is set. For every output pitch that is a multiple
of 64 bytes, this order puts consecutive whole-block bursts in different banks
in the small build, whose bursts are 16 beats, and lets at most two 8-beat
bursts of one bank follow each other in the large build. A longer run of reads
on one bank would keep the held beats of its rows out long enough to stop the
network. A stop withdraws a burst not yet offered in its first cycle, and the
round queue empties.

At ``job_start`` the scheduler walks the R rows of super-group 0, one row
every two cycles, and writes each row's first address and buffer position.
``cfg_run`` rises only after the job's last set-up row. It lets the
assemblers take network pairs and the scheduler issue bursts. A start clears
the set-up of the previous job, so a short job followed at once by the next
cannot raise ``cfg_run`` for its successor.

``rsy_dd_out_rec`` starts the completion record once the job has nothing more
to write and every offered burst has its B. The record's words are sampled in
its first offered cycle, and its beats follow the last output beat through
the same beat FIFO.

RAM map
=======

Every macro is ``fakeram7_64x256``. The large build has 42 and the small
build 21.

.. list-table::
   :header-rows: 1

   * - RAM
     - Module
     - Large
     - Small
     - Banking
     - Port
   * - Row rings
     - ``rsy_dd_rtn_ring``
     - 32 (2 per ring, side by side)
     - 16 (2 per ring, in depth)
     - One ring per network row, 8 slots of one block each
     - The ring write wins. In the small build a read of the other macro is
       granted beside a write
   * - Output buffer
     - ``rsy_dd_out_bank``
     - 8 (2 per bank)
     - 4 (1 per bank)
     - Four banks. Row r is in bank ``r[1:0] ^ {r[2], 0}``, addressed by
       its bank row ``r[ROW_W-1:2]`` and the beat position
     - The W read wins, then the lowest row's held beat
   * - Table buffer
     - ``rsy_dd_fetch_table``
     - 2
     - 1
     - Two halves of 32 beats
     - A returning table beat wins over the walker's slice read

Three stores are built from flops: the network's output buffer (8 x 2R
samples and their saturation flags), the output buffer's per-slot saturation
counts (64 x SAT_INC_W per bank) and the readers' beat buffers (4 beats per
row).

Flow control
============

No unit drops data for lack of room. Each producer counts the room of the
store it fills before it commits.

.. list-table::
   :header-rows: 1

   * - Producer to consumer
     - Mechanism
     - Bound
   * - Walker to generators
     - A super-group is emitted only when every generator's two-entry stream
       queue has room
     - 2 streams per row
   * - Generators to memory
     - A burst is requested only with a free ring slot, and offered only
       with a free tag
     - 8 slots per ring, 64 or 32 tags
   * - Table reads to table buffer
     - Room for the whole burst is counted in its half before the AR
     - 32 beats per half
   * - Read return to network
     - A slot is read only once its fill pulse has been seen. The reader
       frees it in slot order
     - 8 slots per ring
   * - Network to output writer
     - Credits for the output buffer, then the ``tree_out_valid`` and
       ``out_tree_ready`` handshake
     - 9 pairs
   * - Assembler to buffer
     - ``out_tree_ready`` falls when a beat ending on the next pair would find
       a row's hold registers full or the round queue nearly full
     - 1 or 2 beats per row
   * - Buffer to W
     - A beat enters its slot only after the slot's previous beat has left on
       W
     - 2 blocks per row
   * - Output writer to memory
     - A burst is loaded only with room among the outstanding writes and in
       the W command queue. Bank reads run only with room in the beat FIFO
     - 64 or 32 bursts, 8 commands, 4 beats

Timing
======

Both builds are synthesized for 2222 ps at the slow corner by
``make synth BLOCK=dd`` and ``make synth-small BLOCK=dd``, whose slack is given
in the README. These changes brought the longest paths within the clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Change
   * - Row fetch
     - Walker row address
     - Job constants registered over the two cycles after the start.
       Addresses summed in 64-byte units. The pitch product built from 2-bit
       digits and kept in carry-save form, with the low half added in one
       stage and the high half in the next. The first beat registered before
       it fans out to the generators
   * - Row fetch
     - Fill arbiter grant
     - The grant comes from the held winner alone, whose request stands until
       it is granted, and granted bursts queue for the AR register. No
       generator waits on AR ready, and this cycle's RANGE or table error
       stops the AR, not the arbiter
   * - Row fetch
     - Table request
     - The running job's next burst is worked out a cycle ahead, and only the
       low bits of its address are added to a base whose upper part is kept
       incremented
   * - Read return
     - Tag table update
     - Each entry steps its own beat counter when the captured beat selects
       it, so the update path holds no lookup multiplexer
   * - Registers
     - Counters and reads
     - Counter halves with a high-half step held ready. The APB address taken
       in the setup phase, off the read multiplexer
   * - Job control
     - Descriptor address
     - The slot masked a cycle before the add
   * - Network
     - Reader and rounding
     - The ring grant, the job inputs and the rounding masks registered
   * - Output writer
     - Burst issue
     - Kept off ``job_start``, ``job_stop`` and the round queue's read, the
       head round being held in a register. The AW slot's address, length
       and fields load in every cycle the slot is free, so the issue decision
       drives only its valid flags
   * - Output writer
     - Burst commit
     - A burst's address steps only in its block number, with the carry
       added in the update stage, and each row's next super-group start is
       kept beside its burst state and added in a stage of its own
   * - Output writer
     - Set-up
     - One row every two cycles, with the address step split into a low and
       a high add
   * - Output writer
     - Hold take (small build)
     - The two held beats of a row stay in fixed slots picked by a read and
       a write pointer, so the bank's take drives the pointers and the narrow
       fields instead of the enables of every held beat register
