============
Verification
============

The unit and top-level testbenches are described with their tests in the
manifests ``dv/**/tests.txt``, whose counts and make targets are given in
section 19. This document covers the formal proofs of ``make formal``, which
check at the formal configuration (2 links, 4 slots, 8 pages, 2 nodes, 4
decision entries) the properties that simulation misses most easily, the
line and branch coverage of ``make coverage``, and the tests of decision
forwarding under load, register wait states, the decision sweep's pass time,
the assertions of the top level and the assembler, the directed checks of
the window edges and the error log, the drain bound of the request builder,
the decision input, including the windows in which the reference model
accepts either order of a decision and a retry or an allocation, the node
choice of the dispatcher, the identification register, the split across
several chips, the skid margin, the hold time-out with the fragments left
once the links stop, the timeout sweep and the release from the pin reset.

1 Formal proofs
===============

1.1 Harnesses
-------------

Each proof runs SymbiYosys on a harness in ``dv/formal/`` that instantiates
the unit unchanged. The harness drives the inputs from one free stimulus
vector and keeps them legal by construction: valid signals and payloads are
held until taken, chains are dropped or read only while the harness holds
them, credits are returned only by nodes that hold one. Auxiliary state built
from the port traffic records who owns what, and the properties compare the
unit's outputs with it. Reset is asserted in the first cycle and is free
after it, so a reset in mid-traffic is part of every proof.

An unbounded proof by k-induction needs invariants that tie the harness state
to the unit's own counters. These read a few internal signals by
hierarchical name, listed with each proof below, and are asserted like the
properties, so a wrong invariant fails the proof instead of weakening it.

Each property is written twice in its harness. Under ``FORMAL`` it is a
clocked ``assert property`` of one expression, the form that the Yosys
front end accepts. Otherwise it is a concurrent assertion with an
implication, and the testbench ``lrb_fv_tb`` runs the harness in the
simulator from random stimulus, with a reset every 5,000 cycles. Those runs
are the tests of ``dv/formal/tests.txt`` and are part of ``make test``.

1.2 Properties
--------------

The properties and the jobs that prove them are listed below. An unbounded
proof holds in every reachable state. A bounded proof (BMC) shows that no
violation exists in the first N cycles after reset, and a cover job shows
that each of its cover statements is reached within N cycles, failing if one
is not. The results of the last run are given in section 1.5.

.. list-table:: Formal properties
   :header-rows: 1
   :widths: 14 40 14 16 16

   * - Job
     - Property
     - Unit
     - Engine
     - Reach
   * - ``pages_counts``
     - Page conservation: in every cycle the free count plus the pages of
       chains being written, waiting in the commit queue, held, being
       dropped or walked back, and being read is the page count, the free
       count plus the held pages never exceeds it, and the two are equal
       once the unit is quiet for 4 cycles
     - ``lrb_page_buf``
     - smtbmc, Bitwuzla, k-induction
     - unbounded (k = 11)
   * - ``pages_order``
     - A chain is never committed on the head page of a chain still held,
       every beat read back carries the tag of its own fragment, and
       ``last`` comes with the last beat
     - ``lrb_page_buf``
     - smtbmc, Bitwuzla
     - depth 14
   * - ``slots_prove``
     - One record per slot: a slot opens only when free or released, is
       handed to the record builder once per opening with an L1ID of this
       chip and of its own slot, and is shown open only after it opened, for
       every sequence of close requests. A slot opened and completed in one
       pass counts as an opening. With one or two chips, a placement carries
       the owner, remainder and slot of its L1ID, a placement of the other
       chip writes no slot, tag or close record, never waits, is counted as
       foreign and frees its own chain, and a placed fragment is in the slot
       of its L1ID quotient, whose tag is its L1ID.
     - ``lrb_assemble``
     - smtbmc, Yices, k-induction
     - unbounded (k = 10)
   * - ``slots_cover``
     - Reached: a slot opened and completed in one pass (cycle 7), all four
       slots in use (13), a released slot opened again (15) and closed
       again (16), a placement of the other chip (6) and a released slot
       opened again with two chips (15)
     - ``lrb_assemble``
     - smtbmc, Yices
     - cover, depth 17
   * - ``decide_bmc``
     - At most one decision per dispatch: no output names an allocation not
       yet made, an allocation gets at most one output, with its own handle
       and epoch, a forwarded decision follows a decision accepted with the
       entry's L1ID, handle, epoch, latest generation and node, a forced
       accept carries accept only, notices step the generation by one, and
       an entry is reassigned only in reassign mode while its count is below
       ``MAX_REASSIGN``, with the settings changed at any time
     - ``lrb_decide``
     - smtbmc, Bitwuzla
     - depth 14
   * - ``decide_cover``
     - Reached: a decision of an older generation discarded as stale
       (cycle 12), a reassigned entry forced (14) and a reassigned entry
       forwarded by its new node (16)
     - ``lrb_decide``
     - smtbmc, Bitwuzla
     - cover, depth 17
   * - ``credit``
     - Credits within their limits: a grant goes to an enabled, live node in
       range whose outstanding count is below its credit limit in the cycle
       of the grant, and every outstanding count equals the count of grants
       and moves less returns seen at the ports, so it never underflows
     - ``lrb_dispatch``
     - ABC PDR
     - unbounded
   * - ``close_sweep``
     - Slot closure: a slot opened at cycle t0 is no longer open at
       t0 + ``TIMEOUT`` + 2 x slots + 5 (section 5.4 of the interface
       specification), for any ``TIMEOUT`` from the slot count to 130,048
       and any t0. Close order: a close request with TOUT names a slot that
       was open and overdue at its round's reference time, and no slot due
       at that time lies before it in the round's visit order from the
       oldest slot offered. Every slot due at a round's reference time has
       its close request in that round
     - ``lrb_timeout``
     - smtbmc, Bitwuzla, k-induction
     - unbounded (k = 10)
   * - ``close_assembler``
     - The assembler's guarantees to the sweep: a close request is taken at
       once and has closed its slot 4 cycles later unless the slot opened
       again in the last two of them, a slot is shown open
       only from a cycle with ``open_valid_o`` for a slot that was not open,
       and the oldest L1ID belongs to this chip and lies in the oldest slot,
       with one or two chips
     - ``lrb_assemble``, ``lrb_timeout``
     - smtbmc, Yices, k-induction
     - unbounded (k = 8)

1.3 Unbounded proofs
--------------------

``pages_counts`` follows every page through the units of the page buffer. The
writer takes a link's entries through a two-entry input stage
(``u_write.count_q``, ``rd_ptr_q`` and ``slot_q``) and queues its commits in a
two-entry queue (``u_write.u_queue``) with at most one commit of a link, which
``u_write.pending_q`` marks. The harness lists the entries waiting for the
writer on each link, the stage first and then its own register, and takes a
link's fragment as open in the writer unless the next of those entries is
a first entry. The writer's pages of a link are its page count
(``u_write.pages_q``) while its fragment is open, the commit queue holds the
pages of its commits, the chain walk holds
``u_free.walk_left_q`` pages while busy, and the reader holds the pages of its
command not yet past their last beat (``u_read.busy_q``, ``beat_q`` and
``beats_q``). The invariants that make the count inductive state that the
free count equals the fresh, ring and prefetched pages of the free list, that
the writer's page count and beat offset follow the entries it has taken on a
link not cut short, that the waiting entries form fragments in order with at
most 15 data entries in the open one, that the queued commits are exactly
the pending links, that the pointers of the stage and the queue follow their
counts, that nothing has been sent before the page buffer starts one cycle
after reset, that the reader's beats still to come equal the harness's
beats still expected, that a walk ends within the 4 quiet cycles, and that
no chain exceeds four pages. In this job the harness reads a chain to the end
of its last page, so that the pages of a read do not depend on its word
count, and ``pages_order`` checks the data of reads of the true length.
Because the counts hold at every depth here, ``pages_order`` leaves them out
(``OrderOnly``) and checks only the order properties.
The induction runs to depth 11 rather than the 6 it needs, so that its base
case also covers a chain dropped and walked back to the free list, which the
planted fault of section 1.7 first shows at cycle 10.

The slot harness ``lrb_fv_slots`` takes the chip count and index from a
free input while reset is asserted and holds them after it, as the register
block holds the value in effect. Two assumptions keep the count at 1 or 2
and the index below the count. Every commit carries the owner, remainder and
slot of its L1ID as the link receiver computes them. With N at most 2 the
quotient is the L1ID shifted right by N - 1. Commit L1IDs are drawn from 0
to 7 with one chip and from 0 to 15 with two, so that each slot can hold two
L1IDs of this chip in turn. The simulation tests take N = 2 with k = 0,
N = 1, N = 2 with k = 1 and N = 1 at their four resets.

``slots_prove`` replaces the timeout sweep by a source of close requests of
every kind, for any slot and at any time, so the slot life cycle is proven
for every sequence of requests that the sweep can make. The harness marks a
slot opened by ``open_valid_o``, queued once it is no longer shown open,
closed when the record builder takes its close record and free when the
harness releases it. A slot whose first fragment completes it raises no
``open_valid_o``, so the harness takes such an opening from the push of the
close queue (``u_assemble.wb_q`` with ``close_push`` and ``placed`` set) on
a slot that is free in its view, and marks the slot queued. The invariants
tie each state of that view to the slot table (``u_table.state``, with the
write of the cycle), to the records of the close queue
(``u_queue.u_close``, read from its pointer and count), to the releases in
the slot pipeline (``s1_q``, ``s2_q`` and ``d_q`` of kind release) and to
the slots held by the harness's record builder. A free slot is free or
released in the table with nothing queued or in flight, unless it opens or
completes in this cycle or its release is on its way. An open slot is open
in the table, or closes in this cycle with its close record pushed. A queued
slot has exactly one close record in the queue, and a closed slot none while
the harness holds it once. The close records carry an L1ID of their own
slot, every slot tag that the table does not mark free is an L1ID of its
slot (``u_tag``) and of this chip, and the pointers of the close queue follow
its count. For the placements of two chips, the owner, remainder and slot
carried by every commit in the slot pipeline (``s1_q``, ``s2_q``, ``d_q``),
by each link's held fragment (``u_seq.hold_q``), parked entry (``u_park``)
and L with its pending writes (``u_seq.last_q``, ``last_own_q``) agree with its L1ID, and a
candidate of the vote (``u_seq.u_vote.cand_q``) is its link's held fragment.
The assembler's copy of the chip value (``chip_q``) equals the harness's from
the second cycle after reset, and the multiples of N of the oldest-slot
pointer (``u_oldest.multiple_q``) from the third. In the first two cycles no
slot is open and the pointer holds its reset value. The base case runs to
depth 10 so that it also holds the planted faults of
section 1.7, which show at cycles 7 and 9.

In the decision harness one allocation, the K-th since reset, is followed. K is
free, so the proof covers every allocation. Once the tracked allocation has
its output, a later one may be taken up, which lets a random run check many
allocations between resets. Allocations carry their own index as L1ID, so an
output word names the allocation it answers. Decisions take their fields
from the last notice or allocation of a handle, each field possibly spoiled,
so matching, stale, duplicate, unknown and wrong-node decisions all occur.
The mode, ``OVERDUE`` (0 or 1 time unit) and ``MAX_REASSIGN`` (0 to 3) are
taken in reset, and the proof changes them now and then with entries
outstanding. A reassignment is checked against the mode and limit of the
cycle in which it is decided, one cycle before it is reported. The
simulation holds the settings from reset, because its bound on the wait
assumes one overdue time. With ``OVERDUE`` at 0 an entry is overdue as soon
as the sweep reads it, so the sweep reassigns and forces entries within the
depth, and generations 4 to 7 stand for old generations. The cover job
``decide_cover`` shows that the harness reaches a reassignment with its
notice followed by a stale decision discarded (cycle 12), by a forced accept
(cycle 14) and by a decision forwarded by the new node (cycle 16).

A decision whose spoiled L1ID names an allocation not yet made carries an
old generation (4 to 7), because that allocation can come on the same handle
later, and a generation of it not yet announced would be a guess that no
node can make. A late notice of a handle's last allocation does not change
the harness's view of a new allocation of the handle in the same cycle.

The harness also holds invariants for an unbounded proof, read from the
table, the pipeline, the FIFOs and the overdue queue of ``lrb_decide``. They
are asserted in every decision job. The tracked allocation is held in
exactly one place from its allocation to its output, and in none before or
after: an allocation in the read or check stage (``read_q``, ``check_q``),
its entry in the table (``u_table_even`` and ``u_table_odd``, with the writes
of ``write_q`` in the cycle), or its word in the output FIFO (``u_out``) or
being pushed. Its entry carries the epoch, a generation equal to its
reassignment count and the node of its latest notice, the notices still to
come (``u_notice`` and the push of a reassignment) carry the generations
after the announced ones in order, and its queued words are earned. Every
entry, word and notice belongs to an allocation already made, and the free
handles (``u_handles``) are issued, unused and listed once.

The overdue queue (``u_queue``) has its pointers follow its count, and a
live slot (``live_q``) lies within the count from the head. A live slot
names an issued handle whose entry is in use and marked queued, and holds
the node and reassignment count of that entry (``handle_q``, ``data_q``).
An entry marked queued is also valid and due, and has exactly one live slot,
except in the cycle when a forwarded decision in the write stage frees it
and clears its slot. While a retry is issued (``u_sweep.retry_issued_q``)
exactly one sweep read in the read or check stage carries the retry flag, on
``retry_handle_q``, which is the queue head, and ``retry_live_q`` equals the
head's live bit. While the retry is live (``retry_live``) its entry is in use
and queued, with the node and count taken at issue (``retry_node_q``,
``retry_reassigns_q``). No retry is in the read or check stage while the
write stage reassigns or forces an entry. The reads in flight cover the
banks of their kind and name issued handles, the read data in the check
stage equal the table except where ``last_entry_q`` forwards, the writes
cover the own entry of their result, the output FIFO has room for every
operation in flight, the notice FIFO has room for the reassignment in the
write stage, and the settings stay within their ranges with the epoch taken
in reset. Decisions in flight for the tracked entry were matched when taken.

With these invariants the base case of the unbounded job (``scripts/formal
decide:prove``, k = 9) holds to depth 9, but its induction step is
undecided. With both Bitwuzla and Yices the step failed quickly from step 9
down to step 6 and was still solving step 5 after 11 minutes (Yices) and
17 minutes (Bitwuzla), at a load average of about 17. A run with k = 4
was still solving its step 0 after 4 minutes. The unbounded job is
therefore not in the default job list, and ``make formal`` runs the harness
in BMC mode to depth 14 (``decide_bmc``). Depth 14 holds both planted faults
of section 1.7, which show at cycles 8 and 9.

Closure and close order are proven in two parts. ``close_sweep`` runs the
sweep against a model of the assembler that keeps exactly the guarantees
proven by ``close_assembler``. In the model a slot opens and closes at any
time, and a close request has closed its slot 4 cycles later unless the slot
opened again in the last two of those cycles. The harness keeps its own
rounds of the slot count of cycles from reset. A round's reference time is
its first cycle, its start slot is the oldest slot offered in the cycle
before (or the last start when none is offered), and its close requests
leave 3 cycles behind its visits. A slot is due in a round when it is open
at the reference time and its age then has reached ``TIMEOUT``. The
invariants tie the sweep's stored open time to the cycles since the slot
opened (``u_timeout.now_q`` and the open-time array), the sweep's round
position, visit, pipeline slots, limits and read-back ages to the harness
rounds (``round_pos_q``, ``visit_q``, ``due_limit_q``, ``check_age_q``),
and state that an open slot without a close request is due exactly when its
age at the reference time has reached ``TIMEOUT``, lies ahead of the
requests when it is due, and was not due in the round before, while a slot
with a request closes within 4 cycles of it. Together the two jobs prove the
bound of section 5.4 for slots opened at any time. The order property is
stated against the oldest slot offered. Visit order from that slot is L1ID
order when the assembler's pointer lies at or behind every open slot of
this chip and within the slot count of them, which the assembler's wait
rule and the unit tests check and no proof covers.
``close_assembler`` also states that the pointer's L1ID (``u_oldest.l1id_q``)
lies N times its slot offset beyond the L1ID of its group's first slot
(``base_q``), which belongs to this chip once the pointer has been set, as it
is whenever a slot is open. The
harness ``lrb_fv_slots`` with ``CloseBound`` set also checks the whole bound
on the two units together in simulation (``fv_close``).

1.4 Bounded proofs
------------------

``pages_order`` is the one bounded proof. Its reach was measured with the
cover statements of its harness, run in cover mode to depth 14 outside
``make formal``. Within that depth ``pages_order`` takes all eight pages
(cycle 12, ``c_pages_exhausted``) and reads a chain to its end (cycle 11,
``c_chain_read``), but it cannot also drain the eight pages, which takes at
least eight more cycles of the chain walk.

The pages of a drained chain reused by a new one lie beyond depth 14 and
are covered by the counts of ``pages_counts``, which have no bound, and by
the simulation test ``fv_pages``.

The job ``slots_cover`` runs the model of ``slots_prove`` in cover mode, so
that a change of the RTL that no longer reaches a released slot opened and
closed again, or a slot opened and completed in one pass, fails the target.

Every dispatch of the tracked entry must end in its output or its next
reassignment within the overdue time plus 512 cycles (``SweepBound`` in the
harness). The figure is the sweep pass of section 8.3 of the interface
specification over 4 handles under a decision flood (260 cycles), an
allocation per handle, 16 cycles for each reassignment of the other three
entries at up to three each, 3 cycles for a pair both overdue and eight
outputs ahead in the output FIFO at up to three cycles each, rounded up. The
output, notice and reassignment readies are never low for more than two
cycles in a row, and cycles of a flush are not counted. This bound lies far
beyond the depth that a bounded proof reaches, so it is checked in simulation only
(``fv_decide``, longest wait 358 cycles over 20,000 cycles in
``make test T=fv_decide``).

1.5 Run time
------------

``make formal`` runs the jobs side by side, at most ``FORMAL_JOBS`` at once (4
by default, which leaves half of an 8-core machine to the rest of
``make ci``), longest first, each in ``build/formal/JOB``, and prints one line
per job with its engines, reach, wall time and CPU time, then the total wall
time. The CPU time is that of every process of the job, read by
``/usr/bin/time``. Every job runs one solver, except that a k-induction job
runs its base case and its induction step as two processes. A job that
fails, is undecided, crashes or passes the time limit of ``FORMAL_TIMEOUT``
seconds (1,800 by default) fails the target. A job listed in
``KNOWN_ISSUES.txt`` as ``test formal NAME: reason``, with NAME as printed,
still runs and is reported as KNOWN ISSUE, or KNOWN ISSUE NOW PASSES, and
does not fail the target.

On a machine with no other load each job takes about its CPU time, so the
longest job bounds the wall time of the target. No second engine is raced
beside smtbmc, so that each job leaves the other cores to the other jobs.

The last run of ``make formal``, within ``make ci`` in a clean clone with a
layout on the same machine, took 369 s of wall time and 926 s of CPU time,
and every job passed. ``decide_bmc`` was the longest job and set the wall
time. The job times of that run are listed below, except those of the three
jobs of the slot harness. These were run again after the harness took the
chip count (``scripts/formal slots:prove close:assembler`` and then
``scripts/formal slots:cover``, at most two jobs at once, at a load average
of about 17 from other work on the machine), and their rows give those
runs. The ``close_sweep`` row is from ``scripts/formal close:sweep`` run
alone on the harness with the close order properties. The full target was
not run again with them. The cover job takes
about 300 s of CPU time with two chips, against 181 s with one, so on a
loaded machine it can now set the wall time of the target.

.. list-table:: Job times (``make formal``)
   :header-rows: 1
   :widths: 24 24 26 26

   * - Job
     - Reach
     - Wall time
     - CPU time
   * - ``decide_bmc``
     - depth 14
     - 369 s
     - 368 s
   * - ``decide_cover``
     - cover, depth 17
     - 234 s
     - 233 s
   * - ``slots_cover``
     - cover, depth 17
     - 389 s
     - 300 s
   * - ``pages_order``
     - depth 14
     - 57 s
     - 56 s
   * - ``close_assembler``
     - unbounded (k = 8)
     - 167 s
     - 170 s
   * - ``slots_prove``
     - unbounded (k = 10)
     - 76 s
     - 94 s
   * - ``close_sweep``
     - unbounded (k = 10)
     - 484 s
     - 487 s
   * - ``pages_counts``
     - unbounded (k = 11)
     - 9 s
     - 16 s
   * - ``credit``
     - unbounded
     - 2 s
     - 1 s

1.6 Simulation of the properties
--------------------------------

The tests below run each harness with its concurrent assertions in the
simulator for 20,000 cycles. They are listed in ``dv/formal/tests.txt`` and
run in ``make test``. A check is counted for each tracked output, committed
chain, read beat or quiet cycle, opening and close, grant, or cycle with a
slot open.

.. list-table:: Simulation tests
   :header-rows: 1
   :widths: 20 30 50

   * - Test
     - Jobs
     - Harness
   * - ``fv_pages``
     - ``pages_counts``, ``pages_order``
     - ``lrb_fv_pages``
   * - ``fv_slots``
     - ``slots_prove``, ``slots_cover``
     - ``lrb_fv_slots``
   * - ``fv_decide``
     - ``decide_bmc``, ``decide_cover``
     - ``lrb_fv_decide``
   * - ``fv_credit``
     - ``credit``
     - ``lrb_fv_credit``
   * - ``fv_close``
     - ``close_assembler``
     - ``lrb_fv_slots`` with ``CloseBound`` set, with the whole bound
   * - ``fv_sweep``
     - ``close_sweep``
     - ``lrb_fv_close``

In simulation ``TIMEOUT`` is drawn from the slot count to the slot count plus
255, so that slots time out between resets.

