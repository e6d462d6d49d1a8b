============
Verification
============

The unit and top-level testbenches are described with their tests in the
manifests ``dv/**/tests.txt``. This document covers the formal proofs of
``make formal``, which check at the formal configuration (2 links, 4 slots,
8 pages, 2 nodes, 4 decision entries) the properties that simulation misses
most easily, the line and branch coverage of ``make coverage``, and the
tests of decision forwarding under load, register wait states, the decision
sweep's pass time, the assertions of the top level and the assembler, and
the node choice of the dispatcher.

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
       handed to the record builder once per opening with an L1ID of its own
       slot, and is shown open only after it opened, for every sequence of
       close requests. A slot opened and completed in one pass counts as an
       opening.
     - ``lrb_assemble``
     - smtbmc, Yices, k-induction
     - unbounded (k = 10)
   * - ``slots_cover``
     - Reached: a slot opened and completed in one pass (cycle 7), all four
       slots in use (13), a released slot opened again (15) and closed
       again (16)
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
       t0 + ``TIMEOUT`` + slots + 16 (section 5.4 of the interface
       specification), for any ``TIMEOUT`` from the slot count to 130,048
       and any t0
     - ``lrb_timeout``
     - smtbmc, Bitwuzla, k-induction
     - unbounded (k = 10)
   * - ``close_assembler``
     - The assembler's guarantees to the sweep: a close request is taken at
       once and has closed its slot 4 cycles later unless the slot opened
       again in the last two of them, a slot is shown open
       only from a cycle with ``open_valid_o`` for a slot that was not open,
       and the oldest slot is its L1ID modulo the slot count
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
slot (``u_tag``), and the pointers of the close queue follow its count. The
base case runs to depth 10 so that it also holds the planted faults of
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
in BMC mode to depth 14 (``decide_bmc``). Depth 14 was the depth of the decision BMC before the
unbounded harness, and it holds both planted faults of section 1.7, which
show at cycles 8 and 9.

Closure is proven in two parts. ``close_sweep`` runs the sweep against a
model of the assembler that keeps exactly the guarantees proven by
``close_assembler``. In the model a slot opens and closes at any time, and a
close request has closed its slot 4 cycles later unless the slot opened
again in the last two of those cycles. The
invariants tie the sweep's stored open time to the cycles since the slot
opened (``u_timeout.now_q`` and the open-time array), state that a round
visits every slot once from its start slot (``round_pos_q``, ``visit_q``,
``check_slot_q``), and that an open slot's age is at most ``TIMEOUT`` plus
the cycles since a check last found it not overdue, while a check that finds
it overdue is followed by its close request and its close. Together the two
jobs prove the bound of section 5.4 for slots opened at any time. The
harness ``lrb_fv_slots`` with ``CloseBound`` set also checks the whole bound
on the two units together in simulation (``fv_close``).

1.4 Bounded proofs
------------------

``pages_order`` is the one bounded proof. Its reach was measured with cover
statements in its harness, run in cover mode. On the RTL before the page writer's input
stage, ``pages_order`` took all
eight pages within depth 14 (cycle 11, ``c_pages_exhausted``) and read a
chain to its end (cycle 10, ``c_chain_read``), but it cannot also drain the eight pages, which
takes at least eight more cycles of the chain walk.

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
(``fv_decide``, longest wait 544 cycles over 20,000 cycles in ``make test``).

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
longest job bounds the wall time of the target. Earlier runs raced ABC BMC3
beside smtbmc on ``slots`` and ``pages_order``, but smtbmc was ahead in
both, so the second engine was dropped to leave its core to the other
jobs.

The last run of ``make formal`` in a working tree, with ``FORMAL_JOBS`` at
4 on a machine shared with other work (load average falling from about 14
to 6 on its 8 cores), took 568 s of wall time and 1,303 s of CPU time, and
every job passed. ``decide_bmc`` was the longest job and set the wall time.
The job times of the last run are listed below.

.. list-table:: Job times (``make formal``)
   :header-rows: 1
   :widths: 24 24 26 26

   * - Job
     - Reach
     - Wall time
     - CPU time
   * - ``decide_bmc``
     - depth 14
     - 568 s
     - 523 s
   * - ``decide_cover``
     - cover, depth 17
     - 408 s
     - 364 s
   * - ``slots_cover``
     - cover, depth 17
     - 231 s
     - 191 s
   * - ``pages_order``
     - depth 14
     - 107 s
     - 85 s
   * - ``close_assembler``
     - unbounded
     - 59 s
     - 56 s
   * - ``slots_prove``
     - unbounded (k = 10)
     - 26 s
     - 28 s
   * - ``close_sweep``
     - unbounded
     - 26 s
     - 27 s
   * - ``pages_counts``
     - unbounded (k = 11)
     - 21 s
     - 27 s
   * - ``credit``
     - unbounded
     - 3 s
     - 2 s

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

