======================
Rousay-HSU design notes
======================

The block is seven units under ``rsy_top``, connected as the specification's
"Internal interfaces" describes. Jobs flow through every unit in dispatch order,
and each unit follows them with its own pointer over the two job slots, so no
unit needs to be told which slot comes next. This page records how each unit
meets its part of the specification and the choices that the specification
leaves to the design.

Clocking and reset
==================

There is one clock. ``rsy_reset_sync`` asserts the internal reset at once and
releases it two edges after ``rst_n`` rises. Every control flop is reset by
it. Datapath registers that are always written before they are read (the
terms, sums, ring words and candidate sums) are not reset. RAMs sit behind
``rsy_ram_sp`` (the ring-pair banks, mapped to ``fakeram7_64x256``) and
``rsy_ram_rf`` (the candidate FIFO and the beat buffer, mapped to tiles of
``fakeregfile_64x64``). Behavioural models of both macros are in
``rtl/macros/`` and are used only by simulation and lint.

Job scheduler
=============

``rsy_sched`` keeps, per queue, the index of the oldest undispatched
descriptor, the held copy of that descriptor and a signed deficit.
``rsy_sched_fetch`` issues one descriptor read per queue at a time and
validates the returned descriptor. The held copy sits at the oldest
undispatched index, so an abort or a ring reset discards it without moving a
pointer. ``rsy_sched_drr`` runs the visit in four stages (sample, add quantum,
decide, dispatch), so dispatches are at least four cycles apart. An abort in
the decide or dispatch cycle cancels the dispatch. The quantum and bins of the
next queue are registered a cycle before its visit, the bins from the
descriptor beat when it lands in that cycle. Charges reported by the
lookup wait in one entry per queue. A charge that finds its queue's entry
occupied is added to it, and the sum saturates at 2^26 - 1. Subtracting that
sum once gives the deficit that subtracting each charge in turn would give,
because a saturated sum takes any deficit to the floor. The entry keeps its
sum in two 13-bit halves, and the carry out of the low half is added to the
high half at the next charge or when the entry is taken, so no add spans the
whole width. The apply stage takes the entries round-robin and applies a sum
over two cycles (read and subtract the low half, then subtract the high half
and saturate), only while the queue is outside the visit pipeline. A visit
that reads the deficit in the second cycle takes the new value. The charge
proofs in ``dv/formal/sched/`` show for both builds, with charges free in
every cycle, that every charge is applied exactly once to its own queue.
A pending abort stops fetch and dispatch of the queue until abort done.

Stream prefetcher and return router
===================================

``rsy_pref_setup`` computes each generator's last needed bin at job start
with one shared multiplier stepping over the generators. ``rsy_pref_gen``
holds the generators and their horizons, ``rsy_pref_arb`` picks the lowest
horizon over a registered comparison tree (one grant at most every six cycles
in the large build, about 43 B/cycle against the 33 needed), and
``rsy_pref_tags`` allocates the 64 ARIDs. The horizon differences are split
over the snapshot and key stages, and the winner's request and job leave the
tree with its index, so the grant is formed from registers and the live kill
bits only. ``rsy_pref_ring`` keeps each ring's
slots in order with allocated, landed and first bits. ``rsy_pref_ram`` holds
the ring pairs and grants lane reads per bank after the router's write.

``rsy_rtn`` registers every R beat before its tag lookup, so a beat is written
to its ring two cycles after it is accepted. A slot is landed together with
its last beat's write. Beats of a killed job and error beats are counted but
not written, and a beat for a tag that is not in use is counted and flagged by
the checker.

Lookup, adder and peaks
=======================

``rsy_lookup`` has one job pointer for all lanes. The issue stage starts a job
only when every lane is at that job's first ring slot with an empty lane FIFO,
which costs about 19 cycles per job boundary. Each ``rsy_lookup_lane`` holds a
two-word window, fetches the next word ahead, and pushes (P[i], P[i+1], f)
into a four-entry FIFO. A killed job is still started and ended in the lanes
so that they release its ring slots. Interpolation takes a multiply and a round
stage (``rsy_lookup_interp``). Items leave issue five cycles before the adder
input.

``rsy_hsum`` adds each level's odd terms in a balanced tree and chains the
levels, one adder level per stage, so all levels leave together after five
stages (four in the small build). Items without data carry zero sums.

Each ``rsy_peak`` decides an item when it reaches the centre of its eight-entry
window. Neighbours of another job are recognised by job-end markers between
them and the item.

Candidate writer
================

``rsy_cand_filter`` applies the quotas. The kill bit of a job slot is
registered there, so it drops items from one cycle after it rises.
``rsy_cand_buffer`` is the 64-entry candidate FIFO. ``rsy_cand_pack`` expands
entries into records and packs them into beats at the queue's ring tail, and
``rsy_cand_axi`` forms bursts (closed at 16 beats, 4 KB, the ring end, the job
end, or when nothing is left to pack), counts each job's outstanding bursts and
writes the completion record. ``rsy_cand_credit`` keeps each queue's ring
reservation. ``cand_q_reserve_ok`` is held low for four cycles after a
dispatch and after any change of the quota, ring size or ``CAND_HEAD``, so a
second dispatch never sees a stale value. ``rsy_regs`` is the APB bank. It
decodes the address, holds the global registers and counters, and leaves each
queue's block to ``rsy_regs_queue``. Every 64-bit counter is an
``rsy_regs_counter`` with a low half, a high half that steps when the low half
wraps, and the holding register that a LO read loads for the HI read.

Checkers and proofs
===================

Every unit has a bound checker in ``dv/checkers/`` that the top-level and unit
tests run. ``dv/formal/ring`` proves the ring-slot and read-beat invariants by
k-induction on the small build's ring bookkeeping, tag table and router. It
also proves in both builds that the prefetch arbiter grants only a generator
that requests. ``dv/formal/sched`` proves the scheduler's safety properties,
wait bound and progress unbounded in both builds. Each proof's README gives
its sizes and depth.