1.7 Planted faults
------------------

Each job was run by SymbiYosys on a copy of the RTL of this release with
one line changed, to show that it can fail. The copies are not kept. The
faults and the results are listed below, with the cycle of the
counterexample. The rows of ``decide_bmc`` were run in BMC mode to depth
10, and the two rows of ``slots_prove`` for several chips in BMC mode to depth
12.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 14 20 40 26

   * - Job
     - File
     - Change
     - Result
   * - ``credit``
     - ``lrb_dispatch.sv``
     - A node is eligible up to and including its credit limit
     - ``f_grant_within_credit`` fails, cycle 7
   * - ``credit``
     - ``lrb_dispatch.sv``
     - A returned credit leaves the outstanding count unchanged
     - ``f_count_agrees`` fails, cycle 9
   * - ``pages_counts``
     - ``lrb_page_free.sv``
     - A returned page adds two to the free count
     - ``f_all_counted`` and ``f_free_list_agrees`` fail in the base case,
       cycle 10
   * - ``pages_counts``
     - ``lrb_page_free.sv``
     - The counter of never-used pages does not advance
     - ``f_free_list_agrees`` fails, cycle 3
   * - ``pages_order``
     - ``lrb_page_free.sv``
     - The counter of never-used pages does not advance
     - ``f_head_exclusive`` fails, cycle 7
   * - ``pages_order``
     - ``lrb_page_free.sv``
     - A returned page adds two to the free count
     - passes to depth 14, as expected, because the order properties
       do not read the free count
   * - ``slots_prove``
     - ``lrb_assemble_rules.sv``
     - A close request closes a slot in any state but queued
     - ``f_life_agrees`` fails in the base case, cycle 7
   * - ``slots_prove``
     - ``lrb_assemble_rules.sv``
     - A close record takes the L1ID of the request instead of the slot tag
     - ``f_push_agrees`` fails in the base case, cycle 9
   * - ``slots_prove``
     - ``lrb_assemble_rules.sv``
     - A placement of the other chip follows the slot rules as one of this
       chip
     - ``f_foreign_untouched`` fails, cycle 6
   * - ``slots_prove``
     - ``lrb_assemble_pkg.sv``
     - The slot of L + 1 does not step when the remainder returns to 0
     - ``f_own_agrees`` fails, cycle 11
   * - ``close_sweep``
     - ``lrb_timeout.sv``
     - A slot is taken as overdue 24 cycles late
     - The induction step fails at ``f_age_follows`` and ``f_due_met``. The
       base case holds to depth 10, where no slot is yet overdue
   * - ``close_assembler``
     - ``lrb_assemble_rules.sv``
     - A closing slot is written back as open
     - ``f_open_rise`` fails, cycle 7
   * - ``decide_bmc``
     - ``lrb_decide.sv``
     - The L1ID is left out of the decision match
     - ``f_out_earned`` and ``f_words_agree`` fail, cycle 8
   * - ``decide_bmc``
     - ``lrb_decide.sv``
     - A retry moves an entry whose count equals ``MAX_REASSIGN``
     - ``f_moves_limited`` fails, cycle 9

1.8 Limits
----------

Exclusive ownership of pages and the data of reads are proven to depth 14
only. Their unbounded proof would need invariants over the free-list ring and
the next-pointer chains.

The decision properties of ``decide_bmc`` are proven to depth 14 only,
because the induction step of ``decide_prove`` is undecided on the decision
sweep with its overdue queue (section 1.3).

Close order is proven against the oldest slot that the assembler offers.
That this visit order is L1ID order rests on the assembler's oldest-open
pointer, which no proof covers, and is checked in simulation by the tests of
section 17.

The page harness leaves ``hold_due_i`` of the page buffer at its default of
zero and ``commit_wait_o`` open, so the wait of a tail behind a held fragment
of the assembler is not part of the page proofs.

The slot harness takes N as 1 or 2 only. A count that is not a power of two,
with its restart of the quotient at the 2^32 wrap, and the remainder and
quotient of the link receiver are not part of the proofs. The harness
computes ownership in place of the receiver. A placement of the other chip
is checked to push its own chain to the free queue of the assembler, and
the queue's output is not followed further.

The harnesses see ports and the internal signals named above. A page that
is held by a chain but never read is checked by the counts and by its head,
not by its tag. The slot proof observes an opening in one pass at the close
queue of the assembler, so it relies on that queue's push and not on a port.

That every dispatched record gets its decision within the stated bound is
checked in simulation only. The bound of 512 cycles lies far beyond any depth
that a bounded proof of the decision harness reaches. ``decide_bmc`` takes
369 s to depth 14 (section 1.5), while one reassignment followed by a
forwarded decision already takes 16 cycles (``decide_cover``), and the
longest sequence has three reassignments and a forced accept. An unbounded
proof would need, on top of the invariants of section 1.3, a
ranking invariant that bounds the cycles still to wait by the sweep lag
(``u_sweep.lag_q``), the sweep position (``u_sweep.next_q``) against the
tracked handle, the pending retry and the output FIFO count, and such an
invariant has not been written.

2 Line and branch coverage
==========================

2.1 Measurement
---------------

``make coverage`` runs every test of ``dv/**/tests.txt`` in Verilator with
line and branch points and the cover properties of the testbench, then merges
and judges the data (``scripts/coverage``). Each test writes its own
``coverage.dat``, and ``verilator_coverage`` merges them into
``build/coverage/merged.dat``. A point is counted once per source position,
so the builds, configurations and instances that reach one line add up. Only
the files of ``rtl/`` are counted. The testbench is built without line and
branch points (``dv/coverage/testbench_off.vlt``), and its cover properties
are kept.

A line point is one statement block as Verilator instruments it, and a
branch point is one arm of an ``if``, a ``case`` or a conditional operator.
Toggle coverage is not measured.

The target passes only when all of the following hold:

* Every test passes. A test listed in ``KNOWN_ISSUES.txt`` may fail, and its
  data is then left out.
* Every test that passed has left its coverage data.
* Line points and branch points are each at least 90 % covered.
* Every exclusion matches at least one point, and its text is still on its
  line.
* Every cover point of section 2.5 is hit by its own test. A cover point
  whose test is listed in ``KNOWN_ISSUES.txt`` and failed or is missing is
  reported as a known issue instead.

The target writes ``report.txt`` (per-file figures, exclusions, cover points
and times), ``uncovered.txt`` (every point not reached) and ``annotated/``
(the RTL annotated with counts) in ``build/coverage``.

2.2 Builds
----------

Verilator builds each testbench once per file list and top module, and the
tests of that pair share the binary. The builds are started before any test,
the largest sources first. The top-level testbenches (``lrb_tb_top`` and the
three performance benches) are built with tasks and functions out of line
(``-fno-inline-funcs``). Inlined, every test task of ``lrb_tb_top`` lands in
one coroutine of about 175,000 lines of C++, which takes the compiler more
than half an hour. Out of line, the largest function is the coverage set-up of about
18,000 lines, and the files compile in parallel.
The unit testbenches stay inlined, because out of line Verilator refuses the
mix of blocking and non-blocking assignments to one variable that some of
them use. The assembler's unit testbench inlines into one coroutine of about
232,000 lines, so its three builds are compiled without optimization
(``-O0``). They take 2 minutes of processor time, and their 60 tests ran for
3.5 minutes in all in the run of section 2.6, the longest for 76 seconds.
Every other build compiles at Verilator's default optimization (``-Os``).

The build times of the three ``lrb_tb_top`` builds with coverage are listed
below, each measured alone at four compile jobs while other work loaded the
machine (load average 15 to 27 on 8 cores). Processor time is the better
guide, because wall time grew with the load.

.. list-table:: Verilator builds of ``lrb_tb_top`` with coverage
   :header-rows: 1
   :widths: 40 30 30

   * - File list
     - Processor time
     - Wall time
   * - ``dv/tb/tb_reduced.f``
     - 131 s
     - 2.4 min
   * - ``dv/tb/tb_d.f``
     - 207 s
     - 4.3 min
   * - ``dv/tb/tb_r.f`` (three jobs)
     - 336 s
     - 14.2 min

2.3 Exclusions
--------------

Points that no legal stimulus reaches are listed in
``dv/coverage/exclusions.txt``, one line each with the file, the line or
line range, the kind of point, a text that must appear on the first line and
the reason. The three exclusions are the default arms of full ``case``
statements over two-bit states (``lrb_assemble_table``, ``lrb_flush``,
``lrb_record``). One of them is in assertion-only code.

2.4 Results
-----------

The figures below were measured by ``make coverage`` (``scripts/coverage``)
over all 298 tests of ``dv/**/tests.txt`` of release 1.0, the top-level tests
of RoIB-D and RoIB-R at full size included, in a clean clone under ``make
ci``. On the present sources the same target covered 842 of 848 line
points (99.3 %) and 1,277 of 1,291 branch points (98.9 %) over 458 tests,
with the 34 system tests left out (``KNOWN_ISSUES.txt``), and every cover
point was hit. The files below 100 % are listed for release 1.0. On the
present sources they are the same files, with
``lrb_assemble_seq.sv`` at 78 of 79 line and 109 of 110 branch points and
``lrb_link_rx.sv`` at 58 of 59 line and 90 of 90 branch points.

.. list-table:: Line and branch coverage of the RTL
   :header-rows: 1
   :widths: 30 20 20 30

   * - Points
     - Covered
     - Total
     - Coverage
   * - Line
     - 786
     - 792
     - 99.2 % (target 90 %)
   * - Branch
     - 1,202
     - 1,216
     - 98.9 % (target 90 %)

Every file of ``rtl/`` reaches 100 % except the ones below.

.. list-table:: Files below 100 %
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Line points
     - Branch points
     - Total
   * - ``lrb_assemble_seq.sv``
     - 69 of 70
     - 73 of 74
     - 98.6 %
   * - ``lrb_flush.sv``
     - 7 of 7
     - 9 of 10
     - 94.1 %
   * - ``lrb_link_rx.sv``
     - 54 of 55
     - 84 of 84
     - 99.3 %
   * - ``lrb_ram_1r1w.sv``
     - 10 of 14
     - 6 of 14
     - 57.1 %
   * - ``lrb_robreq_map.sv``
     - 21 of 21
     - 35 of 36
     - 98.2 %
   * - ``lrb_robreq_regs.sv``
     - 49 of 49
     - 83 of 86
     - 97.8 %

The points not reached are the byte-strobe arms of the request-builder
registers, one wrap case of the request map, two rare arms of the L1ID
sequence tracker, one arm of the flush sequence and one arm of the link
receiver's trailer handling. The points missed in ``lrb_ram_1r1w.sv`` are
those of the two constant functions that size the wrapper's macro form,
which are evaluated when the design is elaborated and never run in
simulation. They are not excluded.

2.5 Cover points
----------------

The cases of the test plan and of the design review are watched by the cover
properties of ``dv/coverage/lrb_cov_top.sv``, which is bound into ``lrb_top``
in every top-level build of the testbench and observes signals of the
design. Each case, its cover point, the test that must hit it and the hits
seen in that test are listed below (``dv/coverage/cover_points.txt``,
``make coverage``). The first six rows are the corner cases of the test plan.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 34 30 22 14

   * - Case
     - Cover point
     - Test
     - Hits
   * - A fragment for an event just timed out
     - ``cover_late_after_timeout``
     - ``top_errors``
     - 2
   * - A decision from a reassigned dead node
     - ``cover_stale_from_dead_node``
     - ``top_node_death``
     - 4
   * - Pages exhausted with every slot partial
     - ``cover_pages_out_all_slots_partial``
     - ``top_pages_exhausted``
     - 281
   * - An empty fragment back-to-back with a 63-word one
     - ``cover_empty_then_max_fragment``
     - ``top_empty_then_max``
     - 3
   * - A link masked in the middle of a fragment
     - ``cover_link_masked_in_fragment``
     - ``top_link_masked``
     - 1
   * - L1ID wraparound
     - ``cover_l1id_wrap``
     - ``top_l1id_wrap``
     - 1
   * - Decision flood: the sweep takes a cycle from a presented decision (row 16)
     - ``cover_decision_flood``
     - ``top_decision_flood``
     - 218,019
   * - Sixteen first L1IDs after a flush: every link's first L1ID differs and every first fragment is placed (row 24)
     - ``cover_vote_sixteen_first``
     - ``top_vote_sixteen``
     - 61,245
   * - A reassignment takes its new node's last credit (row 17)
     - ``cover_reassign_last_credit``
     - ``top_hold_dispatch``
     - 8
   * - A fragment held behind L is dropped ``TIMEOUT`` cycles after it was
       held (row 21)
     - ``cover_fragment_behind_last``
     - ``top_seq_behind_last``
     - 1
   * - A server table write pending while the walk holds an event under a
       held request stream
     - ``cover_server_write_stalled``
     - ``top_req_table_writes``
     - 1,973

2.6 Run time
------------

``make coverage`` at 4 jobs, from an empty build folder, took 42.4 minutes of
wall time for its builds and test runs (``make ci JOBS=4`` in a clean clone,
with a layout and other simulations loading the same 8-core machine). The 39
Verilator builds took 70.6 minutes in all, the longest being the RoIB-R
top-level testbench at 4.3 minutes.

3 Decision forwarding under load
================================

3.1 Stimulus
------------

The throughput runs of ``make test`` end before their 10 ms decisions
return. The tests below run the same input pattern in ``lrb_tb_top``, where
the reference model checks every record, request and decision, with nodes
that answer within microseconds instead. Events arrive with exponential
spacing at one million per second on every link, with 8 to 48 data words
and 2 status words per fragment and a skew of up to 20 us per link. Every
node is enabled at weight 1 with 64 credits, as in the throughput runs.

The node latency is drawn uniformly from 20 to 200 us (9,600 to 96,000
cycles). At one million events per second this keeps about 110 decisions
outstanding, and their answers come back out of dispatch order while
records leave at the full rate. The
latency stays far below ``OVERDUE`` (about 50 ms at reset), so no answer
meets the sweep, and a run of 3,000 events returns all but the last few
percent of its decisions before its last record has left.

The flood tests let the nodes answer at once but hold their answers back for
50 to 400 us at a time and then present them back to back, so that the
decision input is valid in every cycle until the held answers are taken.
The record stream's TREADY is random in these tests.

``top_fwd_handle_reuse`` issues every handle of the full-size table at
least twice. Its events have one data word on two links and arrive as fast
as the links carry them, about one every 14 cycles, and records are picked
at most once every 22 cycles (interface specification section 7.2). Every
node answers after a fixed 400,000 cycles, which is longer than the 16,384
records take to fill the table, so the table is full before the first answer
returns. From then
on each answer frees one entry and a waiting record takes it, whatever order
the free list keeps. The test sends 33,792 events, 1,024 more than twice the
table, so that every handle of the first round is freed while records still
wait.

The tests are listed below. Each runs 3,000 events, except
``top_fwd_load_r``, which runs 2,000 so that its run under ``make coverage``
stays well inside the limit of 1,200 s per test, and
``top_fwd_handle_reuse``.

.. list-table:: Forwarding tests
   :header-rows: 1
   :widths: 26 14 30 30

   * - Test
     - Build
     - Node answers
     - Streams
   * - ``top_fwd_load``
     - RoIB-D
     - 20 to 200 us
     - Records always ready, decisions out ready at random in 80 % of
       cycles
   * - ``top_fwd_load_r``
     - RoIB-R
     - 20 to 200 us
     - As ``top_fwd_load``, every data word an RoI word, 13 to 20 ROBs per
       RoI and 12 ROBs per server, requests always ready
   * - ``top_fwd_flood``
     - RoIB-D
     - At once, held for 50 to 400 us
     - Records ready at random in 50 to 90 % of cycles, decisions out
       always ready
   * - ``top_fwd_flood_reduced``
     - Reduced RoIB-D
     - At once, held for 50 to 400 us
     - As ``top_fwd_flood``, with 16 nodes and 1,024 handles, so that
       freed handles are issued again under the flood
   * - ``top_fwd_handle_reuse``
     - RoIB-D
     - 400,000 cycles, fixed
     - Records and decisions out always ready, table full from the first
       answer on

3.2 Checks
----------

Besides the checks of the reference model, each test judges the points
below at its end, after the nodes have been drained. The model predicts
every forwarded decision from the accepted input word and its decision
entry (L1ID, handle, node, generation, epoch, decision bits, forced clear)
and requires the decisions to leave in the order they were accepted.

.. list-table:: Checks of the forwarding tests
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Limit
   * - Decisions out per record, counted by L1ID
     - Exactly one for every record, none for any other L1ID
   * - Decision bits of each forwarded decision against those the node
       sent for that L1ID
     - Equal
   * - Decisions accepted and forwarded
     - One of each per record, no forced accept and no notice
   * - Decisions forwarded within 2,048 cycles of a record beat
     - More than zero and at least 75 % of the records
   * - Decision entries in use at the peak, from the model
     - At least 50
   * - Every run of TREADY low on the decision input
     - 6 + a cycles with no output beat held, 7 + a + h otherwise
   * - Decisions accepted in every window of V valid cycles with no output
       beat held
     - At least (V - a - 10) / 3
   * - BUSY during the load tests
     - Never asserted
   * - Longest run of valid cycles on the decision input in the flood
       tests
     - At least 256 cycles

   * - Issues of each handle, from the handle field of the record headers,
       in ``top_fwd_handle_reuse``
     - At least two, with all 16,384 entries in use at the peak

The two limits on acceptance are the bounds of section 8.5 of the interface
specification, which hold outside a flush. They are judged in the four
tests of the table above, which never fill the decision table, and not in
``top_fwd_handle_reuse``, whose table is full while records wait. In them, h is the number of
cycles in which the decision output held a presented beat, counted over the
run and the cycle before it, and a is the number of allocations over the
same cycles. Allocations are not seen at the ports, so a is taken as the
most that sections 7.2 and 8.5 allow while the table has a free entry, one
every G + R + 1 cycles (22 at full size and 7 in the reduced build, which
has 16 nodes). A window of valid cycles is judged only when the
output took every beat over it and the cycle before it, and the tests
assert that no entry fell overdue, so no retry entered the table pipeline.
Every run and every window is judged while the test runs, and the longest
run and the least margin of any window are reported. In a copy with the
limits tightened to a for a run of TREADY low and to (V - a) / 3 for a
window, ``top_fwd_flood`` failed 500 of its 514 runs and 493 windows
(``scripts/run_tests`` on the copy), so both checks can fail at this
spacing.

3.3 Results
-----------

The figures below were measured by ``make test`` on the simulator, two
tests at a time, while the machine carried other work (load average 20 to
29 on 8 cores). The run times under ``make coverage`` in Verilator are
those of the run of section 2.6, with the same stimulus. The Verilator builds with coverage took 353 s for
``dv/tb/tb_d.f``, 400 s for ``dv/tb/tb_r.f`` and 244 s for
``dv/tb/tb_reduced.f``, two at a time. These four tests are the longest
runs of ``make coverage``.

.. list-table:: Results of the forwarding tests
   :header-rows: 1
   :widths: 22 16 12 12 12 13 13

   * - Test
     - Forwarded while records flowed
     - Peak entries in use
     - Accepted of valid cycles
     - Longest run of TREADY low
     - Run time, ``make test``
     - Run time, ``make coverage``
   * - ``top_fwd_load``
     - 2,844 of 3,000 (94.8 %)
     - 138
     - 100 %
     - none
     - 171 s
     - 628 s
   * - ``top_fwd_load_r``
     - 1,874 of 2,000 (93.7 %)
     - 131
     - 100 %
     - none
     - 153 s
     - 455 s
   * - ``top_fwd_flood``
     - 2,858 of 3,000 (95.3 %)
     - 388
     - 79.3 %
     - 3 cycles
     - 127 s
     - 471 s
   * - ``top_fwd_flood_reduced``
     - 3,000 of 3,000 (100 %)
     - 360
     - 80.6 %
     - 2 cycles
     - 70 s
     - 306 s
   * - ``top_fwd_handle_reuse``
     - 17,553 of 33,792 (51.9 %), not judged
     - 16,384
     - 100 %
     - none
     - 140 s
     - not run

No test forced a decision or sent a notice. BUSY and XOFF never rose in the
first four, while in ``top_fwd_handle_reuse`` the full table raised BUSY in
389,480 of 914,462 cycles and XOFF on 15.2 % of link cycles. Because ties of
load go to the lowest node number, records reached 139 and 132 of the 256
nodes in the load tests and every node in the other tests.
``top_fwd_handle_reuse`` took 258 s in Verilator without coverage (``make
test SIM=verilator``, its build reused). ``top_fwd_load_r`` checked 340,390
requests against the request model. The
longest runs of valid cycles on the decision input were 660 cycles in
``top_fwd_flood`` and 563 in ``top_fwd_flood_reduced``, and every run of
TREADY low in them met 6 + a with no output beat held. In
``top_fwd_handle_reuse`` the table was full from the first answer on, and
each of the 16,384 handles was issued at least twice.

4 Register wait states
======================

The wait states of interface specification section 13.2 are measured in the
tests below. The APB BFM times every transfer from its first access cycle,
and a test fails when a transfer exceeds its bound. The case of each test
and the worst figures seen are listed below (``make test``).