Each job was run on a copy of the RTL with one line changed, to show that it
can fail. The copies are not kept. The rows of ``pages_counts`` and
``pages_order`` were run on the RTL with the writer's input stage and commit
queue, the others on the RTL before it. The faults and the results are listed
below, with the cycle of the counterexample. The rows of ``slots_prove``
and ``decide_bmc`` were run on the RTL of this release, the latter in BMC
mode to depth 10.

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
     - ``f_grant_within_credit`` fails, cycle 4
   * - ``credit``
     - ``lrb_dispatch.sv``
     - A returned credit leaves the outstanding count unchanged
     - ``f_count_agrees`` fails, cycle 6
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
   * - ``close_sweep``
     - ``lrb_timeout.sv``
     - A slot is taken as overdue 24 cycles late
     - ``f_age_follows`` fails, cycle 8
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

The page harness leaves ``hold_due_i`` of the page buffer at its default of
zero and ``commit_wait_o`` open, so the wait of a tail behind a held fragment
of the assembler is not part of the page proofs.

The harnesses see ports and the internal signals named above. A page that
is held by a chain but never read is checked by the counts and by its head,
not by its tag. The slot proof observes an opening in one pass at the close
queue of the assembler, so it relies on that queue's push and not on a port.

That every dispatched record gets its decision within the stated bound is
checked in simulation only. The bound of 512 cycles lies far beyond any depth
that a bounded proof of the decision harness reaches. A SymbiYosys run of
the harness in BMC mode with Yices on the earlier sweep, started by hand
outside ``make formal``,
reached depth 11 in 21 s and depth 12 in 78 s, while one reassignment followed by a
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
one coroutine of about 175,000 lines of C++, and that one function took the
compiler 31 to over 50 minutes. Out of line, the largest function is the
coverage set-up of about 18,000 lines, and the files compile in parallel.
The unit testbenches stay inlined, because out of line Verilator refuses the
mix of blocking and non-blocking assignments to one variable that some of
them use. The assembler's unit testbench inlines into one coroutine of about
232,000 lines, so its three builds are compiled without optimization
(``-O0``). They then take 2 minutes of processor time instead of more than
15, and their 60 tests ran for 3.5 minutes in all in the run of section
2.6, the longest for 76 seconds. Every other build compiles
at Verilator's default optimization (``-Os``). With ``-O1`` neither the
build nor the run time of ``lrb_tb_top`` changed by more than 10 %.

The build times of the three ``lrb_tb_top`` builds with coverage are listed
below, each measured alone at four compile jobs while other work loaded the
machine (load average 15 to 27 on 8 cores). Processor time is the better
guide, because wall time grew with the load.

.. list-table:: Verilator builds of ``lrb_tb_top`` with coverage
   :header-rows: 1
   :widths: 34 22 22 22

   * - File list
     - Processor time
     - Wall time
     - Inlined, earlier builds
   * - ``dv/tb/tb_reduced.f``
     - 131 s
     - 2.4 min
     - 31 min; not finished after 45 min in a rerun
   * - ``dv/tb/tb_d.f``
     - 207 s
     - 4.3 min
     - 37 min
   * - ``dv/tb/tb_r.f`` (three jobs)
     - 336 s
     - 14.2 min
     - over 50 min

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
over all 267 tests of ``dv/**/tests.txt``, the top-level tests of RoIB-D and
RoIB-R at full size included, in a clean clone under ``make ci``.

.. list-table:: Line and branch coverage of the RTL
   :header-rows: 1
   :widths: 30 20 20 30

   * - Points
     - Covered
     - Total
     - Coverage
   * - Line
     - 779
     - 781
     - 99.7 % (target 90 %)
   * - Branch
     - 1,170
     - 1,176
     - 99.5 % (target 90 %)

Every file of ``rtl/`` reaches 100 % except the ones below.

.. list-table:: Files below 100 %
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Line points
     - Branch points
     - Total
   * - ``lrb_assemble_seq.sv``
     - 65 of 66
     - 67 of 68
     - 98.5 %
   * - ``lrb_flush.sv``
     - 7 of 7
     - 9 of 10
     - 94.1 %
   * - ``lrb_link_rx.sv``
     - 54 of 55
     - 84 of 84
     - 99.3 %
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
receiver's trailer handling.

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
     - 163,485
   * - Sixteen first L1IDs after a flush: every link's first L1ID differs and every first fragment is placed (row 24)
     - ``cover_vote_sixteen_first``
     - ``top_vote_sixteen``
     - 61,112
   * - A reassignment takes its new node's last credit (row 17)
     - ``cover_reassign_last_credit``
     - ``top_hold_dispatch``
     - 7
   * - A fragment held behind L is dropped at its hold time-out (row 21)
     - ``cover_fragment_behind_last``
     - ``top_seq_behind_last``
     - 1
   * - A server table write pending while the walk holds an event under a
       held request stream
     - ``cover_server_write_stalled``
     - ``top_req_table_writes``
     - 2,620