.. list-table:: Register wait state tests
   :header-rows: 1
   :widths: 22 38 22 18

   * - Test
     - Case
     - Worst seen
     - Bound
   * - ``top_regbound_tables`` (RoIB-R)
     - Request stream held for 100,000 cycles with records in flight. The
       server spans of the first and last piece of every record owed
       requests are written, map entries in use are written, and both
       tables are read back. After the release every request is checked
       against the reference model with its table version
     - Server write 6, server read 4, map write 3, map read 4, window
       register 2
     - 6, 4, 3, 4, 2
   * - ``top_regbound_node_read`` (RoIB-D)
     - Every node reported during the clearing pass after a flush, then a
       counter read under one report per cycle for the other 255 nodes, at
       24 offsets of the read against the reports
     - 256
     - 260
   * - ``top_regbound_clear`` (RoIB-R)
     - Counter read in the first active cycle after a pin reset and after a
       flush, with every node reported twice in a row during the pass.
       ``TABLE_DATA`` in the table clear pass after a pin reset
     - Read ended 505 cycles after the first active cycle. Map read 4,088,
       server write 4,090
     - 776 cycles, 4,100
   * - ``top_regbound_held`` (RoIB-D)
     - Record, monitor and decision streams held with records in flight,
       every register group accessed, ``CTRL.FLUSH`` written
     - Reads 1, writes 0, counter reads 4
     - 1, 0, 260

Two faults were planted in a copy of ``lrb_robreq_regs``: the walk reading
the newest server entry instead of the one in use, and the version switch
made without waiting for the walk, with its assertion taken out. The
reference model failed ``top_regbound_tables`` on each (``make test`` on the
copy).

5 Decision sweep pass time
==========================

The pass time of the decision sweep is measured at 16,384 entries against the
requirement of 16,320 cycles (34 us). A pass is timed between two pulses of
``pass_start`` in ``lrb_decide`` (``u_decide.pass_start``), which marks the
read of handle pair 0, and only once every handle has been issued. Every pass
timed in a test must stay at or below 16,320 cycles, and a test that times
fewer passes than it needs fails. The unit tests run the decision table with
the dispatcher at 256 nodes and check every output against the unit
testbench's own model. Each also checks the bound of section 8.4 of the
interface specification for every reassignment and forced accept, counting
the decisions forwarded on overdue entries as entries that left the queue.
The top-level tests check records, notices and forced accepts against the
reference model.

The loads and the longest pass measured by ``make test`` are listed below.

.. list-table:: Sweep pass time at 16,384 entries
   :header-rows: 1

   * - Test
     - Load
     - Longest pass (cycles)
   * - ``decide_sweep_all_overdue``
     - Table full, every node at its credit limit, every entry overdue at
       once, each forced accept kills its node
     - 9,558
   * - ``decide_sweep_all_overdue_held``
     - The same with notice room held off
     - 9,558
   * - ``decide_sweep_all_overdue_force``
     - The same in force-accept mode, a retry every three cycles
     - 12,288
   * - ``decide_sweep_all_overdue_force_held``
     - The same with notice room held off and the decision output taking
       half its beats
     - 12,288
   * - ``decide_sweep_dead_eight``
     - Eight nodes of 64 credits die, their 512 events move
     - 8,261
   * - ``decide_sweep_dead_eight_held``
     - The same with notice room held off for two passes
     - 12,288
   * - ``decide_sweep_flood_full``
     - Decision input valid in every cycle, one record per 480 cycles, 256
       overdue entries
     - 12,314
   * - ``decide_sweep_flood_full_held``
     - The same with notice room held off
     - 12,288
   * - ``top_sweep_all_overdue``
     - 16,384 events of two one-word fragments, table full, every node
       silent, every entry overdue at once
     - 9,558
   * - ``top_sweep_dead_eight_held``
     - Eight silent nodes of 64 credits, record stream held for two passes
     - 12,288
   * - ``top_sweep_force_all_overdue``
     - As ``top_sweep_all_overdue``, in force-accept mode
     - 12,288

In force-accept mode a retry needs no candidates and enters every three
cycles, so ``top_sweep_force_all_overdue`` gives the sweep the fewest reads
of any load without decisions. It forced the 16,384 entries in 49,219
cycles and timed three passes.

``decide_sweep_all_overdue_force`` also requires its longest pass to lie
within four cycles of the 3N / 4 of the specification's pass table, and it
took 12,288 cycles. Held, the decision output took a random half of its beats,
which still left room for a forced accept every three cycles.

``decide_sweep_overdue_max`` moves the decision clock of the unit (the flop
``clock_q``) ahead, so that entries reach age 4,094 with ``OVERDUE`` at 4,095
and, in a second step, fall overdue across the wrap of the clock. Every such
entry must be forced within one pass and 512 cycles of its age reaching
``OVERDUE``. The first two top-level tests took about one minute each in
the default simulator and about 4.3 minutes each in Verilator, its build
included (``make test SIM=verilator``), on a shared machine.
``top_sweep_force_all_overdue`` took 49 s and 368 s, its build included.

6 Assertions
============

6.1 Top-level interface
-----------------------

The interface rules of the block are asserted at the end of ``lrb_top`` and
run in every top-level test of ``make test``, in both simulators. The stream
and bus rules are those of AMBA AXI4-Stream and AMBA APB4. The datapath is
taken to be in reset while ``STATUS`` bit 1 reads one. Rules on inputs check
the testbench, and a failure of one of them is a fault of the testbench.
Every top-level test starts ``lrb_top`` from random two-state values except
``top_log_dofl_codes``, which runs it in four states, so that the checks of
known outputs can see an unknown value. The assertions are listed below.

.. list-table:: Top-level assertions
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``a_pin_reset_quiet``
     - In the pin reset and the two cycles after ``rst_ni`` rises, every
       output TVALID and the decision input TREADY are low, XOFF is high on
       every link and BUSY is high
   * - ``a_dp_reset_quiet``
     - The same while the datapath is in reset, after a flush included
   * - ``a_registers_leave_first``
     - While the register block is in reset, the datapath reset is asserted
       and ``STATUS`` bit 1 reads one, so the datapath never leaves the pin
       reset before the registers
   * - ``a_flush_packets_closed``
     - The datapath enters the reset of a flush with no record, copy or
       request packet open
   * - ``a_xoff_busy_known``, ``a_controls_known``
     - XOFF and BUSY are known in reset, and every valid, ready, PREADY and
       PSLVERR is known after it, as are TLAST, TKEEP, TDEST and the
       decision word with their TVALID
   * - ``a_rec_*``, ``a_mon_*``, ``a_req_*``, ``a_dec_out_*``
     - Once TVALID is high it stays high until TREADY, and the payload with
       TKEEP, TLAST and TDEST stays stable
   * - ``a_dec_in_*``
     - The nodes hold TVALID and the decision word until TREADY and keep
       TVALID low in the pin reset
   * - ``a_apb_ready_in_access``, ``a_apb_error_with_ready``,
       ``a_apb_read_data_known``
     - PREADY only in an access phase, PSLVERR only with PREADY, and known
       PRDATA on every read completed without PSLVERR
   * - ``a_apb_enable_in_transfer``, ``a_apb_setup_first``,
       ``a_apb_access_follows``, ``a_apb_request_stable``,
       ``a_apb_enable_drops``, ``a_apb_request_known``
     - The testbench starts each transfer with a setup phase, holds the
       access phase and its address, direction, data, strobes and protection
       until PREADY, and drops PENABLE after it

6.2 Assembler stages
--------------------

The issue, slot-rule and L1ID compare stages of ``lrb_assemble`` assert their
own contracts. Each property of the issue and slot-rule stages is written
once as a boolean and asserted twice, as a clocked ``assert property`` of
that one expression under ``FORMAL`` and as a concurrent assertion
otherwise, so ``slots_prove`` and ``close_assembler`` also prove them. The
checks of the compare stage run in simulation only. The contracts are listed
below.

.. list-table:: Assembler assertions
   :header-rows: 1
   :widths: 24 76

   * - Stage
     - Contract
   * - ``lrb_assemble_issue``
     - At most one request is taken per cycle, in the order close, release,
       parked commit, held fragment, new commit. A fragment is issued only
       with room in the free queue, as one commit of its own link, L1ID and
       slot. Nothing is taken while the unit is inactive or in reset
   * - ``lrb_assemble_rules``
     - A fragment judged by the slot rules is placed, dropped as a duplicate
       or late, or waits, and exactly one of these. A slot opens only when
       free or released with an older tag, a fragment joins only an open slot
       of its own L1ID, and a fragment for a closed event is late. Error
       flags come only with a placement, pages are freed exactly for a
       dropped fragment that holds some, and a slot closes exactly when it is
       complete or closed by its timeout. Nothing is written in reset
   * - ``lrb_assemble_seq_cmp``
     - At most one of same, next and ahead holds against L. The window tests
       agree with plain subtraction in both directions, so each is
       symmetric, and newer is an order that never holds both ways. G, and
       the value G had before its last ECR step, are newer than L exactly
       when serial subtraction says so (``a_cmp_past``). When E is the first
       L1ID after the ECR from L, the flags of an incoming and a held
       L1ID equal to E + 1, and of E inside the window around G, agree with
       direct compares (``a_cmp_ecr_next``)

6.3 Error log codes
-------------------

``top_log_dofl_codes`` makes a fragment refused a page, by setting the
reserve to the whole store and one event and sending a link two events
ahead of the others, and fragments with DOFL in their own first status word,
with data first and with status first. Each log entry's code, link and L1ID
is compared with the reference model, which predicts ``DOFL`` (0x19) for the
refused fragments and ``DOFL_STATUS`` (0x1E) for the others.

7 Window edges and error-log order
==================================

7.1 Window edges and queued slots
---------------------------------

The assembler testbench judges every decision against its own model of the
sequence and slot rules of interface specification section 5, whose window
is computed by plain subtraction. Three scenarios drive the edges that no
other scenario reached. Each runs at the reduced size and again at full size
(the second name) or the formal size.

.. list-table:: Window edge scenarios
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``assemble_seq_window_edge``, ``assemble_seq_window_edge16``
     - Fresh links send G plus the slot count and G minus the slot count,
       which must wait for the vote and be dropped when they lapse, and G
       plus or minus one less, which must be placed at once
   * - ``assemble_seq_window_ecr``, ``assemble_seq_window_ecr16``
     - Fresh links send the first L1ID of the next ECR block past its first
       slot count and one deep inside that block, which must be dropped, and
       the last L1ID of the first slot count, which must be placed and move G
   * - ``assemble_queued_wait``, ``assemble_queued_wait_formal``
     - Every slot is closed complete while the record builder takes none.
       An event a slot count newer than the oldest must wait on every link
       until the slot of the oldest is released, and then leave complete
       after the others

The three faults below were applied to copies of the RTL by hand and are
rows M41 to M43 of ``dv/mutants/table.tsv``. Each was killed by the model's
checks of the tests named in its row (``scripts/run_mutants M41 M42 M43``),
while ``assemble_seq_outside``, ``assemble_seq_two_ecr``, ``assemble_ecr128``,
``assemble_seq_lost_ecr`` and ``assemble_random_reduced`` passed on each of
the three copies.

.. list-table:: Faults at the window edges
   :header-rows: 1
   :widths: 12 28 60

   * - Row
     - Unit
     - Fault
   * - M41
     - ``lrb_assemble_seq_cmp``
     - An L1ID exactly the slot count above a reference is taken as inside
       its window
   * - M42
     - ``lrb_assemble_seq_cmp``
     - Any L1ID of the next ECR block is taken as its start
   * - M43
     - ``lrb_assemble_rules``
     - A fragment opens a slot still queued with an older tag

7.2 Unit reports to the error log
---------------------------------

The link receiver and record builder benches check the report port of their
unit in every test. The link receiver model expects a ``GARBAGE`` report for
the first word of each run discarded while hunting, a ``SHORT`` report for a
fragment of fewer than five stored words and a ``FIFO_FULL`` report for the
first word of a fragment lost to a full FIFO, each with the L1ID of the last
stored header (zero after reset), in word order and within four cycles of
its word. The record builder model expects one report per record, in record
order and within two cycles of the record's event output, with its L1ID,
node, TOUT bit, missing links and the BCMM links of the majority rule of
interface specification section 6.3. Both benches showed their reports two
cycles after the word and in the cycle of the record event (``make test``).

7.3 Order of the error log
--------------------------

``top_log_order`` drives all sixteen links directly, each starting within
three cycles of the others, with garbage, short fragments, header faults and
BCID faults, and unknown decisions in between. The links, the assembler, the
record builder and the decision table then report in the same and adjacent
cycles. The log is popped in six spells, each after the block is quiet.

The entries of each spell are grouped into reports by source and time, and
the round robin of interface specification section 14.3 is replayed over
these reports, starting from source 0 after the pin reset and from the last
source served before the spell. A report takes part in the turn from the
second cycle after its time, and no cycle passes between two reports, as
section 14.3 states. The test fails at the first report served out of that
turn. ``top_log_codes`` and the first burst of ``top_log_overflow`` replay
their log in the same way.

Of the 598 reports replayed, 320 shared their cycle with a report of another
source (116 of them with the assembler, the record builder or the decision
table), 340 choices were made among several waiting reports, and 167
reports were passed by a newer one (``make test``). A copy of the RTL with
the fault of row M35 (``lrb_errlog``) failed every spell of ``top_log_order``
and passed ``top_log_codes``.

8 Request builder drain
=======================

8.1 Checks
----------

The drain bound of interface specification section 9.7 is checked for every
record by the unit testbench of the request builder
(``dv/unit/robreq/lrb_robreq_tb.sv``), with the request stream ready in
every cycle. The testbench forms each term itself. The mapping cycles and the
mapping lag come from the record beats that it builds, and the requests, the
visited words and the walk cycles from its own request model of the tables
and registers that it wrote. It takes L(r) and the cycle of every accepted
request from its record driver and its request sink, evaluates T(r) and X(r)
in record order, and fails a record whose last request is accepted after
X(r). No term is read from the design. The recursion starts again at every
record whose first beat is accepted after X of the record before it.

The two scenarios are listed below.

.. list-table:: Drain bound scenarios
   :header-rows: 1
   :widths: 24 76

   * - Scenario
     - Load
   * - ``robreq_throughput``
     - 300 records at exponential spacing with a mean of 480 cycles, 16
       links, 8 to 48 data words per fragment, every data word an RoI word,
       13 to 24 ROBs per map entry and 12 ROBs per server. The record stream
       is valid whenever a beat is queued
   * - ``robreq_drain``
     - Eight phases of 30 records, queued back to back in even phases and
       up to 800 cycles apart in odd ones. The phases rotate through four
       server tables: spans of 2 to 12 ROBs, with map entries of 40 to 127
       ROBs and at most 6 data words per fragment, so that the walk limits
       the drain, then spans of random length up to 64, broken tables with
       long spans and servers on several spans, and spans of 20 to 64 ROBs,
       these three with 0 to 30 ROBs per map entry and 0 to 48 data words.
       Fragments carry 0 to 2 status words before or after the data, so
       beats hold one to four RoI words. Each phase draws the ROB space
       below 2,048 with a chance of one in three, ``ROI_LIMIT`` from 1 to
       40 with one in four, and a record stream valid in 40 to 99 % of
       cycles with one in two

8.2 Results
-----------

``robreq_throughput`` runs at ten seeds, one line of
``dv/unit/robreq/tests.txt`` each, and ``robreq_drain`` at seed 5. The
figures below were measured by ``make test`` on the simulator. The margin
is the least difference between X(r) and the cycle of the last request over
all records of the run.

.. list-table:: Drain of the throughput runs (``make test``)
   :header-rows: 1
   :widths: 28 8 14 16 22 12

   * - Test
     - Seed
     - Requests per event
     - Longest drain (cycles)
     - Drain of the last record, equal to its bound (cycles)
     - Margin
   * - ``robreq_throughput``
     - 4
     - 170.6
     - 437
     - 428
     - 0
   * - ``robreq_throughput_s5``
     - 5
     - 170.5
     - 439
     - 297
     - 0
   * - ``robreq_throughput_s6``
     - 6
     - 170.6
     - 451
     - 270
     - 0
   * - ``robreq_throughput_s7``
     - 7
     - 170.5
     - 438
     - 408
     - 0
   * - ``robreq_throughput_s8``
     - 8
     - 170.5
     - 438
     - 261
     - 0
   * - ``robreq_throughput_s9``
     - 9
     - 170.5
     - 437
     - 258
     - 0
   * - ``robreq_throughput_s10``
     - 10
     - 170.6
     - 438
     - 347
     - 0
   * - ``robreq_throughput_s11``
     - 11
     - 170.6
     - 436
     - 260
     - 0
   * - ``robreq_throughput_s12``
     - 12
     - 170.5
     - 440
     - 265
     - 0
   * - ``robreq_throughput_s13``
     - 13
     - 170.5
     - 439
     - 333
     - 0

In ``robreq_drain`` the longest drain was 4,498 cycles, in the phase of
back-to-back walk-bound records, and the margin was 0 in five of the eight
phases. Both scenarios also passed at seeds 1 to 30 (``scripts/run_tests
--seed``) and under ``make test SIM=verilator``, where the simulator's own
seed draws other traffic.

The bound counts on a head that never stays empty while the input queue
holds a beat. The queue of ``lrb_robreq_queue`` puts a push that meets a
read of its RAM in flight into its output stage behind the read data, and
its assertion ``a_head_valid`` checks that the head is valid whenever the
queue holds a beat, as in the FIFO wrapper of section 10.2. A fault planted in a copy of
``lrb_robreq_walk``, which let the walk issue a word only while fewer than
three words were on their way to the piece stage, failed ``robreq_drain`` on
15 records by 1 to 5 cycles and passed ``robreq_throughput`` (``make test``
on the copy).

9 Decision input
================

9.1 Flush with decisions in the input stage
-------------------------------------------

``decide_flush_stage`` runs ``lrb_decide`` behind a copy of the two-entry
input stage of the top (``lrb_skid``, held by quiesce), which the unit
testbench instantiates when its parameter ``STAGE`` is set. A flush is
played as the top plays it: quiesce rises, the testbench waits for quiet and
then resets the unit with a new epoch. When the unit is quiet, every
decision accepted on the port must have been taken by the unit and reported,
with its result as the testbench's model of the table predicts and with the
L1ID and node of its word in the report that the error log takes. The
decisions in the stage are counted from the port handshakes and the unit's
takes. The cases run are listed below.

.. list-table:: Flushes of decide_flush_stage
   :header-rows: 1

   * - Case
     - Stage as the flush begins
   * - Output held with the FIFO at six beats, one decision to forward
     - One decision, forwarded and reported
   * - The same with a stale decision behind it
     - Two decisions, TREADY low, one forwarded and one stale
   * - 60 flushes at random points of a stream of live and random words,
       the output ready 0 to 100 % of cycles
     - None in 17 flushes, one in 26, two in 17 (seed 14)

A copy of ``lrb_decide`` that leaves the stage held under quiesce failed the
test at its first random flush (45 decisions accepted, 44 taken when quiet).
``decide_quiesce`` also runs behind the stage.

At the top level, ``top_flush_dec_stage`` places decisions in the decision
input stage as a flush begins. Section 8.2 of the interface specification
has the table pipeline take decisions only while the output FIFO and the table pipeline
hold fewer than six beats, so with the decision output held, six answers
are taken and the next two wait in the stage, and TREADY falls. The test
runs the three cases below in one reset, and the held output beat keeps each
flush open while the counters are read.

.. list-table:: Cases of top_flush_dec_stage
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - Two in the stage
     - Six answers, then a duplicate of the first and an answer. TREADY is
       low before ``CTRL.FLUSH`` is written
   * - One in the stage
     - Six answers, then an answer and one with its generation stepped
       (stale). The output takes one beat, the answer leaves the stage and
       TREADY rises before ``CTRL.FLUSH`` is written
   * - A stream of answers
     - 32 answers, every fourth naming the wrong node, presented back to
       back with the output always ready. ``CTRL.FLUSH`` is written once 13
       are accepted. The answer left presented through the flush is
       accepted after it with a handle not yet issued (unknown)

The reference model checks and counts every decision in the cycle it is
accepted on the port, as section 8.2 requires of the decisions that a flush
finds in the stage. While the flush is held, ``DEC_IN`` and the counters of
each result are read against the model, with the per-node ``FORWARDED``,
``DISC_DUPLICATE`` and ``DISC_STALE`` of the nodes concerned. After each
flush the test requires that only the presented beat left the decision
output, pops the error log and compares every entry with the model
(``DEC_DUPLICATE``, ``DEC_STALE``, ``DEC_WRONG_NODE`` and ``DEC_UNKNOWN``
entries), and compares every block counter with the model. The first two
cases also require the model to have forwarded seven answers and
found the one duplicate or stale decision, so that a case that misses its
stimulus fails. The test passes in the default simulator in 8 s and in
Verilator in 94 s, its build included (``make test SIM=verilator``).

9.2 Acceptance of the decision input
------------------------------------

The checker ``lrb_decide_accept_mon`` judges TREADY of the stage against
the acceptance table of section 8.5 of the interface specification, counting
allocations and output beats held over each run and the cycle before it.
Every run of TREADY low is judged when it ends. Runs of TVALID high are
judged in every cycle over windows that open when TVALID rises and every 128
cycles after, and each window lives for 4,096 cycles. A window is judged only
while no output beat was held in it, by the retry-free bound while no retry
entered and by the general one otherwise. Flush cycles are not judged. The
checker runs in ``decide_quiesce`` and ``decide_flush_stage`` and in
``decide_sweep_accept``, which runs the full-size sweep testbench behind the
stage with the decision input valid in every cycle and records at the pick
rate of the dispatcher: first with nothing overdue, then with the dispatched
entries forced in force-accept mode, each time with the output taking every
beat and then 60 % of them. Every entry dispatched before the time unit in
which the entries fall overdue must be forced, since the flood forwards none
of them.

.. list-table:: Acceptance measured by decide_sweep_accept (make test)
   :header-rows: 1

   * - Quantity
     - Bound of the specification
     - Measured
   * - TREADY low, cycles in a row
     - 7 + a + h, 6 + a with every beat taken
     - 6, with every beat taken
   * - Lowest share accepted over a window of 256 cycles or more, no retry
     - (V - a - 10) / 3
     - 31.5 %
   * - The same with retries
     - (V - a - 19) / 6
     - 15.6 %