2.6 Run time
------------

``make coverage`` at 8 jobs, from an empty build folder, took 21.8 minutes of
wall time for its builds and test runs (``make ci`` in a clean clone, with
little other load). The 37 Verilator builds took 75.0 minutes in all, the
longest being the RoIB-R top-level testbench at 6.5 minutes, and the 267 test
runs 93.5 minutes in all, the longest being ``top_fwd_load`` at 8.3 minutes.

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

The tests are listed below. Each runs 3,000 events, except
``top_fwd_load_r``, which runs 2,000 so that its run under ``make coverage``
stays well inside the limit of 1,200 s per test.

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
     - As ``top_fwd_flood``, with 1,024 handles, so that freed handles
       are issued again under the flood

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
   * - Longest wait of a presented decision for TREADY
     - 32 cycles
   * - Cycles in which the decision input accepts, of those in which it
       is valid
     - At least 33 %
   * - BUSY during the load tests
     - Never asserted
   * - Longest run of valid cycles on the decision input in the flood
       tests
     - At least 256 cycles

The specification gives no numeric bound on TREADY of the decision input.
The two limits on acceptance follow from section 8.3 of the interface
specification, by which the sweep takes a table cycle ahead of a presented
decision only while its lag count is 256, and they leave room for a
registered TREADY.

3.3 Results
-----------

The figures below were measured by ``make test`` on the simulator, two
tests at a time, and the run times also by ``make coverage`` in Verilator,
while the machine carried other work (load average 15 to 28 on 8 cores).
The Verilator builds with coverage took 353 s for ``dv/tb/tb_d.f``, 400 s
for ``dv/tb/tb_r.f`` and 244 s for ``dv/tb/tb_reduced.f``, two at a time.
These four tests are the longest runs of ``make coverage``.

.. list-table:: Results of the forwarding tests
   :header-rows: 1
   :widths: 22 16 12 12 12 13 13

   * - Test
     - Forwarded while records flowed
     - Peak entries in use
     - Accepted of valid cycles
     - Longest wait for TREADY
     - Run time, ``make test``
     - Run time, ``make coverage``
   * - ``top_fwd_load``
     - 2,866 of 3,000 (95.5 %)
     - 131
     - 99.8 %
     - 1 cycle
     - 100 s
     - 628 s
   * - ``top_fwd_load_r``
     - 1,854 of 2,000 (92.7 %)
     - 132
     - 99.9 %
     - 1 cycle
     - 103 s
     - 455 s
   * - ``top_fwd_flood``
     - 3,000 of 3,000 (100 %)
     - 396
     - 86.8 %
     - 2 cycles
     - 79 s
     - 471 s
   * - ``top_fwd_flood_reduced``
     - 2,682 of 3,000 (89.4 %)
     - 401
     - 89.0 %
     - 2 cycles
     - 63 s
     - 306 s

No test forced a decision or sent a notice, and BUSY and XOFF never rose in
any of them. Because ties of load go to the lowest node number, records
reached 133 of the 256 nodes in the load tests and every node in the flood
tests, which hold up to about 400 answers. ``top_fwd_load_r`` checked 340,272 requests against the
request model. The longest runs of valid cycles on the decision input were
544 cycles in ``top_fwd_flood`` and 559 in ``top_fwd_flood_reduced``.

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
     - Read ended 506 cycles after the first active cycle. Map read 4,090,
       server write 4,092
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

``decide_sweep_overdue_max`` moves the decision clock of the unit (the flop
``clock_q``) ahead, so that entries reach age 4,094 with ``OVERDUE`` at 4,095
and, in a second step, fall overdue across the wrap of the clock. Every such
entry must be forced within one pass and 512 cycles of its age reaching
``OVERDUE``. Both top-level tests took about one minute each in the default simulator
and about 4.3 minutes each in Verilator, its build included
(``make test SIM=verilator``), on a shared machine.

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
otherwise, so ``slots_bmc`` and ``close_assembler`` also prove them. The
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
       symmetric, and newer is an order that never holds both ways

6.3 Error log codes
-------------------

``top_log_dofl_codes`` makes a fragment refused a page, by setting the
reserve to the whole store and one event and sending a link two events
ahead of the others, and fragments with DOFL in their own first status word,
with data first and with status first. Each log entry's code, link and L1ID
is compared with the reference model, which predicts ``DOFL`` (0x19) for the
refused fragments and ``DOFL_STATUS`` (0x1E) for the others.