A copy of ``lrb_decide_sweep`` that raised the sweep lag by three instead of
two for each lost cycle failed ``decide_sweep_accept`` on the retry-free
bound (10 decisions accepted in 49 valid cycles with 8 allocations).

9.3 Decisions against retries and allocations
---------------------------------------------

The reference model checks a decision in the cycle it is accepted on the
port, a forced accept or notice in the cycle it leaves, and an allocation at
the first beat of its record. The table applies all three in pipeline order
(section 12 of the interface specification), and a retry or an allocation
of one entry can enter the table pipeline ahead of a decision that the ports
show first. Within the windows listed below the ports cannot show the order,
and the model accepts the outcome of either order. Outside them it predicts
exactly one outcome. The widths come from the specification only. A
decision waits in the two-entry input stage for at most two takes, each
behind at most four sweep reads, one retry and one cycle without output room
(section 8.5), plus the stage cycle, 15 cycles in all. Allocations take
cycles from the stage too, at most one per pick, which stretches those
cycles by (L + 1) / L, where L is the selection latency of section 7 (three
cycles at 16 nodes, five at 256). A retry is in flight for three cycles, and
the output FIFO and the table pipeline hold at most six beats (section 8.2).
A notice waits behind the record in progress and the three records picked
ahead of it, each at most 3 + 16 beats per link (sections 6.1 and 7).

.. list-table:: Windows of the reference model
   :header-rows: 1
   :widths: 22 40 38

   * - Event at the ports
     - Decisions on the same handle that may follow it in the table
     - Outcome of each order
   * - Forced accept leaves
     - Accepted at most S + 3 + 6 + h cycles before, where
       S = ceil((15 + h)(L + 1) / L)
     - Decision first: checked against the entry. Retry first: duplicate
   * - Notice leaves
     - Accepted at most S + 5 + 4 (3 + 16 x links) + r cycles before
     - Decision first: checked against the entry. Retry first: checked
       against the reassigned entry, stale for an answer of the old
       generation
   * - Record carrying the handle starts
     - Accepted at or after the first beat of the third record before it
     - Allocation second: unknown for a fresh handle, duplicate otherwise.
       Allocation first: checked against the new entry, stale

In the table, h counts the cycles since the decision was accepted in which the
decision output held a presented beat, and r the cycles in which the record
stream held one. When the two orders give the same result, nothing is left
open. Otherwise the decision's discard is taken out of the counts and left
open between the two codes. It is settled by its error-log entry when a test
pops the log, because the entry may carry either code and its code fixes the
outcome. Discards still open when a test compares the block counters are
settled from ``DEC_UNKNOWN``, ``DEC_STALE``, ``DEC_DUPLICATE`` and
``DEC_WRONG_NODE``. The model requires that each open discard take one of its
two codes and that the four counters then equal its counts exactly, and
every later prediction uses the codes so chosen. A decision that the model
forwarded within the window of a later forced accept or notice of its entry
must have been checked after the retry, because in the other order the
retry finds the entry free. The model then withdraws the forwarded beat, which
must not have left yet, and restores the entry. A discard that the other
order would have forwarded is not modelled. Its word would have to name the
next generation and the new node of a reassignment, or a record not yet
presented, and no node model sends one. A copy of the model whose counters
were offset by one stale discard failed ``top_decision_flood`` at seed 3 with
no order of its 25 open discards fitting the counters.

``top_decision_flood`` and its seeded rows ``top_decision_flood_s2`` to
``top_decision_flood_s4`` (seeds 3, 7 and 28) run on the reduced build. The
test has no full-size row. A copy of the model that judges every decision
in the order the ports show failed seeds 3, 6 and 28 of seeds 1 to 40 with
``DEC_UNKNOWN`` one below the model and ``DEC_STALE`` one above it, a fresh
handle named by a flood word between its allocation and the first beat of
its record, while seed 46 passed. With the windows above, seeds 1 to 46 all
pass (``scripts/run_tests --seed``, the
runner of ``make test``). Each run left 1 to 84 discards open, and only seed 46
left one open against a retry. Seed 46 also passes in Verilator
(``make test T=top_decision_flood SIM=verilator``).

10 RAM and FIFO wrappers
========================

10.1 One-write one-read RAM
---------------------------

The one-write one-read RAM wrapper keeps arrays of up to 4,096 bits in flops
and tiles larger ones onto the 64 x 64 and 32 x 46 register files when
synthesis reads it. The platform's 128 x 64 register file and its one-port
RAMs are not used, because their abstracts run the M4 power rails to 24 nm
from the signal pins, so a wire that reaches a pin in line with a rail breaks
the M4 spacing rules. The one-port wrapper keeps its small arrays in flops
and lays larger ones onto the same register files, with one address for the
read and the write. An array whose entries are at most 32 bits wide is
folded: the largest power of two of entries that fits in the 64-bit macro
word shares one word, each entry in its own lane, and a write sets the bit
mask of its lane only. The
lane of a read is registered with its tile, so the read data is one AND-OR
behind the macro outputs. Both forms keep the port behaviour of the flops,
including a read of the address written in the same cycle, which returns the
old entry.

The wrapper testbench (``wrappers``, ``wrappers_seed2`` and
``wrappers_random`` on the flops, ``wrappers_macro`` with the macros and
their models in ``dv/unit/wrappers/macros``) drives random traffic into each
harness and checks every read against a model of its own. A quarter of the
reads aim at the address written in the same cycle and a quarter at another
entry of its aligned group, the entries that can share one macro word, which
the testbench derives from the entry width alone. Every harness must see a
read and a write of one address in the same cycle, and every harness of
entries up to 32 bits a checked read of a written neighbour in the cycle of
a write to its group. The harnesses are listed below.

.. list-table:: RAM wrapper harnesses
   :header-rows: 1
   :widths: 22 78

   * - Depth x width
     - Form with the macros
   * - 16 x 8
     - Flops
   * - 200 x 70, 48 x 100
     - 64 x 64 tiles, four and one in depth, two in width
   * - 32 x 150
     - 32 x 46 tiles, four in width
   * - 1,100 x 40
     - 18 tiles in depth, the last one part used
   * - 1,100 x 13
     - Four entries a word, five tiles, the last one part used
   * - 1,024 x 10
     - Four entries a word, four tiles (page next pointers and free list,
       handle free list of the reduced build)
   * - 8,192 x 13
     - Four entries a word, 32 tiles (page next pointers and free list at
       full size)
   * - 16,384 x 14
     - Four entries a word, 64 tiles (handle free list at full size)
   * - 256 x 17
     - Two entries a word, two tiles

Three one-line faults of the folded path, applied to a copy, were each
caught by ``wrappers_macro``: a full write mask, a lane select not held
between reads, and a read lane taken from the write address.

10.2 FIFO
---------

The FIFO wrapper keeps arrays of up to 4,096 bits, and every FIFO of fewer
than four entries, in flops. A larger FIFO is held in the one-write one-read
RAM wrapper behind a two-entry output stage. A push that finds the RAM empty
enters the output stage directly, behind the read data if a read of the RAM
is in flight, and any other push is written to the RAM. The RAM is read
whenever the output stage has room for the read data. In both forms
``pop_valid_o`` is asserted in exactly the cycles in which ``count_o`` is
not zero (assertion ``a_head_valid``), so a consumer can pop one word per
cycle at any occupancy, and a word pushed into an empty FIFO is at the head
in the next cycle. ``push_ready_o`` depends on the count alone and never on
a pop in the same cycle. At full size four FIFOs take the RAM form: the close
queue of the assembler (256 x 73), the error log (256 x 92), the handle free
list (16,384 x 14) and the monitor FIFO (512 x 133).

The same wrapper testbench drives each FIFO harness with its own queue
model. In every cycle it checks the count, ``push_ready_o``, the head word
and that ``pop_valid_o`` is asserted exactly when the model holds a word.
Traffic runs in phases of 300 cycles: random, draining, bursts, filling and
streaming. In the burst phase push and pop are each held for runs of one to
four cycles and pushes pause at four words held, which keeps the RAM form
close to its output stage. Every harness must reach full and must pop in
every streaming cycle except four after the start of the phase. Each RAM
harness must also see a push and a pop meet while the output stage holds one
word, a read of the RAM is in flight and the RAM is empty. The FIFO harnesses
are listed below.

.. list-table:: FIFO wrapper harnesses
   :header-rows: 1
   :widths: 22 78

   * - Depth x width
     - Form
   * - 1 x 8
     - Flops, full whenever it holds a word, so it passes a word every
       other cycle
   * - 4 x 8, 5 x 71
     - Flops
   * - 3 x 2,048
     - Flops, too shallow for the RAM form
   * - 4 x 2,048
     - RAM, the smallest depth of that form
   * - 100 x 71
     - RAM, depth not a power of two, two tiles in depth and two in width
       with the macros
   * - 128 x 64
     - RAM, two whole tiles with the macros
   * - 200 x 24
     - RAM, two entries a word with the macros

A copy of the wrapper whose RAM form sends a push to the RAM while a read
is in flight failed all four wrapper tests on every RAM harness, each with 7 to 19 cycles in which the head was empty while one or
two words were held (``scripts/run_tests`` on the copy, the runner of
``make test``). In each of those runs every RAM harness met the case of
the paragraph above 11 to 39 times.

11 Node choice and dispatch wait
================================

11.1 Reference model
--------------------

The reference model judges the node of every record against the scan of
section 7 of the interface specification. For every node it keeps the states
(outstanding count, ``NODE_CFG`` and alive flag) that the node has passed
through, each change with the range of cycles in which it can have happened,
as the ports show it. These ranges are listed below.

.. list-table:: Node state changes in the reference model
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Cycles in which the scan can first or last see it
   * - Credit returned by a forwarded decision
     - From its acceptance on the decision input to its word on the
       decision output
   * - ``NODE_CFG`` write
     - From the cycle after its access cycle, exactly
   * - ``NODE_REVIVE`` write
     - From the second cycle after its access cycle, exactly
   * - Credit returned, and death, by a notice or a forced accept
     - Up to 2,048 cycles before it appears on its stream
   * - Charge of a notice
     - Up to 2,048 cycles before the notice appears, as a move restarts no
       pass
   * - Record pick
     - Seen by every later pick, because a pick restarts the scan, so it is
       added to every kept state

The grant of a record lies between the first beat of the third record before
it and its own first beat, and the choice that it takes was read from R to
R + 2G - 2 cycles before the grant (5 to 35 cycles at full size). The
record's node must have an eligible state in that window, and no other node
may be better (a lower load, or the same load and a lower number) in every
state it can have been read in. The one exception is the grant's fallback to
the second node of the choice: one better node is allowed if it had an
ineligible state between the first beat of the third record before and the
record's own first beat. Each node is taken at a cycle of its own in
the window, which allows every reading order of the scan, so the check
accepts every choice the scan can make and rejects a node that was never the
lowest. While the record stream is held the window reaches back to the
first beat of the third record before, so the check is looser there, and the
model keeps every node state that such a window can still reach. A judgment
waits 2,048 cycles and is dropped if a notice or forced
accept appears meanwhile, because its charge or return can precede the pick.
Every top-level test prints the records judged and not judged. The choices
of notices and forced accepts are judged only once nothing has moved for
2,048 cycles on either side.

A copy of the model with the tie rule reversed (ties to the higher node
number) failed 397 records of ``top_random_d`` (``make test`` on the copy).
The records judged in some of the tests that dispatch most are listed below,
from a run of ``make test JOBS=3`` of 27 dispatch, sweep, forwarding,
latency and throughput tests, all of which passed. None of these records
went to the second node of its choice.

.. list-table:: Records judged by the model
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Records
     - Judged
     - Not judged
   * - ``top_fwd_load``, ``top_fwd_flood``
     - 3,000 each
     - 3,000 each
     - 0
   * - ``top_sweep_dead_eight_held``
     - 16,384
     - 16,384
     - 0
   * - ``top_reassign_target`` (reduced)
     - 300
     - 270
     - 30
   * - ``top_hold_dispatch``
     - 213
     - 207
     - 6
   * - ``top_req_notices``
     - 54
     - 51
     - 3

11.2 Shortest records
---------------------

``top_dispatch_short`` sends events of one empty fragment on link 0, the only
enabled link, so that each event is 13 link words and each record 6 beats.
Back to back, an event ends every 13 cycles, faster than the scan can pick
(once every 22 cycles at full size), so records wait for their nodes one
behind the other. The record stream and the decision output are always
ready, and the nodes answer after 1,500 cycles on average (exponential). The
test runs the phases below, and the model checks every record, decision and
counter.

.. list-table:: Phases of ``top_dispatch_short``
   :header-rows: 1
   :widths: 24 76

   * - Phase
     - Stimulus
   * - Isolated
     - Eight events 400 to 600 cycles apart, 24 nodes spread over the
       groups with weights drawn from 1 to 15 and 12 credits. The shortest
       latency from the end word to the first beat is the base of the wait
   * - Back to back
     - 1,500 events without a gap on the same 24 nodes
   * - One node
     - 500 events without a gap, only node 255 (the last slot of the last
       group) enabled, with 255 credits
   * - No node
     - Node 255 disabled, eight events. No record may leave within 3,000
       cycles and BUSY must be high. Node 129 is then enabled, and the first
       record must start within 2G - 1 + R cycles and the base after the
       write's access cycle, as the write reaches the scan one cycle after
       it
   * - Credit limit
     - Sixteen of the nodes with 2 credits and the answers held, 40 events.
       Exactly 32 records may leave until the answers are released
   * - Gaps
     - 750 events with gaps of 0 to 40 cycles, 24 nodes
   * - ``NODE_CFG`` writes
     - 1,500 events without a gap, with a write of a random weight, credit
       limit (1 to 6) and enable (disabled one time in ten) to one of the 24
       nodes every 20 to 80 cycles
   * - Reassignments
     - Events back to back for four time units (65,536 cycles), four of the
       nodes silent with weight 15, ``OVERDUE`` two units, two reassignments
       and ``DEAD_MISSES`` 255, so overdue records are moved and forced while
       records wait and no node dies. The other nodes answer within 3,000
       cycles (uniform), so no answer meets the sweep on its entry, which
       the model cannot order
   * - Choice taken
     - 1,500 events without a gap on nodes 64 and 192 (weight 15) and 255
       (weight 1), all with 255 credits (nodes 4, 12 and 15 in the reduced
       build). In each round, 200 to 400 cycles
       after the nodes are set, nodes 64 and 192 are disabled by two
       back-to-back writes, so that both nodes of the offered choice lose
       their eligibility. In odd rounds only node 64 is enabled, so the
       choice holds one eligible node, and node 255 is enabled just before
       node 64 is disabled

The wait of a record on dispatch is the cycles from the later of its end word
plus the base and the previous record's first beat to its own first beat.
The test takes the first beat to follow the pick by the same number of
cycles for every record while the stream is ready, so that the gap between
two first beats is the gap between their picks.
The limits on the wait come from sections 6.6 and 7.3 of the interface
specification and are listed below. A notice presented on the record stream
between two records delays the later first beat by one cycle, so the test
adds one cycle for each such notice in the reassignment phase.

.. list-table:: Wait limits of ``top_dispatch_short``
   :header-rows: 1
   :widths: 40 60

   * - Phase
     - Wait on dispatch
   * - Back to back, one node, gaps
     - G + R + 1 cycles (22 at full size, 7 at 16 nodes)
   * - Reassignments
     - G + R + 2 cycles, plus one per notice ahead of the record
   * - Choice taken
     - G + R + 2 + 2G + R cycles for every record, and the first record
       to a node other than the two of weight 15 within 2G + R cycles and
       the base
       after the access cycle of the last write of the round
   * - ``NODE_CFG`` writes
     - Reported only, because the writes can leave every node disabled or
       at its credit limit

The test also fails if no record waited behind the previous one while the
pick spacing exceeds the 13 cycles of an event, which would mean that the
events did not outrun the scan. It checks the 48 cycles of section 6.6 for
every record whose end word found the record stream idle, in every phase
but those with ``NODE_CFG`` writes. The model checks every record's node
against the scan's choice, and allows the second node of a choice only when
the lowest can have lost its eligibility by the grant.
``top_dispatch_short_reduced`` runs the same on the reduced build with 600
events in place of 1,500. Its 16 nodes give a pick spacing of 7 cycles, so
its records never wait behind each other.

The figures below were measured by ``make test JOBS=3`` on the simulator,
three tests at a time.

.. list-table:: Results of ``top_dispatch_short``
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Full size
     - Reduced
     - Limit
   * - Records
     - 9,002
     - 7,403
     -
   * - Record nodes judged by the model, and not judged
     - 8,688 and 314
     - 6,990 and 413
     - every record before the reassignment phase judged
   * - Records judged as the second node of a choice
     - 1
     - 0
     -
   * - Records waiting behind the previous one (back to back)
     - 1,497
     - 0
     - more than zero at full size
   * - Latency of an isolated record
     - 18 cycles
     - 18 cycles
     - 48 cycles
   * - Longest wait on dispatch (back to back, one node, gaps)
     - 22 cycles
     - 0 cycles
     - 22 and 7 cycles
   * - Shortest gap between records waiting back to back
     - 22 cycles
     - none waited
     - 22 cycles
   * - First record after the only node was enabled
     - 31 cycles
     - 9 cycles
     - 54 and 24 cycles
   * - Records checked against 6.6 with the stream idle
     - 539
     - 230
     - 48 cycles each
   * - Longest wait under ``NODE_CFG`` writes
     - 22 cycles
     - 162 cycles
     - reported only
   * - Notices, and longest wait with reassignments
     - 82, 23 cycles
     - 115, 0 cycles
     - 23 and 8 cycles, plus notices ahead
   * - Longest wait with the choice taken
     - 38 cycles
     - 0 cycles
     - 60 and 15 cycles
   * - Rounds with the choice taken, and longest time from the last write
       to the first record to a node left eligible
     - 55, 26 cycles
     - 14, 19 cycles
     - 55 and 25 cycles
   * - Run time
     - 28 s
     - 13 s
     -

Records wait exactly G + R + 1 cycles behind each other, so the scan picks
no faster and no slower than section 7.3 states. With reassignments one
record waited G + R + 2 cycles, with a notice presented between it and the
record before. In a copy with the wait limit of the reassignment phase cut to
G + R + 1, the 2G + R of the choice-taken phase cut to R, and the model's
second-node exception removed, the test failed on that record, on 45 waits
and first records of the choice-taken phase, and on the one record that went
to the second node (``scripts/run_tests`` on the copy). In Verilator (``make test SIM=verilator
T=top_dispatch_short``) the full-size test passed with the same longest wait
and shortest gap of 22 cycles, 22 cycles with reassignments (95 notices), 38
cycles with the choice taken and 27 cycles from the last write to the next
record. The wait under ``NODE_CFG`` writes has no bound, because the writes
disable nodes and draw credit limits of 1 to 6 for about 70 records
outstanding on 24 nodes, so every node can be at its limit for a while. That
wait was 230 cycles in the Verilator run, whose random draws differ.

12 Identification register
==========================

``ID`` holds the block identifier and the release, 1.0 in this RTL
(interface specification section 13). The testbenches hold the expected
value and fields as constants of their own, taken from the specification and
not from the RTL package. The tests that read ``ID`` are listed below
(``make test``).

.. list-table:: Identification register tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reads of ``ID``
   * - ``csr_map``, ``csr_formal``
     - Whole value after reset and after writes to every register, in the
       register unit alone
   * - ``csr_flush``
     - Whole value in the first cycle after a pin reset made during a flush
   * - ``top_csr_map``, ``top_csr_map_r``
     - Whole value after reset and after writes, RoIB-D and RoIB-R
   * - ``top_id_revision``, ``top_id_revision_r``
     - BLOCK, MAJOR and MINOR one by one after reset, after a write of the
       inverted value, in the first cycle after a pin reset, during a flush
       and in the first cycle after it, RoIB-D and RoIB-R

In a copy of the RTL whose ``ID`` reads 0x4C52_4201, the value before this
release, ``top_id_revision`` and ``top_id_revision_r`` failed on MAJOR and
MINOR at each of their five reads, and ``csr_map``, ``csr_flush`` and
``top_csr_map`` failed on the whole value. In a copy with MINOR set to 1,
``top_id_revision`` and ``csr_map`` failed (``scripts/run_tests`` on each
copy).

13 One-line RTL faults
======================

The fault table (``dv/mutants/table.tsv``) holds deliberate test bugs. Each
row gives one RTL line as old and new text and the unit tests that must fail
on it. ``make mutants`` copies ``rtl/`` and ``dv/`` for every row of a unit
listed in ``dv/mutants/units.txt``, changes the line in the copy and runs the
row's tests there until the first one fails. A row is killed when a test
fails on a check, an assertion or the testbench's cycle watchdog. A copy that
does not build, or a test stopped by the wall-clock limit with no fault in
its log, kills nothing. A row whose status reads ``equivalent: <job>``
names a SymbiYosys job in ``dv/mutants/equiv/`` instead. ``make mutants``
runs every task of that job in prove mode on each run, and the row passes
only when each of them ends in PASS. A failed, undecided or timed-out proof,
or a job with no task in prove mode, fails the row. Rows are only added.
``scripts/draw_mutants`` picks
their lines with ``shuf`` and the committed random source from the candidate
lines of the files given, which exclude the check signals and assertions
under ```ifndef SYNTHESIS``, ```ifdef LRB_CHECKS`` and ```ifdef FORMAL``.

13.1 Rows of the chip split
---------------------------

The fourteen rows M54 to M67 were drawn on the logic added for several chips
with the three commands below. The option ``--changed-since`` keeps only the
lines that differ from the release 1.0 sources, and the ownership unit and
the chip register get a draw of their own, so that each holds at least one
row. The assembler's pointer unit (``lrb_assemble_oldest``) was left out of
the draw because it is still being changed.

.. code-block:: sh

   scripts/draw_mutants --add 2 --files rtl/lrb_link_own.sv
   scripts/draw_mutants --add 2 --files rtl/lrb_csr_chip.sv
   scripts/draw_mutants --add 10 --changed-since release-1.0 --files \
       rtl/lrb_csr.sv rtl/lrb_csr_counters.sv rtl/lrb_link_rx.sv \
       rtl/lrb_page_write.sv rtl/lrb_assemble.sv rtl/lrb_assemble_issue.sv \
       rtl/lrb_assemble_rules.sv rtl/lrb_assemble_seq.sv rtl/lrb_assemble_pkg.sv

Each row runs the unit tests at N above 1 first (``own_divide``,
``link_rx_chips``, ``page_buf_reserve_chips``, ``csr_chip_rw``,
``csr_chip_held`` and the seven ``assemble_chips_*`` tests), then the unit's
other tests. The results are listed in the following table
(``scripts/run_mutants M54 M55 M56 M57 M58 M59 M60 M61 M62 M63 M64 M65 M66
M67``, two rows at a time).

.. list-table:: Faults in the logic of the chip split
   :header-rows: 1
   :widths: 7 17 36 12 28

   * - Row
     - Unit
     - Fault
     - Result
     - First failing test
   * - M54
     - ``lrb_link_own``
     - The third stage takes its two digits one bit higher in the L1ID
     - killed
     - ``own_divide``
   * - M55
     - ``lrb_link_own``
     - The owner bit is inverted
     - killed
     - ``own_divide``
   * - M56
     - ``lrb_csr_chip``
     - HELD is loaded while the datapath is active instead of in reset
     - killed
     - ``csr_chip_rw``
   * - M57
     - ``lrb_csr_chip``
     - The value in effect counts as a split at N 1 and as one chip above 1
     - killed
     - ``csr_chip_rw``
   * - M58
     - ``lrb_link_rx``
     - The stage allocation is cleared at a fragment end only once the
       ownership is ready
     - proved equivalent
     - none (``M58.sby``)
   * - M59
     - ``lrb_page_write``
     - The window flag of every valid entry is formed as for a first entry,
       from the head's L1ID field and the owner of the entry behind it
     - killed
     - ``page_buf_reserve_chips``
   * - M60
     - ``lrb_assemble``
     - A report is made only for a commit with no event bit
     - killed
     - ``assemble_chips_foreign2``
   * - M61
     - ``lrb_assemble``
     - The slot kept by a vote is cleared on actions other than a placement
       instead of on a placement of this chip
     - killed
     - ``assemble_chips_foreign2``
   * - M62
     - ``lrb_page_write``
     - The held ownership is also loaded from a first entry at the head with
       no entry behind it, and from an idle or tail head
     - proved equivalent
     - none (``M62.sby``)
   * - M63
     - ``lrb_link_rx``
     - Parser writes reach the FIFO only together with a held stage entry
     - killed
     - ``link_rx_chips``
   * - M64
     - ``lrb_page_write``
     - The single-chip case is taken for every N except 1
     - killed
     - ``page_buf_reserve_chips``
   * - M65
     - ``lrb_assemble_rules``
     - A placement of this chip is flagged as opening a slot on every outcome
       but OPEN
     - killed
     - ``assemble_chips_foreign2``
   * - M66
     - ``lrb_assemble_pkg``
     - Every forward distance below 32 slot counts is taken as beyond the
       reach of slots x N
     - killed
     - ``assemble_chips_reach2``
   * - M67
     - ``lrb_csr``
     - Every control index but ``SLOTS_USED`` is decoded as mapped, and a
       read of ``SLOTS_USED`` ends with PSLVERR
     - killed
     - ``csr_chip_rw``

13.2 Survivors
--------------

M34 is waived as equivalent, with the reason and its eqy proof in its row.
M58 and M62 survived every test and are proved equivalent to the RTL by the
jobs ``dv/mutants/equiv/M58.sby`` and ``dv/mutants/equiv/M62.sby``, which
``make mutants`` runs again on each run. ``scripts/run_mutants`` copies
``rtl/`` and ``dv/`` to ``build/mutants/<id>/``, checks that the row's old
text is still on its line, and writes the changed file to ``mutant/`` beside
them with its module renamed ``<module>_mutant``. Both jobs start with a
reset and leave every other input free except where stated below. They run
at the formal size only (``CFG_FORMAL``, 2 links, 8 pages, 16 FIFO words per
link).

The tasks of the two jobs are listed in the following table. Only the tasks
in prove mode decide the row. The others show that the proofs are not
vacuous and that the assumptions of M62 are needed.

.. list-table:: Equivalence jobs
   :header-rows: 1
   :widths: 8 16 14 62

   * - Row
     - Task
     - Mode, engine
     - Checked
   * - M58
     - ``prove``
     - prove, abc pdr
     - At a fragment end outside the hold branch, with no held entry and the
       ownership pending, the stage allocation (``stage_alloc_q``) is clear
   * - M58
     - ``reach``
     - cover, smtbmc
     - That branch is reached, and a fragment end with the allocation set
   * - M62
     - ``miter``
     - prove, abc pdr
     - The page writer and its mutant copy on the same inputs drive equal
       outputs in every cycle
   * - M62
     - ``stream``
     - prove, abc pdr
     - The receiver writes its entries under the two rules that ``miter``
       assumes
   * - M62
     - ``reach``, ``stream_reach``
     - cover, smtbmc
     - Page openings after the first entry read the window flag both set and
       clear, and a tail follows data entries
   * - M62
     - ``unconstrained``
     - bmc, smtbmc
     - Without the ownership rule the copies differ (fails, as intended)

M58 changes only the branch that clears ``stage_alloc_q`` at a fragment end.
Both versions load the same value unless the branch is taken with no held
entry and the ownership still pending, where the RTL clears the flag and the
mutant keeps it. The proof shows that the flag is already clear in every such
state, so both versions pass through the same states and drive the same
outputs. The branch is reached three cycles after reset by a short fragment.

M62 adds loads of the held ownership (``own_q``) from a first entry alone at
the head and from an empty or tail head. The held ownership forms the window
flag (``window_q``) of every head that is not a first entry, including the
cycle in which the second entry reaches the head, but a flag formed there is
read only by the next page opening of the fragment, its fifth entry. The
``miter`` task compares every output of the two copies in every cycle. Their
registers without reset start in the same free state, because two copies with
separate start values would differ for reasons unrelated to the fault. The
proof assumes two rules of the link entries:

* a data entry only follows the first entry or another data entry of its
  fragment, while a tail may also come alone (a short fragment);
* every later entry of a fragment carries the ownership of the entry before
  it.

The second rule is needed. Without it the ``unconstrained`` task finds a trace
of seven cycles in which the later entries of one fragment carry different
ownership. The mutant then holds the ownership of another entry of the
fragment than the RTL does, and at the next page opening under the reserve
the mutant grants a page that the RTL refuses. The receiver cannot send such
a stream. The ``stream``
task proves both rules on the entries as ``lrb_link_rx`` writes them into its
FIFO, for any input words, register values and strap changes. That the FIFO
keeps their order is not part of the proof. It is checked by the receiver's
unit tests, which compare every entry, ownership included, with the reference
model. A proof of the rules at the receiver's output, behind the FIFO, was
stopped undecided after seven minutes (abc pdr), so it is not used.

The results of ``scripts/run_mutants M58 M62 M34 --jobs 2`` are given in the
following table. The run passed all three rows. The ``miter`` task took 16
minutes at a machine load of about ten, and 12 minutes in an earlier run.
Each proof task is stopped after 30 minutes (``--proof-timeout``), which
fails the row.

.. list-table:: Results of the equivalence rows
   :header-rows: 1
   :widths: 10 20 20 50

   * - Row
     - Result
     - Time
     - Proof tasks
   * - M34
     - survived, waived
     - tests only
     - none, tests of the row
   * - M58
     - equivalent
     - 2 s
     - ``prove``
   * - M62
     - equivalent
     - 16 min (``miter``), 11 s (``stream``)
     - ``miter``, ``stream``

13.3 Rows moved by the chip split
---------------------------------

The chip split moved the lines of earlier rows, whose line numbers were
updated to the line that holds their text: M01 (``lrb_timeout``), M08, M12,
M20, M22 and M25 (``lrb_assemble_seq``), M09, M14, M16, M21 and M38
(``lrb_link_rx``) and M43 (``lrb_assemble_rules``). The later change of the
ownership unit's first stage moved M54, M58 and M63 again, and Verible
realigned the line of M55, whose old and new text now carry the new spacing
with the same fault. The line of M17 (``lrb_assemble_rules``, the LATE event
bit) was edited by the split, which changed ``is_place`` to ``is_own`` on
it. The row follows its line with the same fault, ``==`` made ``!=`` in the
outcome compare, on the edited text.

13.4 Rows of the hold time-out
------------------------------

The rows from M68 on were written by hand, with the status ``chosen``, for
named faults of the hold time-out (interface specification section 5.3).
They run like drawn rows.

.. list-table:: Rows of the hold time-out
   :header-rows: 1
   :widths: 12 48 40

   * - Row
     - Fault
     - Killed by
   * - M68
     - The age of a hold does not restart at the end of its first
       ``TIMEOUT``
     - the ``assemble_seq_late_*`` tests
   * - M69
     - A hold in its late phase never falls due
     - the ``assemble_seq_late_*`` tests
   * - M74
     - A fragment sent by its hold time-out is never taken as held by
       another link too
     - ``assemble_seq_timeout_shared``
   * - M75
     - A fragment sent alone by its hold time-out opens its slot
     - ``assemble_seq_timeout_lone``
   * - M76
     - Every link is taken as having another link enabled
     - ``assemble_seq_timeout_single``
   * - M77
     - L follows a fragment that its hold time-out dropped
     - ``assemble_seq_timeout_lone``
   * - M78
     - A chip that does not own the L1ID drops the fragment when G has
       reached it, and keeps it when G has not
     - ``assemble_chips_timeout2``
   * - M79
     - The release at once with ``TIMEOUT`` at most the slot count is off
     - ``assemble_seq_timeout_open``, ``assemble_seq_timeout_equal``
   * - M80
     - A fragment held while its slot is open is not let go
     - ``assemble_seq_timeout_open``
   * - M81
     - A fragment held behind L never asks for the look-up of the slot of
       L + 1
     - ``top_seq_behind_open_reduced_r``
   * - M82
     - A look-up request stays after it was taken
     - ``top_seq_behind_open_reduced_r``
   * - M83
     - The look-up visits slot 0 instead of the slot of L + 1
     - ``top_seq_behind_open_reduced_r``

The rows M70 to M73 faulted the EVMM and the mark of L that the hold
time-out gave in its late phase. They left the table when those lines were
removed from the RTL.

13.5 Whole table
----------------

The table holds 69 rows. Their results in one run of ``make mutants`` on
the present sources, eight rows at a time within ``.ci/run``, are given in
the following table. The run took 9 minutes on a loaded machine.

.. list-table:: Results of the whole table
   :header-rows: 1
   :widths: 40 15 45

   * - Result
     - Rows
     - Row ids
   * - Killed
     - 66
     - every row not named below
   * - Survived, waived as equivalent
     - 1
     - M34
   * - Proved equivalent
     - 2
     - M58, M62

14 Several chips
================

The split of events by L1ID modulo N (specification section 16) is tested at
three levels. Each level takes its expected values from a model of its own,
never from the RTL.

14.1 Unit tests
---------------

The unit tests of the split are listed below. Each runs in ``make test``.

.. list-table:: Unit tests of the split
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``own_divide``, ``own_divide_formal``
     - Remainder, owner and slot of the ownership unit for every N from 1 to
       16 and every k, on corner L1IDs (0, 1, N - 1, 0xFFFF_FFFF and the ECR
       steps) and random ones, against ``%`` and ``/`` in the testbench
   * - ``link_rx_chips``, ``link_rx_chips_formal``
     - Ownership on the receiver's entries at N = 3, with the short
       fragments whose closing entry waits for it
   * - ``link_rx_chips_cap``
     - Fragments of exactly 63 words clean at N = 3, fragments one word over
       the cap flagged, and the fragment after one cut by a link stop
   * - ``page_buf_reserve_chips``
     - Reserve pages only for this chip's fragments within RESERVE x N
       L1IDs of the oldest open L1ID, across an ECR and the 2\ :sup:`32`
       wrap, at N = 3
   * - ``csr_chip_rw``, ``csr_chip_held``, ``csr_chip_formal``
     - The ``CHIP`` register, its legal and illegal writes, the value in
       effect, HELD, RUN and the ``FOREIGN`` counter
   * - ``assemble_chips_foreign2``, ``assemble_chips_foreign3``
     - Foreign placements dropped at N = 2 and 3, pages freed, the event
       pulse, no error report, L and G moved
   * - ``assemble_chips_step2``, ``assemble_chips_step3``
     - Owner and slot of a placement at L + 1 by increment, across N and
       across the 2\ :sup:`32` wrap
   * - ``assemble_chips_reach2``, ``assemble_chips_reach3``
     - The slot table's reach and the late rule at slots x N L1IDs
   * - ``assemble_chips_wrap_wait``
     - At N = 3, a fragment just after the wrap waits for the slot of an
       event from before it, and the oldest-open pointer restarts at slot 0

14.2 Top-level tests
--------------------

The top-level tests run one chip of several, with its straps set, against
the reference model of section 11.1 given the chip count and index. The model
runs the sequence rules over every fragment and drops the placements of other
chips, counting them in ``FOREIGN``.

.. list-table:: Top-level tests of the split
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_chip_reg``, ``top_chip_reg_r``
     - Reset value from the straps, legal and illegal writes, readback of
       both values, the value in effect changing only when a flush or reset
       ends, illegal straps
   * - ``top_chip_barrier``, ``top_chip_barrier_r``
     - HELD after a reset and after a flush at N = 2, XOFF and BUSY while
       held, words discarded, RUN, RUN ignored with or during a flush, N = 1
       releasing itself
   * - ``top_chip_foreign_n2``, ``top_chip_foreign_n3``,
       ``top_chip_foreign_n3_r``
     - Traffic with skew, two ECRs and the 2\ :sup:`32` wrap at k = 0 and
       k = N - 1: records only of owned L1IDs, every counter as the model
       predicts
   * - ``top_chip_latency_n3``
     - Latency at N = 3, k = 1, isolated and with all sixteen links ending
       together
   * - ``top_chip_reserve``
     - At N = 2 the store is run down to the reserve, and slow foreign
       fragments never take a reserve page
   * - ``top_chip_hold_n3``
     - At N = 3 on each chip in turn, with ``TIMEOUT`` at 3,000, two cases
       of the hold time-out (interface specification section 5.3). In the
       first, event 5 goes without link 0 and event 6 on link 0 alone, held
       with G newer than its L. No other link holds 6 and 6 is newer than
       G, so no chip leaves a record of it. In the second, event 6 goes
       without link 1, link 1's 5 moves G under the holds and its 7 is held
       with G at its L. Event 6 leaves from its owner with TOUT, link 1
       missing and no EVMM, and no chip leaves a record of 7. Each chip
       leaves records of its own L1IDs only, with no error bit on any link.
       The first beat of event 6 in the second case lies between 3 x
       ``TIMEOUT`` + 2 cycles after its end word and that plus 48 + 2 x
       slots + 5 + 48. Six complete events follow each case, and every link
       counter, ``WINDOW`` and ``FOREIGN`` included, must equal the model's

14.3 System testbench
---------------------

The system testbench (``dv/sys``) places N chips of the reduced build (4
links, 64 slots, 1,024 pages, 16 nodes) on shared link models. Every chip
receives every word, each link stops while any chip raises its XOFF, and the
BUSY levels are OR-ed. Each chip has its own straps, APB master, node models,
sinks and reference model. The scoreboard checks that every L1ID sent leaves
exactly one record in the system, from chip L1ID mod N, that no chip sends a
record it does not own, every record's content against the words on the
links, and one decision per record, excused only for a record whose decision
had not left when its chip's flush or reset began. At the end every counter
of every chip, ``FOREIGN`` included, is compared with that chip's model.
Every test brings the chips up with the sequence of specification section
16.4. The hold tests (``sys_hold_*``) run at a ``TIMEOUT`` of 3,000, except
for the rounds of ``sys_hold_join_*``, and judge the present links, TOUT and
error bits of each record against the outcome that the test names, instead
of requiring every link present. A record placed by the hold time-out has its
first beat bounded as in ``top_chip_hold_n3`` (section 14.2). A drop by the
hold time-out is checked on the ``WINDOW`` counter of its link on every chip,
which must be unchanged 100 cycles before the hold time-out is due and one
higher 48 + h + 2 + 200 cycles after the end word of the fragment, where h is
the hold time-out. The system tests are listed below.

.. list-table:: System tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Run
   * - ``sys_basic_n2``, ``sys_basic_n3``, ``sys_basic_n16``
     - 300 to 320 events of random traffic
   * - ``sys_ecr_wrap_n3``, ``sys_ecr_wrap_n16``
     - ECRs and the 2\ :sup:`32` wrap, then a barrier and more events
   * - ``sys_change_n``
     - N from 2 to 3 through the barrier under traffic, with the flushes
       ending at different times
   * - ``sys_reset_one_n3``
     - A reset of one chip alone under traffic
   * - ``sys_throughput_n3``
     - 600 events at 1 MHz, 8 to 48 data words, skew up to 20 us
   * - ``sys_robust_n3``
     - 1,000 events, 5 % of fragments damaged in twelve kinds
   * - ``sys_damage_first_n16``
     - First fragments damaged after a flush at N = 16
   * - ``sys_latency_n3``
     - Isolated events of each size
   * - ``sys_timed_out_n2``, ``sys_pages_n2``, ``sys_empty_max_n2``,
       ``sys_link_masked_n2``, ``sys_l1id_wrap_n2``
     - The corner cases of the requirements at N = 2
   * - ``sys_harness_n1``, ``sys_model_n1``
     - One chip at N = 1, the harness without and with the model
   * - ``sys_hold_g_newer_n2``, ``sys_hold_g_newer_n3``
     - Events 0 to 4 on every link, event 5 without link 0 and event 6 on
       link 0 alone, held with G newer than its L on every chip. Event 5
       leaves with link 0 missing. No other link and no slot holds 6, so
       every chip drops link 0's 6 into ``WINDOW`` by the hold time-out at
       ``2 x TIMEOUT`` and no record of 6 leaves. One ``TIMEOUT`` after the
       hold, link 0's ``WINDOW`` counter still reads 0 on every chip and its
       ``FOREIGN`` counter has not moved on the chips that do not own event
       6. Then 3N events leave complete, each from its owner
   * - ``sys_hold_g_moved_n2``, ``sys_hold_g_moved_n3``
     - Event 6 on links 0, 2 and 3, 30 cycles apart, then link 1's 5, which
       moves G under their holds, and its 7, held with G at its L. Event 5
       leaves with link 1 alone present. No other link and no slot holds 7,
       so every chip drops it into ``WINDOW`` by the hold time-out at
       ``TIMEOUT`` and no record of 7 leaves. Link 0's hold time-out sends 6
       at ``2 x TIMEOUT`` while links 2 and 3 still hold it, so event 6
       leaves with link 1 missing and EVMM on no link. The ``FOREIGN``
       counters of the holding links stay unchanged for one ``TIMEOUT`` on
       the chips that do not own event 6
   * - ``sys_hold_mark_n1``, ``sys_hold_mark_n2``, ``sys_hold_mark_n3``
     - Twice, link 0 loses an event and sends the next one with the other
       links, which it holds with G newer than its L, and every link then
       pauses. The owner of the held event places it by the three-quarter
       release, and its record leaves complete no earlier than three
       quarters of ``TIMEOUT`` after the slot opened. Every other chip
       places it as foreign by the hold time-out at ``2 x TIMEOUT``, because
       its L1ID is not newer than G, and its ``FOREIGN`` count of link 0
       rises only after the first ``TIMEOUT``. No chip marks L. After the
       first pause link 0 sends a late copy of the lost event, which every
       chip holds behind L and drops into ``WINDOW``. After the second it
       sends a copy of a later event damaged to name an L1ID before the run,
       which every chip holds behind L and places at L + 1 with EVMM, so
       that event leaves complete with EVMM on link 0 and the damaged L1ID
       leaves no record. On every chip link 0's ``WINDOW`` reads 1, ``LATE``
       and ``DUP`` 0, and ``EVMM`` 1 on the owner of the damaged copy's
       event and 0 elsewhere
   * - ``sys_hold_two_records_n1``, ``sys_hold_two_records_n2``,
       ``sys_hold_two_records_n3``
     - Link 0 sends event 5 damaged to name 6 and pauses while the other
       links send 5 and 6. The owner of 6 places the copy there by the
       three-quarter release. Link 0's real 6 follows after that release
       but before any hold time-out, so every other chip still holds the
       copy and places it at L + 1 with EVMM. Event 6 leaves complete. At N
       above 1 event 5 also leaves complete, with EVMM on link 0, so the
       copy is in two records, a weakness listed in ``KNOWN_ISSUES.txt``. A
       single chip leaves event 5 with link 0 missing. Link 0's ``DUP``
       counter reads 1 on the owner of 6, where the real 6 equals L, and 0
       on every other chip, and ``WINDOW`` reads 0 on every chip. Link 0
       then sends another such copy and stays silent past ``2 x TIMEOUT``.
       Every chip that does not own the named L1ID places the copy there as
       foreign by the hold time-out, because G has reached that L1ID, so the
       copy is in one record, which leaves complete, and the event before it
       leaves with TOUT and link 0 missing. Link 0's real fragment of the
       named event is then a duplicate of L and its late copy of the event
       before is dropped into ``WINDOW``, on every chip, and two complete
       events follow. ``DUP`` rises by one and ``WINDOW`` reads 1 on every
       chip
   * - ``sys_hold_silent_n2``, ``sys_hold_silent_n3``
     - Events 0 to 4, then event 5 on every link with L1ID 9 in the header
       of the last link, and no link word for 10,000 cycles. No other link
       and no slot holds 9, so every chip drops the copy into ``WINDOW`` by
       the hold time-out at ``2 x TIMEOUT``, and the last link's ``WINDOW``
       counter still reads 0 one ``TIMEOUT`` after the hold. Event 5 leaves
       with TOUT and the last link missing, and no record of 9 leaves during
       the silence. Events 6 to 10 then leave complete, 9 once from its
       owner, and on every chip the last link's ``WINDOW`` reads 1 and its
       ``EVMM``, ``LATE`` and ``DUP`` read 0
   * - ``sys_hold_join_n2``, ``sys_hold_join_n3``
     - 24 rounds at a ``TIMEOUT`` of 20 and 24 at a quarter of the slot
       count (16), with fragments of 6 data words and one status word and
       events 50 to 300 cycles apart. In round i, event e goes on every link
       but link j = i mod 4, then e + 1 on every link and a late copy of e
       on link j, and every other round starts with a complete event. Link
       j holds e + 1 with G newer than its L, and the three-quarter release
       or the hold time-out places it without EVMM in the open slot of
       e + 1, which leaves complete. Where that slot has closed first, the
       fragment is late and e + 1 leaves with TOUT and link j missing. Event
       e leaves with TOUT and link j missing, and the late copy of e is held
       behind L and dropped into ``WINDOW`` on every chip. At least one held
       fragment of each ``TIMEOUT`` must join its slot. ``TIMEOUT`` then
       returns to 3,000 and 3N events leave complete. On every chip each
       link's ``WINDOW`` counter reads its rounds, ``LATE`` its late
       placements on the owner of each, and ``EVMM`` and ``DUP`` read 0
   * - ``sys_hold_behind_open_n2``, ``sys_hold_behind_open_n3``
     - Four rounds of six trials at a ``TIMEOUT`` of 32 and four at 64. In
       each trial one link's copy of event E carries an L1ID two to four
       behind E and ends 2 to 8 cycles after the other links, or as much
       before them, and E + 1 to E + 4 follow on every link after a gap
       longer than ``2 x TIMEOUT`` or of half to three quarters of
       ``TIMEOUT``. One record of E leaves from its owner, complete, with
       EVMM on the damaged link only and its first beat within 48 cycles of
       the last end word, and E + 1 to E + 4 leave complete without EVMM.
       ``EVMM`` rises on the owner of E only, ``WINDOW`` on the other chips
       after a long gap only, and ``LATE`` and ``DUP`` read 0

The runs are reduced to at most 1,000 events each.
The long runs of ``make test-long`` are ``sys_throughput_n3_long`` (20,000
events) and ``sys_robust_n3_long`` (10,000 events). The system tests are
left out of ``make coverage`` (``KNOWN_ISSUES.txt``).

14.4 Results
------------

Every unit, top-level and system test of the split passes in runs of
``scripts/run_tests``, the runner of ``make test``, on the present sources.
The figures of the split are listed below. The long runs, the formal jobs and
the fault rows were not run again after the change of the hold time-out in
interface specification section 5.3, and their figures are from the earlier
runs of the targets named.

.. list-table:: Figures of the split
   :header-rows: 1
   :widths: 40 40 20

   * - Run
     - Result
     - Make target
   * - ``sys_throughput_n3_long``, 20,000 events at 1.003 MHz, three chips
     - XOFF on 0.0000 % of link cycles at each chip, BUSY never rose,
       6,666, 6,667 and 6,667 records (earlier run)
     - ``make test-long``
   * - ``sys_robust_n3_long``, 10,000 events, 5.00 % of fragments damaged
     - 100.00 % flagged by the owning chip, no miss (earlier run)
     - ``make test-long``
   * - ``top_chip_latency_n3``, full size, N = 3
     - 18, 19 and 19 cycles isolated (empty, average, maximum), 33, 35 and
       35 with all sixteen links ending together
     - ``make test``
   * - ``sys_latency_n3``, reduced build, three chips
     - at most 24 cycles, 19.9 on average
     - ``make test``
   * - ``sys_hold_g_moved_n2``, ``sys_hold_g_moved_n3``, first beat of
       event 6 after its end word
     - 9,083 and 9,076 cycles (bounds 9,002 to 9,231)
     - ``make test``
   * - ``sys_hold_mark_n2``, ``sys_hold_mark_n3``, link 0 counters
     - ``WINDOW`` 1 and ``LATE`` and ``DUP`` 0 on every chip, ``EVMM`` 1 on
       chip 1, the owner of the damaged copy's event, and 0 on the others
     - ``make test``
   * - ``sys_hold_two_records_n2``, ``sys_hold_two_records_n3``, link 0
       counters at the end
     - ``DUP`` 2 on chip 0, the owner of event 6, and 1 on the others,
       ``WINDOW`` 1 on every chip
     - ``make test``
   * - ``sys_hold_join_n2``, ``sys_hold_join_n3``, held fragments that
       joined their open slot
     - 24 of 24 at ``TIMEOUT`` 20 and 24 of 24 at 16, at N = 2 and 3, none
       late
     - ``make test``
   * - ``sys_hold_behind_open_n2``, ``sys_hold_behind_open_n3``, first
       beat of E after its last end word
     - 23 to 35 cycles (bound 48); before the look-up of L + 1 the copy was
       lost at ``TIMEOUT`` 32 and the records of ``TIMEOUT`` 64 left 54 to
       87 cycles after the end word
     - ``make test``
   * - Slot harness with N free of 1 or 2 (``slots_prove``,
       ``close_assembler``, ``slots_cover``)
     - pass, the first two unbounded (earlier run)
     - ``make formal``
   * - Fault rows M54 to M67
     - 12 killed, M58 and M62 proved equivalent (earlier run)
     - ``make mutants``

The 32 system tests took 290 s of simulation in all, run two at a time, as
the sum of the runner's time for each test.

15 Skid margin
==============

15.1 Unit tests
---------------

The XOFF rule of interface specification section 4.1 is tested with link
sources that keep the word budget of the skid margin and spend all of it.
Besides the word of the first cycle in which it sees XOFF, such a source
presents at most M - 3 words until it sees XOFF deasserted, and its count
starts again at the next XOFF run. The reader of the FIFO is held, so that
XOFF comes from the FIFO alone, and no word may be lost.

The link receiver bench (``dv/unit/link_rx``) runs such a source with its
budget set per run. The reader is held until the source has been stopped by
XOFF for 3,000 cycles (200 in some runs of ``link_rx_margin_worst``) in the
first spell and for 20 to 400 cycles in each later one, and then reads until
XOFF falls and for up to 60 cycles more. The bench's model predicts every
entry, report and dropped word of the receiver. A run fails on a dropped
word, on fewer than two spells, on fewer XOFF rises than half the spells, or
when the source was stopped for fewer cycles in all than the first spell
asks for. The unit tests are listed below.

.. list-table:: Unit tests of the skid margin
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``link_rx_margin_eleven``
     - Fragments of 11 stored words (13 link words) back to back, at M = 64
       with budgets of 59 and 61 words, at M = 245 with 242 and at M = 8
       with 5
   * - ``link_rx_margin_mixed``
     - Fragments of 1 to 40 stored words, with a larger share of five-word
       fragments (most of them cut by the next start word), one-word
       and 4n + 1-word fragments, oversize fragments and garbage between
       fragments, at M = 64, 245, 8 and 3 with budgets of M - 3, and at
       M = 1,023, which acts as 245, with a budget of 242
   * - ``link_rx_margin_worst``
     - At M = 245, 65, 7 and 64, the FIFO filled so that from two entries
       more to one entry fewer than the threshold of floor(M / 2) + 3 are
       free, four runs at each margin, then fragments of five stored words
       each cut by the next start word, the densest packing of section 4.1.
       The bench computes the threshold from the specification

The receiver also asserts that its own XOFF is low in the cycle after the
FIFO holds no more than the three entries of an open fragment (``a_xoff_falls`` in
``lrb_link_rx``, at every FIFO size above four entries). The assertion runs
in every unit and top-level test that contains the receiver.

15.2 Top-level tests
--------------------

The top-level tests (``dv/tb/lrb_tb_xoff_tests.svh``) enable link 0 alone
and send back to back while the record stream is held, so that the slots
fill, the link's fragments wait and its FIFO fills. The record stream is
released once XOFF of link 0 has been high for 3,000 cycles in a row, and
the test fails if it never is. The
slot water mark is set out of reach and the nodes answer at once, so XOFF
comes from the FIFO only. The link bus-functional model
(``dv/bfm/lrb_link_bfm.sv``) keeps the word budget. It counts the words
presented after the first cycle of each XOFF run, and its assertion
``no_word_past_budget_a`` fails on a word beyond the budget. The tests are
listed below.

.. list-table:: Top-level tests of the skid margin
   :header-rows: 1
   :widths: 26 14 10 10 40

   * - Test
     - Build
     - M
     - Budget
     - Fragments
   * - ``top_xoff_well_formed``
     - RoIB-D
     - 64
     - 60
     - 456 of 11 stored words
   * - ``top_xoff_mixed``
     - RoIB-D
     - 64
     - 61
     - 456 of 1 to 40 stored words. One below 11 words is an empty fragment
       cut short, which fails the count check, and one below five is
       dropped as short
   * - ``top_xoff_smallest``
     - RoIB-D
     - 64
     - 61
     - 456 of five stored words, each ended by the next start word, and one
       of 11 words
   * - ``top_xoff_wide_margin``
     - RoIB-D
     - 245
     - 242
     - As ``top_xoff_mixed``
   * - ``top_xoff_narrow_margin``
     - RoIB-D
     - 16
     - 13
     - As ``top_xoff_mixed``
   * - ``top_xoff_reduced_r``
     - Reduced RoIB-R
     - 64
     - 61
     - 264 as in ``top_xoff_mixed``

Each test requires that ``FIFO_OVF`` of link 0 reads zero, polled every 128
cycles and at the end, that no record carries DOFL, and that the records
are exactly the fragments placed, each checked by the reference model. Every
error-log entry popped must be one that the reference model predicts, none
may be ``FIFO_FULL`` or ``FIFO_OVF``, and the predictions never popped must
equal ``LOG_LOST``. The longest run of words after the first cycle of an XOFF
run must equal the budget, so that the source spends all of it at least
once.

15.3 Results
------------

Every test of this section passes (``make test``). The figures below were
measured by ``make test JOBS=3`` on the simulator.

.. list-table:: Results of the unit tests of the skid margin
   :header-rows: 1
   :widths: 26 44 15 15

   * - Test
     - Spells and XOFF rises per run (M, budget)
     - Words dropped
     - Checks
   * - ``link_rx_margin_eleven``
     - 31 and 30 (64, 59), 22 and 22 (64, 61), 28 and 28 (245, 242),
       33 and 33 (8, 5), 1,656 fragments
     - 0
     - 142,903
   * - ``link_rx_margin_mixed``
     - 41 and 44 (64, 61), 35 and 52 (245, 242), 38 and 40 (8, 5),
       26 and 27 (3, 0), 37 and 62 (1,023, 242), 1,799 fragments, 306 of
       them short
     - 0
     - 209,810
   * - ``link_rx_margin_worst``
     - 3 to 13 spells in each of the 16 runs, 2,374 fragments
     - 0
     - 121,211

.. list-table:: Results of the top-level tests of the skid margin
   :header-rows: 1
   :widths: 26 14 12 12 16 10 10

   * - Test
     - Fragments placed, records
     - XOFF runs
     - ``FIFO_OVF``
     - Log entries popped, lost
     - Records with DOFL
     - Checks
   * - ``top_xoff_well_formed``
     - 456
     - 36
     - 0
     - 0, 0
     - 0
     - 23,057
   * - ``top_xoff_mixed``
     - 394
     - 2
     - 0
     - 121, 0
     - 0
     - 29,764
   * - ``top_xoff_smallest``
     - 457
     - 16
     - 0
     - 256, 656
     - 0
     - 19,747
   * - ``top_xoff_wide_margin``
     - 413
     - 47
     - 0
     - 124, 0
     - 0
     - 29,752
   * - ``top_xoff_narrow_margin``
     - 410
     - 2
     - 0
     - 102, 0
     - 0
     - 30,984
   * - ``top_xoff_reduced_r``
     - 238
     - 2
     - 0
     - 66, 0
     - 0
     - 16,272

In ``top_xoff_smallest`` the entries logged for the five-word fragments fill
the log of 256 entries, and the 656 entries lost equal the predictions never
popped.

16 Hold time-out and placement after an ECR
===========================================

16.1 Unit tests
---------------

The assembler bench judges every decision against its own model of the
sequence and slot rules (section 7.1). The model marks a fragment held ahead
of L + 1 as due once ``TIMEOUT`` cycles have passed since the decision that
held it, if G was not newer than L at that decision and no move of G has
counted since. A move of G decided in the three cycles before ``TIMEOUT`` + 2
does not count (interface specification section 5.3). Any other hold falls due
once ``2 x TIMEOUT`` cycles have passed, with the ``TIMEOUT`` in effect. A
fragment sent by its own time-out never carries EVMM and never marks L. When
another link holds the same L1ID ahead of its L + 1 as it is sent, or no
other link is enabled, the model applies the slot rules at its L1ID.
Otherwise the model drops it into ``WINDOW`` where it would open its slot,
and expects L and its mark unchanged, and applies the slot rules in every
other case. Every other link that holds the same L1ID follows it without
EVMM. The bench fails a held fragment that the assembler sends back before
the model marks it due, or with another L1ID or EVMM bit, a decision or
report other than the model's, and a due fragment that is still held 2 x
slots + 64 cycles after it fell due. The assembler may move L of a fragment
let go ahead of L + 1 at its slot decision rather than when it is sent,
because the link is blocked until then. The model also places a damaged fragment
at E, the first L1ID after the next ECR from L, when the link's next fragment
carries E + 1. The scenarios below run at ``TIMEOUT`` 3,000, at the reduced
size (4 links) unless a name ends in 16 (full size) or ``_formal`` (formal
size). Each also states its own expected placements and records.

.. list-table:: Unit tests of the hold time-out and of placement at E
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected outcome
   * - ``assemble_seq_lost_all``, ``assemble_seq_lost_all16``,
       ``assemble_seq_lost_all_formal``
     - Events 1 to 4 on every enabled link 200 cycles apart, none of event
       5, then event 6 and silence. Event 6 is held on every link and placed
       at its own L1ID without EVMM on every link, at least once by a link's
       own hold time-out and otherwise together with another link's. The
       event leaves once, complete, within ``TIMEOUT`` + slots + 16 cycles of
       its first commit, and event 5 never opens
   * - ``assemble_seq_lost_one``
     - The same with one enabled link, then two lost events in a row and
       the next event 4,000 cycles later. Both holds end in a hold time-out
       and nothing is placed as damaged
   * - ``assemble_seq_hold_kept``
     - One enabled link: a forward-damaged copy resolved by the next fragment
       200 cycles before the time-out goes to L + 1 with EVMM and opens no
       event. With the next fragment 300 cycles after the time-out, the held
       fragment is placed at its own L1ID within ``TIMEOUT`` + 16 cycles of
       being sent and before the next fragment is taken. Every link: link 1's
       copy of one event is damaged forward and the link pauses while the
       others move G past its L, then sends its next fragment 200 cycles
       before ``2 x TIMEOUT``. The damaged L1ID never opens an event, and the
       copy is placed at L + 1, where it is late because that event has timed
       out. The next event leaves complete
   * - ``assemble_seq_ecr_candidate``, ``assemble_seq_ecr_candidate16``
     - Every link sends 0x0100_0000 to 0x0100_0008. Link 5 (link 1 at the
       reduced size) sends 0x1200_0000 for 0x0200_0000, outside the window.
       The candidate is judged again at 0x0200_0001 and placed at E =
       0x0200_0000 with EVMM. The four events of the new ECR leave complete,
       with the one EVMM, no late fragment and no duplicate
   * - ``assemble_seq_ecr_held``, ``assemble_seq_ecr_held16``
     - After a clean ECR, the damaged link sends 0x0300_0003 for
       0x0300_0000, inside the window. It is held ahead and resolved by
       0x0300_0001 = E + 1, placed at E with EVMM, and the link's real
       0x0300_0003 is placed at its own L1ID
   * - ``assemble_seq_ecr_behind``
     - The damaged link sends 0x0100_0002 for 0x0200_0000, behind L. It is
       resolved by E + 1 and placed at E with EVMM
   * - ``assemble_seq_ecr_chips3``
     - ``assemble_seq_ecr_candidate`` at N = 3 on chip 2, which owns E. The
       remainder of E + 1 is 0, so the step back to E wraps it
   * - ``assemble_seq_ecr_foreign3``
     - The same on chip 0. E belongs to another chip, and the damaged copy
       is placed there as foreign

The scenarios of the hold time-out are listed below
(``dv/unit/assemble/lrb_assemble_tb_late_tests.svh``). Each starts with events
0 to 4 on every link, 200 cycles apart, unless it says otherwise. A hold that
a scenario names as sent by its own time-out must be sent exactly
``TIMEOUT`` + 2 or ``2 x TIMEOUT`` + 2 cycles after its hold decision, a drop
by it must be reported as a ``WINDOW`` event of its link four cycles after
it is sent, and the bench reads L and its mark from the design as well as
from the model.

.. list-table:: Unit tests of the hold time-out
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected outcome
   * - ``assemble_seq_late_lost``, ``assemble_seq_late_lost16``
     - Event 5 on every link but link 0, then event 6 on link 0 alone, held
       with G newer than its L. It is still held 20 cycles after ``TIMEOUT``,
       is sent at ``2 x TIMEOUT`` + 2 and dropped into ``WINDOW``, and L stays
       4, unmarked. Link 0's own 5, sent after the other links' 6, follows L
       in sequence and is late. Events 5 and 6 close once each, and event 6
       times out without link 0
   * - ``assemble_seq_late_mark``
     - Link 0 sends event 20 in place of event 6 after the other links' 5,
       then stays silent. The hold time-out drops 20 into ``WINDOW``, and 20
       never opens. Link 0's 5 (late), 6 and 7 then follow L in sequence, and
       events 6 and 7 leave complete without EVMM
   * - ``assemble_seq_late_moved``, ``assemble_seq_late_moved16``
     - Event 6 on every link but link 1, held while G equals L, then link
       1's 5, which moves G, and its 7, held with G at its L. Link 1's 7 is
       sent at ``TIMEOUT`` + 2 and dropped into ``WINDOW``, with L left at 5.
       Link 0's 6 is sent at ``2 x TIMEOUT`` + 2 and opens event 6 without
       EVMM, every other holder of 6 follows within one cycle per link
       without EVMM, and no L is marked. Link 1's own 6 then joins, and event
       6 leaves once, complete
   * - ``assemble_seq_late_joint``
     - Links 0 and 1 lose event 5 and hold 6, 50 cycles apart. Link 0's hold
       is sent at ``2 x TIMEOUT`` + 2 and opens 6, and link 1's follows within
       four cycles, both without EVMM, with L at 6 and unmarked. A late copy
       of 5 on each link is then held behind L
   * - ``assemble_seq_late_again``
     - As ``assemble_seq_late_lost``, with the other links' 6 and 7 moving G
       twice during the hold. Their slot of 6 opens late enough that its
       three-quarter release falls after the hold time-out. The hold does
       not restart, and link 0's 6 joins event 6 without EVMM at ``2 x
       TIMEOUT`` + 2, which leaves complete
   * - ``assemble_seq_late_resolved``
     - Links 0 and 2 lose event 5 and hold 6 after G passed L. Link 0's 7
       arrives 100 cycles before ``2 x TIMEOUT`` and resolves its hold as a
       skip without EVMM, which opens 6. Link 2 sends nothing more, and its
       hold is sent at ``2 x TIMEOUT`` + 2 and joins that slot without EVMM
   * - ``assemble_seq_late_unmoved``
     - Five runs in which link 0 holds 6 with G at its L and link 1's 5
       moves G by a decision one to five cycles before ``TIMEOUT`` + 2. At
       one and two cycles the hold is sent at ``TIMEOUT`` + 2, and at four
       and five at ``2 x TIMEOUT`` + 2. At three cycles the scenario accepts
       either, and the model's rule above requires ``TIMEOUT`` + 2. No other
       link holds 6, so every run drops it into ``WINDOW`` with L left at 4
   * - ``assemble_seq_late_spacing``, ``assemble_seq_late_spacing16``
     - Every link but the last holds a different L1ID after G passed its L
       (3 links at the reduced size, 15 at full size), and none is sent 100
       cycles after ``TIMEOUT``. ``TIMEOUT`` is then lowered to 50, so every
       hold falls due at once. Each is sent by its own time-out without
       EVMM, one per cycle in link order, and dropped into ``WINDOW``
   * - ``assemble_seq_late_adjacent``, ``assemble_seq_late_adjacent16``
     - Links 0 and 1 lose event 5 and hold 6 one cycle apart, in both orders.
       The first is sent at ``2 x TIMEOUT`` + 2 and opens 6, and the second
       follows one cycle later as a joint release, both without EVMM and
       with L unmarked. Event 6 leaves complete without EVMM
   * - ``assemble_seq_late_random_reduced``, ``assemble_seq_late_random_full``
     - 600 and 300 random events at a ``TIMEOUT`` of the slot count plus 30
       to 70, with 8 % of fragments lost, 3 % with one of the five low L1ID
       bits flipped, 4 % of events lost on every link and a gap of half a
       ``TIMEOUT`` to three timeouts before one event in five, under random
       readiness of the close queue and random release delays. The run must
       contain at least one release by the hold time-out at ``2 x
       TIMEOUT``, one three-quarter release and one drop by a hold time-out
   * - ``assemble_seq_timeout_lone``, ``assemble_seq_timeout_lone16``
     - Link 0 holds 6 alone with G at L, and in a second run 7 alone after
       the other links' 5. Each is sent at ``TIMEOUT`` + 2 or ``2 x
       TIMEOUT`` + 2 and dropped into ``WINDOW``, no slot opens and L stays
       at 4. Link 0's own 5, 6 and 7 then follow L in sequence, and their
       events leave complete without EVMM
   * - ``assemble_seq_timeout_shared``, ``assemble_seq_timeout_shared16``
     - Links 0 and 1 hold 6 with G at L, and in a second run links 0 to 2
       hold 6 after the other links' 5. The first is sent at ``TIMEOUT`` + 2
       or ``2 x TIMEOUT`` + 2 and opens 6, the others join, all without EVMM,
       and every L is 6, unmarked. A copy of 5 on link 0 is then held behind
       L and dropped at its own timeout
   * - ``assemble_seq_timeout_open``, ``assemble_seq_timeout_open16``
     - Twelve trials each at a ``TIMEOUT`` of 20 and of a quarter of the
       slot count. Event e on every link but one, then e + 1 on that link,
       held after G passed L. In six trials the other links' e + 1 comes 8
       to 18 cycles before the hold falls due, and the held e + 1 must be
       sent in the cycle of the decision that opens its slot. In the other
       six it comes before that link's e + 1, which must be sent one cycle
       after its hold decision. Every trial joins the open slot without
       EVMM, and L is e + 1, unmarked
   * - ``assemble_seq_timeout_equal``, ``assemble_seq_timeout_equal16``
     - ``TIMEOUT`` equal to the slot count, 64 trials. Event e on every link
       but one, whose e + 1 is then held after G passed L. Once e has left
       with TOUT, the other links' e + 1 opens its slot as the only open
       one, at an offset stepped by one cycle (four at full size) over a
       slot count of cycles. At least one trial must open the slot in the
       cycle after the sweep visits its position. In every trial the held
       e + 1 is sent in the cycle of the opening and joins without EVMM
   * - ``assemble_seq_timeout_late``, ``assemble_seq_timeout_late16``
     - Events 5 and 6 on every link but link 0. Once slot 6 has closed on
       its timeout and been released, link 0 sends 6, which is held after G
       passed L. At ``2 x TIMEOUT`` + 2 it is late, 6 never leaves again, and
       L is 6, unmarked, so a copy of 5 is held behind it. Event 7 then
       leaves complete
   * - ``assemble_seq_timeout_single``, ``assemble_seq_timeout_single16``
     - Only the last link enabled. Its 6, held after 4, is sent at
       ``TIMEOUT`` + 2 and opens its event, which leaves complete, without
       EVMM, and the link's 7 follows in sequence
   * - ``assemble_chips_timeout2``, ``assemble_chips_timeout3``
     - N = 2 and 3, each on a chip that owns the held L1ID and on one that
       does not. Link 0 holds 6 alone, newer than G, and every chip drops it
       into ``WINDOW`` at ``TIMEOUT`` + 2 with L left at 4. In a second run
       link 0 holds 6 after the other links' 5 to 7 have closed, not newer
       than G. It is late on the owner and a foreign placement on the other
       chip, and L is 6, unmarked, on both

The compare stage asserts ``a_cmp_past`` and ``a_cmp_ecr_next`` (section
6.2) in every test that contains the assembler. The sequence stage asserts
``a_late_moved`` and ``a_late_span`` on the hold time-out at ``2 x TIMEOUT``,
``a_lone_timed`` and ``a_shared_settled`` on a fragment sent alone by its hold
time-out, and the slot rules assert ``a_rules_lone``, that such a fragment
never opens a slot.

16.2 Top-level tests
--------------------

The top-level tests (``dv/tb/lrb_tb_seqfix_tests.svh``) run at ``TIMEOUT``
3,000. The reference model applies the hold time-out and the placement at E
and checks every record. Each of the tests below also requires one record
per L1ID named, present on exactly the links sent, without TOUT, and with
EVMM exactly on the damaged link.

.. list-table:: Top-level tests of the hold time-out and of placement at E
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``top_seq_hold_timeout``
     - Events 1 to 4 on every link 200 cycles apart, none of event 5, then
       event 6 and silence. Event 6 leaves complete and no record of event 5
       leaves. The first beat of event 6 must follow its last end word within
       ``TIMEOUT`` + slots + 16 + 48 cycles, the closure bound of section 5.3
       and the latency bound, which also covers the commit
   * - ``top_seq_hold_timeout_one``
     - The same with link 2 alone enabled
   * - ``top_seq_hold_resolved``
     - Events 2,700 cycles apart. Link 6's copy of one event names the event
       two ahead and is resolved by the next fragment inside ``TIMEOUT``,
       so it goes to L + 1 with EVMM. An event lost on every link is resolved
       by the next event as a skip, and the held event's record must start
       within 200 cycles of that event's last end word. An event damaged
       alike on every link, so that G stays at L, is resolved by the next
       fragment before a hold time-out and placed at L + 1 with EVMM on every
       link
   * - ``top_seq_ecr_damage``
     - Link 5 damages the first fragment after two ECRs, once outside the
       window (0x1200_0000 for 0x0200_0000) and once ahead inside it
       (0x0300_0003 for 0x0300_0000). Both fragments are placed at the ECR's
       first L1ID with EVMM, and no record of 0x0100_0009 leaves. Read from
       the block, link 5's ``DUP``, ``LATE`` and ``WINDOW`` do not change and
       its ``EVMM`` rises by exactly two
   * - ``top_seq_fix_reduced_r``
     - ``top_seq_hold_timeout`` and then ``top_seq_ecr_damage`` (on link 1)
       on the reduced RoIB-R build

The reference model times a hold from the end word of its fragment and lets
it go at ``TIMEOUT`` or at ``2 x TIMEOUT`` by the rule of interface
specification section 5.3, with the second ``TIMEOUT`` counted from the end
of the first at the ``TIMEOUT`` in effect. A fragment let go by its hold
time-out never carries EVMM and never marks L. Where another link holds the
same L1ID ahead of its L + 1, or no other link is enabled, the model places
it at its own L1ID and every other holder of that L1ID follows it. Otherwise
the model drops it into ``WINDOW`` where it would open a slot, with L
unchanged, and on a chip that does not own the L1ID where that L1ID is newer
than G.

The tests of the hold time-out at ``2 x TIMEOUT`` share one set-up. Four
nodes with 64 credits answer at once, and event 0 is sent on every link and
must leave before events 1 to 4 follow, 200 cycles apart, on every link.
Events 0 to 4 must leave complete. A record whose slot opens with a fragment
that ended at cycle e must start no earlier than e + ``TIMEOUT`` and no later
than e + 48 + ``TIMEOUT`` + 2 x slots + 5 + 48, the latency bound before the
opening and after the close around the closure bound of section 5.4. For a
fragment held for h cycles, h is added to the earliest start and h + 2 + 16
to the latest, where 16 cycles cover the placement after the send time of
section 5.3. No flush or further link word may bring the record out. Each
record with TOUT must be the only record of its L1ID, with the links named
present and the others missing, and no record of these tests may carry EVMM.
A fragment dropped by its hold time-out is judged on its link's ``WINDOW``
counter, read from the block. The counter must be unchanged 64 cycles before
the hold time-out is due, one higher 48 + h + 2 + 16 cycles after the end
word of the fragment, and equal to the model's, and no record of the dropped
L1ID may start up to the latest start that its slot would have had. Read
from the block at the end of every test but the trials, no link's ``EVMM``
counter may have moved. The tests are listed below.

.. list-table:: Top-level tests of the hold time-out at 2 x TIMEOUT
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``top_seq_moved_alone``
     - Event 5 on every link but link 0, then event 6 on link 0 alone, held
       with G newer than its L. Event 5 leaves with link 0 missing. No other
       link and no slot holds 6, so link 0's 6 is dropped with h = ``2 x
       TIMEOUT`` and no record of 6 leaves
   * - ``top_seq_moved_joint``
     - Event 6 on every link but link 1, then link 1's 5, which moves G
       under the holds of 6, and its 7, held with G at its L. Event 5 leaves
       with h = 0 and link 1 alone present. Link 1's 7 is dropped with h =
       ``TIMEOUT`` and leaves no record. Event 6 leaves with h = ``2 x
       TIMEOUT``, placed together by every link that holds it, with link 1
       missing
   * - ``top_seq_moved_next``
     - As ``top_seq_moved_alone``, with link 0's 7 ending between
       ``TIMEOUT`` + 48 and ``2 x TIMEOUT`` - 48 cycles after its 6. The hold
       is resolved as a skip, and events 6 and 7 leave with link 0 alone,
       both timed from the end of 7
   * - ``top_seq_moved_mark``
     - As ``top_seq_moved_alone``, then events 6, 7 and 8 on every link. The
       drop left link 0's L at 4, unmarked, and opened no slot of 6, so link
       0 holds its 6 until its 7 places it as a skip. Events 6, 7 and 8
       leave complete, 6 within 96 cycles of the end word of 7, and link 0's
       ``DUP``, ``LATE``, ``WINDOW`` and ``EVMM`` counters do not move after
       the drop. A marked L, or a slot of 6 opened by the hold time-out,
       would have made link 0's 6 a duplicate or the other links' 6 late
   * - ``top_seq_moved_write``
     - As ``top_seq_moved_alone``, with ``TIMEOUT`` written to 4,000 1,000
       cycles into the second ``TIMEOUT`` of link 0's hold. The second
       ``TIMEOUT`` then counts 4,000 cycles from the end of the first, so
       link 0's 6 is dropped with h = 7,000
   * - ``top_seq_moved_order``
     - Two joint holds of event 6 on every link but link 1, with link 1's 5
       sent after every hold decision. In the first the highest link holds
       100 link cycles before the others, so its time-out falls due first.
       In the second link 0 holds 100 cycles after the others, and
       ``TIMEOUT`` is written to 1,000 half way through the second
       ``TIMEOUT`` of that hold, below the age of every hold, so all fall
       due in one cycle. Each time the other links still hold 6 when the
       first is sent, and event 6 leaves with every holding link present
       and link 1 missing. In the second case the record starts no earlier
       than 1,000 cycles after the write and no later than 2 + 16 + 1,000 +
       2 x slots + 5 + 48 cycles after it. Which link's time-out acted first
       is not seen at the ports
   * - ``top_seq_moved_trials_reduced``
     - Twelve trials on the reduced build, each of four kinds drawn at
       random. A clean trial sends one complete event. In the other three a
       random set of links, neither none nor all, loses an event. In a lone
       trial those links send the next event 100 to 400 cycles after the
       others sent the lost one, and in a joint trial before it, so that the
       others' fragments move G under their holds. Where several links hold
       the next event, both kinds must leave it with h = ``2 x TIMEOUT`` and
       those links present, and where one link holds it alone, its fragment
       is dropped and no record of the event may leave. In a next trial
       those links send the event after it between ``TIMEOUT`` + 48 and
       ``2 x TIMEOUT`` - 48 cycles later, and the held event leaves as a
       skip, timed from that fragment. Every link then meets again at two
       events that leave complete. With eight trials or more every kind
       must be drawn, the model's count of hold time-outs at ``2 x
       TIMEOUT`` must equal the number of lone and joint trials, and its
       count of drops must equal those of them held on one link

Each of ``top_seq_moved_alone``, ``top_seq_moved_joint``,
``top_seq_moved_next``, ``top_seq_moved_mark``, ``top_seq_moved_write`` and
``top_seq_moved_order`` runs on RoIB-D at full size and also on RoIB-R, the
reduced build and the reduced RoIB-R build (names ending in ``_r``,
``_reduced`` and ``_reduced_r``). The long runs ``top_seq_moved_trials``
(RoIB-D at full size) and ``top_seq_moved_trials_reduced_r`` run 100 trials
each in ``make test-long``. The chip and system tests of the hold time-out
are listed in sections 14.2 and 14.3.

The time-out tests (``dv/tb/lrb_tb_timeout_tests.svh``) check the outcome of
the hold time-out where no other link holds the L1ID. They take every record
from the record stream itself, not from the reference model, and require
exactly one record of each event named, with the present and missing bitmaps
and TOUT given below and every error summary byte zero, so no fragment may
carry EVMM. The ``DUP``, ``LATE``, ``WINDOW`` and ``EVMM`` counters of every
link are read from the block before and after the stimulus, and only the
``WINDOW`` counters named may rise, by one. A drop is also found in the error
log as a ``WINDOW`` entry of its link and L1ID, whose ``LOG_TIME`` must lie
between h + 2 and 48 + h + 2 + (links - 1) + 16 + 8 cycles after the end word
of the fragment, where h is the hold time-out and 8 cycles cover the reading
of ``TIME``. The reference model checks every record and counter as in the
other top-level tests. Each test runs on RoIB-D at full size, on RoIB-R and
on the reduced RoIB-R build (names ending in ``_r`` and ``_reduced_r``), with
``TIMEOUT`` at 3,000 and every record answered at once. The tests are listed
below.

.. list-table:: Top-level tests of the hold time-out without another holder
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and expected outcome
   * - ``top_timeout_damaged_silent``
     - Events 0 to 4 on every link, then event 5 with L1ID 9 in the header
       of the last link, a pause of 10,000 link cycles, and events 6 to 10.
       Event 5 leaves with TOUT and the last link missing. The last link's
       fragment is dropped with h = ``2 x TIMEOUT``, no record of 9 starts
       before event 6 arrives, and events 6 to 10 leave complete
   * - ``top_timeout_alone``
     - Event 5 on every link but link 0, then event 6 on link 0 alone, a
       pause, and events 7 and 8 on every link. Event 5 leaves with TOUT and
       link 0 missing, link 0's 6 is dropped with h = ``2 x TIMEOUT`` and
       never leaves, and events 7 and 8 leave complete
   * - ``top_timeout_agree``
     - Event 6 on every link but link 1, then link 1's 5 and 7. Event 5
       leaves with TOUT and link 1 alone, event 6 with TOUT and link 1
       missing. Link 1's 7 is dropped with h = ``TIMEOUT`` and never leaves
   * - ``top_timeout_short``
     - Eight trials at a ``TIMEOUT`` of 20 and eight at a quarter of the
       slot count, events 50 to 300 link cycles apart. In each, event e is
       sent on every link but one and event e + 1 on every link. Event e
       leaves with TOUT and that link missing, event e + 1 complete, and no
       counter moves
   * - ``top_seq_behind_open``
     - Sixteen trials at a ``TIMEOUT`` of 64 and sixteen at 128. In each,
       link 15's copy of event e carries e - 3 and ends 2 to 31 cycles after
       the other links, so it is held behind L while the slot of e is open.
       One more trial sends the damaged copy first. Every record of e
       leaves complete with EVMM on link 15 only, and no WINDOW, LATE or DUP
       count moves
   * - ``top_seq_behind_open_reduced_r``
     - The same at a ``TIMEOUT`` of 16 on the reduced RoIB-R build, link 3's
       copy of event 6 carrying 3 and ending two cycles after the other
       links, and then the damaged copy first for events 7 and 8

16.3 Fragments once the links stop
----------------------------------

The bound tests (``dv/tb/lrb_tb_bound_tests.svh``) check that no fragment
stays in the block once the links stop. Every fragment sent carries a serial
tag in its detector event type word, so that each fragment found in a record
is matched to the one sent. The traffic runs at a ``TIMEOUT`` drawn from
2,000 to 4,000, with 600 events by default, fragments of 0 to 24 data words
and 0 to 3 status words, a skew of up to 6 cycles, 16 nodes of 3 credits,
and random readiness on every output stream. It holds two ECRs and two
windows in which one or two links are disabled for 4 to 16 events. A link
damages or loses 3 % of its fragments, with at least four events between
two faults of one link, in the kinds listed below.

* Lost
* Forward inside the window, 2 to slots / 8 ahead
* Outside the window, with one L1ID bit from log2(slots) + 2 to 23 flipped
* Backward, 2 to slots / 8 behind
* The previous L1ID
* Duplicated

Besides, 3 % of events are lost on every link and 3 % on every link but
one. Events around an ECR, a mask change and the ends of the run carry no
fault.

The traffic ends in a tail of five events. One link ends on a forward-damaged
L1ID of the fourth, and another skips it and sends the fifth alone, so both
hold a fragment ahead of L + 1 after G moved, and no slot of their L1IDs
opens before the hold time-out. Other links may do the same, end
on a backward-damaged L1ID held behind L, or end on a far L1ID whose candidate
lapses. At least one link ends clean. In one tail in three the third event is
lost everywhere, so that G stays at L. Every link then stops, and the block is
judged at the cycle below, counted from the last link word, with every output
stream ready.

``48 + H + 2 + T + 2 x slots + 5 + 48 + 512``

H is the length of the holds, ``2 x TIMEOUT`` unless ``TIMEOUT`` was written
during them, and T is the ``TIMEOUT`` in effect. The sum is the send time of
the hold time-out (interface specification section 5.3), the closure bound
of section 5.4 for a slot that held fragments of one L1ID on several links
open together, the latency bound before the opening and after the close,
and a margin of 512 cycles for the commit, the held fragments of other links
sent first, closes and releases in the slot pipeline and one record per link
queued on the stream. A held fragment whose L1ID no other link holds and no
open slot holds is dropped into ``WINDOW`` by its hold time-out, and the
count of fragments below takes it in. The margin stays well below
``TIMEOUT``, so a hold time-out that acted one ``TIMEOUT`` late fails. The
judgment requires every point below, each read from the ports.

* Each record's fragments are fragments sent, word for word, on the link
  that sent them, none of them sent while the link was disabled, and no
  fragment is in more records than the times it was sent.
* Each L1ID has at most one record, and ``RECORDS`` equals the records on
  the stream, with no record left open.
* For every link, ``FRAGS`` equals its fragments found in records, and the
  fragments it sent while enabled equal those found in records plus
  ``DUP``, ``LATE``, ``WINDOW``, ``SHORT`` and ``FOREIGN``.
* ``SLOTS_USED`` reads 0 and ``FREE_PAGES`` the page count.

The block is judged twice in each test, once in a tail just before the
second ECR, after which the traffic resumes, and once at the end. The
reference model then drains the block and checks every record and counter
as in every top-level test. The tests are listed below.

.. list-table:: Bound tests
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Build and variant
   * - ``top_bound_d``, ``top_bound_d_s2``
     - RoIB-D at full size, two seeds
   * - ``top_bound_r``, ``top_bound_r_s2``
     - RoIB-R at full size, two seeds
   * - ``top_bound_reduced``, ``top_bound_reduced_s2``
     - Reduced RoIB-D, two seeds
   * - ``top_bound_reduced_r``, ``top_bound_reduced_r_s2``
     - Reduced RoIB-R, two seeds
   * - ``top_bound_reduced_t72000``
     - Reduced RoIB-D at ``TIMEOUT`` 72,000, the reset value, with 400
       events
   * - ``top_bound_d_t130048``
     - RoIB-D at ``TIMEOUT`` 130,048, the largest, so that ``2 x TIMEOUT``
       passes the 17-bit stamps, with 400 events or more
   * - ``top_bound_d_tdisable``, ``top_bound_reduced_tdisable``
     - The lowest link that holds a fragment in the tail is disabled half
       way through the first ``TIMEOUT`` of the holds, and enabled again
       after the judgment
   * - ``top_bound_r_twrite``, ``top_bound_reduced_r_twrite``
     - ``TIMEOUT`` is written to 0.8 to 1.5 times its value half way
       through the first ``TIMEOUT`` of the holds at the first judgment, and
       half way through the second at the last
   * - ``top_bound_d_long``, ``top_bound_r_long``,
       ``top_bound_reduced_long``, ``top_bound_reduced_r_long``
     - The four builds with 3,000 events each, in ``make test-long``

The tests at the largest and reset ``TIMEOUT`` and the variants keep the
third event of the tail.

16.4 Results
------------

The figures below were measured on the present sources by
``scripts/run_tests``, the runner of ``make test`` and ``make test-long``,
two tests at a time on the simulator, with the manifests of each target.
Every top-level test of this section passes, the long runs included. Every
unit test passes except ``assemble_seq_timeout_open`` and
``assemble_seq_timeout_open16``, which fail (``make test``). At both short
timeouts the bench reports held fragments sent while its model still holds
them and no trial that joins by the hold time-out, where the assembler now
lets every held fragment go at once because an open slot holds its L1ID. Their row below is from the run before that
change of the assembler. The other unit tests gave
the figures below again. In the unit tests the counts of hold time-outs are
those of the bench's model, which judges each fragment sent back by the
assembler.

.. list-table:: Results of the unit tests of section 16
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Outcome
     - Checks
   * - ``assemble_seq_lost_all``
     - 4 links placed by their own hold time-out
     - 210,364
   * - ``assemble_seq_lost_all16``
     - 11 links placed by their own hold time-out, 5 with another link's
     - 571,112
   * - ``assemble_seq_lost_all_formal``
     - 2 links placed by their own hold time-out
     - 150,244
   * - ``assemble_seq_lost_one``
     - 2 hold time-outs, no placement as damaged
     - 290,850
   * - ``assemble_seq_hold_kept``
     - 1 hold time-out, 2 placements at L + 1 as damaged, 1 late
     - 324,327
   * - ``assemble_seq_ecr_candidate``, ``assemble_seq_ecr_candidate16``
     - 1 candidate placed at E in each
     - 52,026 and 140,966
   * - ``assemble_seq_ecr_held``, ``assemble_seq_ecr_held16``
     - 1 held fragment placed at E in each
     - 78,966 and 214,934
   * - ``assemble_seq_ecr_behind``
     - 1 fragment behind L placed at E
     - 51,991
   * - ``assemble_seq_ecr_chips3``, ``assemble_seq_ecr_foreign3``
     - 1 candidate placed at E in each, foreign on chip 0
     - 51,865 and 50,872

The fragments let go by the hold time-outs in the scenarios of the hold
time-out are listed below. A fragment is counted as taken along when another
link's hold time-out sent it, at either length, and as dropped when its own
hold time-out dropped it into ``WINDOW``. The figures were measured by ``make
test`` on the assembler manifest.

.. list-table:: Results of the unit tests of the hold time-out
   :header-rows: 1
   :widths: 30 12 12 12 12 22

   * - Test
     - Sent by its own time-out at ``2 x TIMEOUT``
     - Taken along
     - Fallen due at ``TIMEOUT``
     - Dropped
     - Checks
   * - ``assemble_seq_late_lost``, ``assemble_seq_late_lost16``
     - 1 and 1
     - 0 and 0
     - 0 and 0
     - 1 and 1
     - 241,394 and 625,543
   * - ``assemble_seq_late_mark``
     - 1
     - 0
     - 0
     - 1
     - 170,009
   * - ``assemble_seq_late_moved``, ``assemble_seq_late_moved16``
     - 1 and 1
     - 2 and 14
     - 1 and 1
     - 1 and 1
     - 161,600 and 417,354
   * - ``assemble_seq_late_joint``
     - 1
     - 1
     - 0
     - 0
     - 240,050
   * - ``assemble_seq_late_again``
     - 1
     - 0
     - 0
     - 0
     - 206,809
   * - ``assemble_seq_late_resolved``
     - 1
     - 0
     - 0
     - 0
     - 244,989
   * - ``assemble_seq_late_unmoved``
     - 2
     - 0
     - 3
     - 5
     - 806,415
   * - ``assemble_seq_late_spacing``, ``assemble_seq_late_spacing16``
     - 3 and 15
     - 0 and 0
     - 0 and 0
     - 3 and 15
     - 101,783 and 260,059
   * - ``assemble_seq_late_adjacent``, ``assemble_seq_late_adjacent16``
     - 2 and 2
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 331,578 and 860,110
   * - ``assemble_seq_late_random_reduced``,
       ``assemble_seq_late_random_full``
     - 3 and 5
     - 8 and 41
     - 9 and 15
     - 3 and 5
     - 733,279 and 1,712,526
   * - ``assemble_seq_timeout_lone``, ``assemble_seq_timeout_lone16``
     - 1 and 1
     - 0 and 0
     - 1 and 1
     - 2 and 2
     - 268,401 and 709,233
   * - ``assemble_seq_timeout_shared``,
       ``assemble_seq_timeout_shared16``
     - 1 and 1
     - 3 and 3
     - 1 and 1
     - 0 and 0
     - 445,792 and 1,196,092
   * - ``assemble_seq_timeout_open``, ``assemble_seq_timeout_open16``
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 57,008 and 375,833
   * - ``assemble_seq_timeout_equal``, ``assemble_seq_timeout_equal16``
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 277,426 and 2,275,187
   * - ``assemble_seq_timeout_late``, ``assemble_seq_timeout_late16``
     - 1 and 1
     - 0 and 0
     - 0 and 0
     - 0 and 0
     - 240,522 and 629,339
   * - ``assemble_seq_timeout_single``,
       ``assemble_seq_timeout_single16``
     - 0 and 0
     - 0 and 0
     - 1 and 1
     - 0 and 0
     - 82,027 and 222,499
   * - ``assemble_chips_timeout2``, ``assemble_chips_timeout3``
     - 2 and 2
     - 0 and 0
     - 2 and 2
     - 2 and 2
     - 686,694 and 679,324

In the random runs 45 and 91 held fragments were let go by the three-quarter
release, and 195 and 354 were resolved as skips. In ``assemble_seq_timeout_open``
and its full-size run, 12 held fragments in each were let go by the decision
that opened their slot and 12 one cycle after their own hold decision. In
``assemble_seq_timeout_equal`` and its full-size run all 64 went at the
opening, and one trial in each opened its slot in the cycle after the sweep's
visit.

The top-level tests of the hold time-out at ``TIMEOUT`` and of placement at E
gave the results below.

.. list-table:: Results of the top-level tests of section 16
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - Outcome
     - Checks
   * - ``top_seq_hold_timeout``
     - 5 records. Event 6 started 3,041 cycles after its last end word
       (bound 3,320)
     - 1,155
   * - ``top_seq_hold_timeout_one``
     - 5 records. Event 6 started 3,023 cycles after its last end word
       (bound 3,320)
     - 705
   * - ``top_seq_hold_resolved``
     - 13 records
     - 2,203
   * - ``top_seq_ecr_damage``
     - 17 records, ``EVMM`` of link 5 up by two, nothing dropped
     - 2,735
   * - ``top_seq_fix_reduced_r``
     - 22 records. Event 6 started 3,026 cycles after its last end word
       (bound 3,128)
     - 1,212

The records of the held events in the top-level tests of the hold time-out
at ``2 x TIMEOUT`` are listed below. Each figure gives the cycles from the
earliest allowed start to the first beat, of the cycles that the bounds of
section 16.2 allow. A fragment dropped by its hold time-out left no record,
and its link's ``WINDOW`` counter rose by one. RoIB-R gave the same figures
as RoIB-D at each size.

.. list-table:: Results of the top-level tests of the hold time-out at 2 x TIMEOUT
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Test, record
     - Full size
     - Reduced
     - Checks, full size
     - Checks, reduced
   * - ``top_seq_moved_alone``, event 6
     - dropped
     - dropped
     - 1,371
     - 475
   * - ``top_seq_moved_joint``, events 5 and 6 (7 dropped)
     - 115 of 613 and 47 of 631
     - 78 of 229 and 74 of 247
     - 1,415
     - 507
   * - ``top_seq_moved_next``, event 6
     - 67 of 613
     - 30 of 229
     - 1,454
     - 534
   * - ``top_seq_moved_mark``, event 6 after the drop
     - 40 cycles after the end word of 7 (bound 96)
     - 25 cycles after it
     - 1,775
     - 627
   * - ``top_seq_moved_write``, event 6
     - dropped
     - dropped
     - 1,372
     - 476
   * - ``top_seq_moved_order``, event 6 of each case
     - 47 of 631 and 119 of 586
     - 74 of 247 and 82 of 202
     - 2,800
     - 996

The trials are listed below. The hold time-outs at ``2 x TIMEOUT`` are
counted by the reference model, and those that dropped a fragment held on
one link alone are given after them.

.. list-table:: Results of the hold time-out trials
   :header-rows: 1
   :widths: 30 26 16 14 14

   * - Test
     - Trials (clean, lone, joint, next)
     - Hold time-outs at ``2 x TIMEOUT``, dropped
     - Checks
     - Target
   * - ``top_seq_moved_trials_reduced``
     - 12 (2, 5, 2, 3)
     - 7, 3
     - 2,068
     - ``make test``
   * - ``top_seq_moved_trials``
     - 100 (19, 34, 23, 24)
     - 57, 0
     - 38,593
     - ``make test-long``
   * - ``top_seq_moved_trials_reduced_r``
     - 100 (24, 24, 30, 22)
     - 54, 16
     - 13,806
     - ``make test-long``

The time-out tests gave the results below. Each drop is given as the cycles
from the earliest allowed ``LOG_TIME`` of its ``WINDOW`` entry to the stamp,
of the cycles that the bounds of section 16.2 allow. RoIB-R gave the same
figures as RoIB-D at full size.

.. list-table:: Results of the top-level tests of the hold time-out without another holder
   :header-rows: 1
   :widths: 30 20 20 15 15

   * - Test, drop
     - Full size
     - Reduced RoIB-R
     - Checks, full size
     - Checks, reduced
   * - ``top_timeout_damaged_silent``, the last link's 9
     - 32 of 87
     - 17 of 75
     - 2,345
     - 801
   * - ``top_timeout_alone``, link 0's 6
     - 14 of 87
     - 14 of 75
     - 1,904
     - 648
   * - ``top_timeout_agree``, link 1's 7
     - 14 of 87
     - 14 of 75
     - 1,672
     - 584
   * - ``top_timeout_short``, 16 trials
     - no drop, every event e + 1 complete
     - no drop, every event e + 1 complete
     - 6,097
     - 2,027

The bound tests are listed below. Of the two judgments of each test, the
one with the smaller margin is given, as the cycles from the last link word
to the last record beat and to the judgment. The records are those of the
whole run.

.. list-table:: Results of the bound tests
   :header-rows: 1
   :widths: 30 12 10 24 12 12

   * - Test
     - ``TIMEOUT``
     - Records
     - Last beat, judgment
     - Checks
     - Target
   * - ``top_bound_d``
     - 3,274
     - 595
     - 10,017, 10,949
     - 138,774
     - ``make test``
   * - ``top_bound_d_s2``
     - 2,835
     - 598
     - 5,816, 9,632
     - 133,477
     - ``make test``
   * - ``top_bound_r``
     - 3,290
     - 604
     - 10,039, 10,997
     - 132,871
     - ``make test``
   * - ``top_bound_r_s2``
     - 2,832
     - 599
     - 8,779, 9,623
     - 166,553
     - ``make test``
   * - ``top_bound_reduced``
     - 2,063
     - 597
     - 6,233, 6,932
     - 47,536
     - ``make test``
   * - ``top_bound_reduced_s2``
     - 3,394
     - 600
     - 10,279, 10,925
     - 50,381
     - ``make test``
   * - ``top_bound_reduced_r``
     - 2,130
     - 599
     - 6,481, 7,133
     - 48,318
     - ``make test``
   * - ``top_bound_reduced_r_s2``
     - 2,863
     - 597
     - 2,724, 9,332
     - 51,124
     - ``make test``
   * - ``top_bound_reduced_t72000``
     - 72,000
     - 402
     - 216,071, 216,743
     - 32,988
     - ``make test``
   * - ``top_bound_d_t130048``
     - 130,048
     - 706
     - 390,312, 391,271
     - 195,731
     - ``make test``
   * - ``top_bound_d_tdisable``
     - 3,917
     - 596
     - 12,042, 12,878
     - 158,866
     - ``make test``
   * - ``top_bound_reduced_tdisable``
     - 2,061
     - 596
     - 6,255, 6,926
     - 41,479
     - ``make test``
   * - ``top_bound_r_twrite``
     - 3,835, written to 5,634 and 4,942
     - 604
     - 14,011, 14,846
     - 134,896
     - ``make test``
   * - ``top_bound_reduced_r_twrite``
     - 3,507, written to 3,982 and 5,174
     - 599
     - 13,940, 14,598
     - 44,300
     - ``make test``
   * - ``top_bound_d_long``
     - 3,097
     - 2,946
     - 9,521, 10,418
     - 801,602
     - ``make test-long``
   * - ``top_bound_r_long``
     - 2,708
     - 2,943
     - 8,385, 9,251
     - 711,869
     - ``make test-long``
   * - ``top_bound_reduced_long``
     - 3,816
     - 2,942
     - 3,714, 12,191
     - 203,605
     - ``make test-long``
   * - ``top_bound_reduced_r_long``
     - 3,254
     - 2,945
     - 5,948, 10,505
     - 201,924
     - ``make test-long``

17 Timeout sweep order and closure
==================================

17.1 Unit tests
---------------

Interface specification section 5.4 has each sweep round judge the slots at
its reference time and close those overdue then in L1ID order, and bounds
the closure of a slot opened at t0 by t0 + ``TIMEOUT`` + 2 x slots + 5. In
every cycle of every assembler test that runs the sweep, the bench requires
each open slot to close within ``TIMEOUT`` + 2 x slots + 10 cycles of the
take of its opening commit, or of the ``TIMEOUT`` write for a slot open
across one. This is the bound of section 5.4 counted from the take instead
of the opening. The scenarios below drive slots that fall due together and
compare the order of the TOUT records with the L1ID order that the scenario
sent. To place a ``TIMEOUT`` write at a
chosen point of a round, the bench reads the sweep's round position
(``u_timeout.round_pos_q``). The position times the stimulus only, and every
expected value comes from the scenario and the model. Each scenario runs at
the reduced size, and those named with 16 at full size as well.

.. list-table:: Unit tests of the sweep
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected outcome
   * - ``assemble_sweep_filed``, ``assemble_sweep_filed16``
     - Half the slot count of events, opened 25 cycles apart on every link
       but link 1 under a ``TIMEOUT`` of 60,000. ``TIMEOUT`` is lowered to
       300 a quarter of the way into a round, so every slot is overdue at the
       next reference time, and the TOUT records leave in L1ID order
   * - ``assemble_sweep_running``, ``assemble_sweep_running16``
     - Runs of eight consecutive L1IDs on separate links, opened
       interleaved, so that slots far apart in the round fall due within a
       cycle of each other, from 8 cycles after a round's reference time on,
       by the running count alone. The TOUT records leave in L1ID order, and
       none closes before the round after that reference time
   * - ``assemble_sweep_behind``
     - An event older than the oldest open one opens after it, behind the
       start of the rounds run since, and a ``TIMEOUT`` write in mid-round
       makes it overdue with the newer ones. Its record leaves first
   * - ``assemble_sweep_bound``, ``assemble_sweep_bound16``
     - The worst case of the bound: the oldest and the newest slot that can
       be open at once (L1IDs slots - 2 apart) fall due together one cycle
       after a round's reference time. The next round closes the newest
       last, no earlier than 2 x slots - 2 cycles after that reference time,
       and within the bound

17.2 Top-level tests
--------------------

The top-level tests (``dv/tb/lrb_tb_order_tests.svh``) have the reference
model judge every TOUT record. The model sees a slot open with the end word
that opens it, and allows 48 cycles, the latency bound, both for the block
to open the slot after that word and for the record to start after the slot
closes. No older event whose latest due time lies at or before the record's
earliest due time may still wait for its record when the record starts. The
record must start within 48 cycles of the later of two times: the bound of
section 5.4, with the opening taken 48 cycles after the end word (or at the
``TIMEOUT`` write, for a slot open across one), and the cycle after the end
of the record before it. The test also requires the records to carry TOUT
with the silent link missing and to leave in the L1ID order sent, and the
error log to match the model. Each test runs on RoIB-D at full size and on
the reduced build. The tests are listed below.

.. list-table:: Top-level tests of the sweep
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``top_order_timeout_write``, ``top_order_timeout_write_reduced``
     - Eight trials of half the slot count of events on every link but link
       1, 25 cycles apart, under a ``TIMEOUT`` of 60,000. After a wait of 300
       cycles in the first trial and of 0 to 300 cycles in the others,
       ``TIMEOUT`` is written to 300, so the write meets the sweep at
       several points of its round
   * - ``top_order_running``, ``top_order_running_reduced``
     - Links 0 to 2 enabled. Events of two data words back to back on link
       0, with link 2 five cycles behind and link 1 silent, for three
       quarters of the slot count, under a ``TIMEOUT`` of 1,440 cycles at
       full size and 360 reduced, set before the first event. The
       slots fall due in L1ID order 15 cycles apart while later ones still
       open

17.3 Results
------------

Every test of this section passes (``make test``). The figures below were
measured by ``make test JOBS=3`` on the simulator.

.. list-table:: Results of the sweep tests
   :header-rows: 1
   :widths: 36 44 20

   * - Test
     - TOUT records, all in L1ID order
     - Checks
   * - ``assemble_sweep_filed``
     - 32
     - 83,104
   * - ``assemble_sweep_filed16``
     - 128
     - 838,154
   * - ``assemble_sweep_running``
     - 24
     - 23,139
   * - ``assemble_sweep_running16``
     - 120
     - 318,744
   * - ``assemble_sweep_behind``
     - 9
     - 18,269
   * - ``assemble_sweep_bound``, ``assemble_sweep_bound16``
     - 2 in each
     - 11,374 and 109,952
   * - ``top_order_timeout_write``
     - 1,024 in 8 trials, each judged by the model, 1,024 log entries
       matched
     - 86,542
   * - ``top_order_timeout_write_reduced``
     - 256 in 8 trials, 256 log entries matched
     - 10,528
   * - ``top_order_running``
     - 192, 192 log entries matched
     - 7,674
   * - ``top_order_running_reduced``
     - 48, 48 log entries matched
     - 1,999

18 Pin reset release order
==========================

18.1 Stimulus and checks
------------------------

The register block and the datapath each leave the pin reset through a
two-flop reset synchronizer. Both are reset by ``rst_ni``, and the
datapath's synchronizer is held clear while the register block's is in reset
(interface specification sections 11 and 16.3). ``top_reset_release`` (RoIB-D) and ``top_reset_release_r``
(reduced RoIB-R) make four pin resets in one run. Two-state simulation never
shows a first flop that resolves late, so the test holds the first flop of
one synchronizer low over the first edge of its run, the first edge with
its reset input high and its hold low (a force on ``sync_q`` of
``u_core_rst`` or ``u_dp_rst``), and then releases it to the chain. At every
falling edge from the rise of ``rst_ni`` the test counts the cycles that
each chain spends between the start of its run and its output rising. The resets are listed below.

.. list-table:: Pin resets of top_reset_release
   :header-rows: 1
   :widths: 30 70

   * - Straps and forced flop
     - Expected outcome
   * - N = 1, none
     - Each chain takes 2 cycles. XOFF falls within 200 cycles of the rise
       of ``rst_ni``, and four events leave as records checked by the
       reference model
   * - N = 2, none
     - Each chain takes 2 cycles. The chip leaves reset held
   * - N = 2, register chain
     - The register chain takes 3 cycles and the datapath chain 2. The chip
       leaves reset held
   * - N = 2, datapath chain
     - The register chain takes 2 cycles and the datapath chain 3. The chip
       leaves reset held

After each reset with N = 2, ``STATUS`` must read HELD and BUSY with the
datapath out of reset, and XOFF must be high on every link and BUSY high in
every cycle from the rise of ``rst_ni`` to the RUN write. Words driven onto
every link while the chip is held (an event and a fragment cut short) must
be discarded, so ``SLOTS_USED`` reads 0 and ``FREE_PAGES`` the page count.
After RUN four events are sent, the records must be chip 0's share of them
as the reference model predicts, and its first record must leave complete.
The expected values come from the specification: two cycles per
synchronizer, one more for a late first flop, and HELD after every pin reset
with straps above N = 1.

The top asserts ``a_registers_leave_first`` (section 6.1) in every
top-level test, so the datapath is never out of reset while the registers
are in it.

18.2 Results
------------

Both tests pass (``make test``). The figures below were measured by ``make
test JOBS=3`` on the simulator, and are the same in both builds. The cycle
in which the datapath chain's output rises is reported, not judged.

.. list-table:: Results of top_reset_release and top_reset_release_r
   :header-rows: 1
   :widths: 34 22 22 22

   * - Forced flop
     - Register chain (cycles)
     - Datapath chain (cycles)
     - Datapath chain out, cycles after ``rst_ni`` rises
   * - None (N = 1 and N = 2)
     - 2
     - 2
     - 4
   * - Register chain
     - 3
     - 2
     - 5
   * - Datapath chain
     - 2
     - 3
     - 5

Over the three held releases the testbench's monitor of the held state
watched 1,044 cycles in each build, with XOFF high on every link and BUSY
high in every one. ``top_reset_release`` made 4,972 checks and
``top_reset_release_r`` 1,160.

19 Test manifests
=================

Every test is one line of a manifest, which gives its file list, top module,
options and seed. ``make test`` runs the tests of every ``dv/**/tests.txt``
on the simulator, and ``make coverage`` runs the same tests in Verilator
except those of ``dv/sys/tests.txt`` (section 2.4). ``make test-long`` runs
the long runs of every ``dv/**/long_tests.txt``, which are not part of
continuous integration. The tests of each manifest are counted as its lines
that name a test once comments and blank lines are removed, as
``scripts/run_tests --list`` reads them. The counts are listed below.

.. list-table:: Tests per manifest
   :header-rows: 1
   :widths: 40 40 20

   * - Manifest
     - Testbench
     - Tests
   * - ``dv/unit/assemble/tests.txt``
     - Assembler
     - 153
   * - ``dv/unit/csr/tests.txt``
     - Register block
     - 16
   * - ``dv/unit/decide/tests.txt``
     - Decision table
     - 40
   * - ``dv/unit/dispatch/tests.txt``
     - Dispatcher
     - 14
   * - ``dv/unit/link_rx/tests.txt``
     - Link receiver
     - 25
   * - ``dv/unit/own/tests.txt``
     - Ownership unit
     - 2
   * - ``dv/unit/page_buf/tests.txt``
     - Page store
     - 19
   * - ``dv/unit/record/tests.txt``
     - Record builder
     - 9
   * - ``dv/unit/robreq/tests.txt``
     - Request builder
     - 14
   * - ``dv/unit/throttle/tests.txt``
     - Throttle
     - 2
   * - ``dv/unit/wrappers/tests.txt``
     - RAM and FIFO wrappers
     - 4
   * - ``dv/bfm/tests.txt``
     - Bus-functional model self-test
     - 1
   * - ``dv/formal/tests.txt``
     - Formal harnesses in simulation (section 1.6)
     - 6
   * - ``dv/tb/tests.txt``
     - Top level (``lrb_tb_top``)
     - 149
   * - ``dv/perf/tests.txt``
     - Latency, throughput and capacity benches
     - 7
   * - ``dv/sys/tests.txt``
     - System testbench (section 14.3)
     - 34
   * - All ``tests.txt``, ``make test``
     -
     - 495
   * - ``dv/tb/long_tests.txt``
     - Top level (``lrb_tb_top``)
     - 8
   * - ``dv/perf/long_tests.txt``
     - Throughput and capacity benches
     - 3
   * - ``dv/sys/long_tests.txt``
     - System testbench
     - 2
   * - All ``long_tests.txt``, ``make test-long``
     -
     - 13