7 Node choice and dispatch wait
===============================

7.1 Reference model
-------------------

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
   * - ``NODE_CFG`` or ``NODE_REVIVE`` write
     - From the cycle before the write completes to two cycles after it
   * - Credit returned, and death, by a notice or a forced accept
     - Up to 2,048 cycles before it appears on its stream
   * - Record pick, or the charge of a notice
     - Seen by every later pick, so it is added to every kept state

The grant of a record lies between the first beat of the third record before
it and its own first beat, and the choice that it takes was read from R to
R + 2G - 2 cycles before the grant (5 to 35 cycles at full size). The
record's node must have an eligible state in that window, and no other node
may be better (a lower load, or the same load and a lower number) in every
state it can have been read in. Each node is taken at a cycle of its own in
the window, which allows every reading order of the scan, so the check
accepts every choice the scan can make and rejects a node that was never the
lowest. While the record stream is held the window reaches back to the
first beat of the third record before, so the check is looser there, and the
model keeps every node state that such a window can still reach. A judgment
waits 2,048 cycles and is dropped if a notice or forced
accept appears meanwhile, because its charge or return can precede the pick.
Every top-level test prints the records judged and not judged. The choices
of notices and forced accepts are judged as before, only once nothing has
moved for 2,048 cycles on either side.

A copy of the model with the tie rule reversed (ties to the higher node
number) failed 397 records of ``top_random_d`` (``make test`` on the copy).
The records judged in some of the tests that dispatch most, in the last run of
``make test`` on the design with the scan, are listed below. Every
top-level test of ``dv/tb/tests.txt`` passed in that run.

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
     - 276
     - 24
   * - ``top_hold_dispatch``
     - 211
     - 210
     - 1
   * - ``top_req_notices``
     - 51
     - 47
     - 4

7.2 Shortest records
--------------------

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
       record must start within 2G - 1 + R cycles, two cycles of register
       path and the base after the write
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

The wait of a record on dispatch is the cycles from the later of its end word
plus the base and the previous record's first beat to its own first beat.
The test takes the first beat to follow the pick by the same number of
cycles for every record while the stream is ready, so that the gap between
two first beats is the gap between their picks.
Section 7.3 of the interface specification bounds it by G + R + 1 cycles (22
at full size) while no configuration changes and no node dies, so the test
fails on a longer wait in the back-to-back, one-node and gap phases and
only reports the longest wait under ``NODE_CFG`` writes and with
reassignments (design review row 50). It also fails if no
record waited behind the previous one, which would mean that the events did
not outrun the scan, and checks the 48 cycles of section 6.6 for every record
whose end word found the record stream idle. ``top_dispatch_short_reduced``
runs the same on the reduced build with 600 events in place of 1,500.

The figures below were measured by ``make test`` on the simulator, two tests
at a time, on the design with the scan.

.. list-table:: Results of ``top_dispatch_short``
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Full size
     - Reduced
     - Limit
   * - Records
     - 7,430
     - 4,748
     -
   * - Records judged by the model, before the reassignment phase all
     - 7,038
     - 4,351
     -
   * - Records waiting behind the previous one (back to back)
     - 1,497
     - 597
     - more than zero
   * - Latency of an isolated record
     - 18 cycles
     - 18 cycles
     - 48 cycles
   * - Longest wait on dispatch
     - 22 cycles
     - 22 cycles
     - 22 cycles
   * - Shortest gap between records waiting back to back
     - 22 cycles
     - 22 cycles
     - 22 cycles
   * - First record after the only node was enabled
     - 34 cycles
     - 34 cycles
     - 56 cycles
   * - Records checked against 6.6 with the stream idle
     - 507
     - 221
     - 48 cycles each
   * - Longest wait under ``NODE_CFG`` writes
     - 150 cycles
     - 38 cycles
     - reported only
   * - Notices, and longest wait with reassignments
     - 92, 622 cycles
     - 72, 502 cycles
     - reported only
   * - Run time
     - 11 s
     - 6 s
     -

Records wait exactly G + R + 1 cycles behind each other, so the scan picks
no faster and no slower than section 7.3 states. In Verilator
(``make test SIM=verilator T=top_dispatch_short``, built afresh) the
full-size test passed with the same longest wait and shortest gap of 22
cycles, and a wait of 646 cycles with reassignments (88 notices). The wait under
``NODE_CFG`` writes has no bound, because the writes disable nodes and draw
credit limits of 1 to 6 for about 70 records outstanding on 24 nodes, so
every node can be at its limit for a while. Records wait while a live entry
heads the overdue queue in reassign mode, and every move discards the scan's
passes, so a run of moves holds the records for G + R + 1 cycles or more per
move. The same test on the design before the scan, whose picks waited six
cycles after a move, saw 377 cycles at most in this phase (106 notices).
