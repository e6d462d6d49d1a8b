===============
Protocol models
===============

The decision exchange of ``lrb_decide`` and the slot pipeline of
``lrb_assemble`` are model-checked in Murphi before their RTL is written.
The models are ``model/decision.m`` and ``model/slot_pipe.m``. ``make
model`` (``make -C model``) translates each with rumur (Debian package,
version 2025.02.02 here), compiles the verifier with ``cc -O2 -mcx16`` and
runs it in ``build/model/`` under a limit of 300 s per run. The target fails when rumur is missing, when a run finds an error or is
cut off, and when a design variant that must fail does not. It is not part of
CI.

1 Runs
======

Every figure in this section was measured by ``make model`` on an 8-core
host. The verifiers are multi-threaded, and the CPU time bounds the run
time on a host with fewer cores. The four runs of the design are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 38 12 8 8 12

   * - Run
     - Size
     - States
     - Time
     - CPU
     - Result
   * - ``decision``
     - 2 nodes, 3 handles, credit limit 2, 1 reassignment, 2-bit
       generation, 2-bit epoch, 3 decisions in flight
     - 658,064
     - 46 s
     - 96 s
     - no error
   * - ``decision_reassign3``
     - as ``decision`` with credit limit 1 and 3 reassignments
     - 248,304
     - 14 s
     - 32 s
     - no error
   * - ``slot_pipe``
     - 2 links, 2 slots, 2 page chains, skipped L1IDs
     - 1,682,752
     - 61 s
     - 107 s
     - no error
   * - ``slot_pipe_tokens3``
     - 2 links, 2 slots, 3 page chains, no skipped L1IDs
     - 1,634,159
     - 73 s
     - 125 s
     - no error

Each model has switches that remove one part of the design. ``make model``
runs the variants below and requires each to fail with the error named. Each
one fails within 2 s, which shows that the checks of the design runs can
fail and that every part removed is needed.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Variant
     - Part removed
     - Error found
   * - ``decision_no_epoch``
     - epoch compare
     - a decision of the previous run is forwarded for a new event
   * - ``decision_no_l1id``
     - L1ID compare
     - a repeated decision is forwarded for the next user of the handle
   * - ``decision_no_generation``
     - generation compare, with 2 reassignments
     - a decision from a node's first dispatch is forwarded after the event
       came back to that node
   * - ``decision_generation_wrap``
     - nothing, with 4 reassignments allowed
     - the 2-bit generation wraps and an old decision is forwarded
   * - ``decision_no_fallback``
     - forced accept when no node is eligible
     - deadlock with an overdue entry that can go nowhere
   * - ``decision_sweep_all``
     - sweep limited to handles below the fresh-index counter
     - read of a table entry never written since reset
   * - ``slot_pipe_no_forward_c``
     - forwarding from the compute stage
     - an L1ID opens a slot twice and a page chain is lost
   * - ``slot_pipe_no_forward_w``
     - forwarding from the write stage
     - an L1ID opens a slot twice and a page chain is lost
   * - ``slot_pipe_no_ageing``
     - ageing of released slots
     - a released tag leaves the serial-compare window

2 Decision exchange model
=========================

2.1 Scope
---------

The model works at message level. The block dispatches records to two
nodes, each record taking a handle from the free list (never-used handles
first) and a credit of the chosen node. A node answers a record or a
reassignment notice with no decision, one decision, or the same decision
twice, and decisions travel on an unordered channel. At any time the sweep
may find a valid entry overdue. In reassign mode the entry then moves to
another eligible node with the next generation, its credit moves with it and
the new node gets a notice. After the last reassignment, in force-accept
mode, or when no other node is eligible, the event is force-accepted. The
old node is declared dead in either case, and software may revive it or
change the mode at any time. A flush drops every entry, clears the credits,
restarts the fresh-index counter at 0 and steps the 2-bit epoch, while
decisions of older epochs stay in flight.

A decision is forwarded only when its epoch equals the epoch register, its
handle is below the fresh-index counter, the entry is valid, and the entry's
L1ID, generation and node equal the decision's. The entry is then freed and
the node's credit returned. Table entries above the fresh-index counter are
undefined in the model, so any read of one is an error.

2.2 Properties
--------------

Each decision message carries a model-only flag that is set when the
message is made for the current dispatch of its handle and cleared when that
dispatch ends (decision, reassignment, forced accept or flush). The flag
does not depend on the fields that the block compares. The properties are:

* A forwarded decision carries the flag, so it was made for that dispatch of
  that event, and a discarded one does not.
* A decision in the current epoch never has a handle at or above the
  fresh-index counter, since such a message is unexpected.
* Each node's outstanding count equals the entries assigned to it and never
  exceeds its credit limit.
* Every handle below the fresh-index counter is either valid or on the free
  list, never both, and no handle above it is on the free list.
* No state is a deadlock, and once traffic and software stop, every
  outstanding entry is still resolved (liveness).

Because an entry is freed by its one forwarded decision or its one forced
accept, and the flag is cleared at that moment, the first property gives
exactly one outcome per dispatched record. The liveness property gives at
least one, except for events dropped by a flush.

2.3 What it leaves out
----------------------

The model leaves out time, so any valid entry may be found overdue at any
moment. Node choice is any eligible node, not the least weighted load, and a
node is declared dead at its first miss. Records and notices reach their
node at once and never get lost in the block, and nodes never send corrupted
fields. The output merge of decisions and forced accepts, the node counters
and all stream handshakes are left out. Each table operation is one atomic
step, which the RTL must match (rule D9 in section 5). Credit limits and node
enables do not change.

Two reductions keep the state space small, and both are exact. A decision of
an older epoch is kept only as its epoch, because the epoch compare discards
it whatever it holds. A decision for an event that has left the table is
kept only as its epoch and L1ID, because no later event of the epoch takes
that L1ID while it is in flight. The variants without the epoch or the L1ID
compare keep every message whole.

3 Slot pipeline model
=====================

3.1 Pipeline
------------

Every change to slot state enters one pipeline of three stages, one request
per cycle. The read stage reads the slot state, present bits and tag. The
compute stage applies the slot rules and the write stage writes the result.
Requests enter in this order of priority: a sweep request (timeout close or
ageing), then a release from the record reader, then a commit. The sweep
reads the state flops in one cycle and its request enters the read stage in
the next, ahead of everything else.

The forwarding paths are exactly these two, both into the read stage:

* From the compute stage, the result computed in the same cycle for the
  same slot.
* From the write stage, the result being written in the same cycle for the
  same slot.

When both match, the compute-stage result is taken. There is no other
forwarding and no stall. The read stage then always holds the state left by
every earlier request, so a commit, close or release on one slot in
back-to-back cycles sees the newest state.

3.2 Scope
---------

Two links commit fragments, each fragment's page chain being one token. A
link has at most one commit in the pipeline. A commit that must wait returns
to its link and is retried later, and the link commits nothing else
meanwhile. The arbiter may leave a cycle idle at any time, which stands for
traffic from other links. A fragment's L1ID is the newest L1ID, the next
one, or one behind (a late fragment or a duplicate). In the ``slot_pipe``
run every link may also skip an L1ID, as after an ECR or a lost trigger.

Slots are the L1ID modulo 2. L1IDs are 4 bits wide and compared in serial
arithmetic modulo 16, and every L1ID is kept relative to the newest, so the
compare crosses the wrap in every run. The sweep may close any open slot in
any cycle. It also sends ageing requests, which free a released slot whose
tag is 3 or more behind the newest L1ID (2\ :sup:`30` in rule S7).
The record reader takes the oldest closed slot from the close queue, checks
it, frees its page chains and then requests its release.

3.3 Properties
--------------

The model keeps a record of each L1ID (never opened, open, closed, read out)
that the design does not see. The properties are:

* An L1ID opens a slot only if it has never been opened, so a late fragment
  never opens a slot.
* An L1ID is closed once and read out once, so every opened slot leaves
  exactly one record.
* Every page chain is either on the free list or owned by exactly one of a
  link, the pipeline, a slot descriptor or the record reader. A chain freed
  twice is an error. Together with the first two properties this gives the
  outcome of a commit that meets a close: the fragment is either in the
  record or dropped late, never both or neither.
* A timeout close closes the occupant of the slot that the sweep saw.
* TOUT is set in a record exactly when an expected link is missing.
* A release reaches only a closed and queued slot.
* Every L1ID in play lies inside the compare window.
* No state is a deadlock, and from every state all slots can be closed and
  read out (liveness).

3.4 What it leaves out
----------------------

The model leaves out the placement of fragments by the link's sequence
(hold, window around G, EVMM), the rule that an L1ID at or beyond the oldest
open L1ID plus the slot count waits, and mask changes. The wait rule only
turns an opening into a wait, and a commit may already be delayed without
limit here, so it adds no behaviour. The sweep closes in any order rather
than in L1ID order, and time is not modelled, so the closure bound is not
checked. Descriptors hold only the page chain, and all links are expected.

Skipped L1IDs are allowed only while no link holds a commit, and
``slot_pipe_tokens3`` has no skipped L1IDs. Both limits keep each run under
five minutes. A late commit covers most of what a skip in mid-traffic would
add. The newest L1ID steps only while every L1ID held in an open or queued
slot or in a link lies less than the ageing limit behind it. In the design
an open slot lives for at most the timeout, and a waiting fragment waits
about as long, both far less than the time between 64 ECRs.

4 Decisions
===========

4.1 Decision exchange
---------------------

The decision model finds no error, and the switches of section 1 show that
every compare of the decision rule is needed:

* The L1ID compare is what protects a reused handle. The generation restarts
  at 0 when a handle is allocated, so a repeated decision from the handle's
  previous event can match node, generation and epoch of the next one
  (``decision_no_l1id``).
* The generation compare is needed once an event can return to a node it
  left, that is with two or more reassignments
  (``decision_no_generation``). With one reassignment the node compare alone
  would do, because a reassignment never picks the same node. The
  maximum-reassignment register is limited to 3, because the fourth
  reassignment wraps the 2-bit generation (``decision_generation_wrap``,
  while ``decision_reassign3`` passes).
* The epoch compare is needed after a flush and run restart
  (``decision_no_epoch``). The ``decision`` run shows that the epoch fixes
  it, with decisions of up to three older epochs in flight.
* An overdue event in reassign mode with no other eligible node is
  force-accepted (``decision_no_fallback``).
* The sweep and the decision path read only handles below the fresh-index
  counter (``decision_sweep_all``).

The table does not store the epoch. Every entry belongs to the current
epoch, because a flush drops them all, so the decision's epoch is compared
with the register.

4.2 Slot pipeline
-----------------

The slot model gives two counterexamples, and the design has a rule
against each:

1. A released slot keeps its tag until an L1ID of that slot opens it again.
   When L1IDs of that slot are skipped for long enough, the tag falls out of
   the serial-compare window, and the next good fragment for the slot
   compares as older than the tag, so it is dropped as late and the slot
   stays blocked. This is the ageing case of design review row 13. In the
   model an ageing request from the sweep frees every released slot whose
   tag is far enough behind (``slot_pipe_no_ageing`` shows the failure,
   ``slot_pipe`` the rule). The design frees such a slot by the rule of S7.
2. With the ageing limit equal to the late range plus one, a fragment that
   waits in its link while the newest L1ID moves on finds its slot aged to
   free and opens it again, although its event has been read out. The
   ageing limit must exceed the furthest behind the newest L1ID that a
   waiting or late fragment can be. In the design the placement window
   keeps that below the slot count, and a released slot is freed only when
   its tag lies outside that window (section 5.1 of the specification).

Removing either forwarding path makes two commits of one L1ID, in
consecutive cycles or with one idle cycle between, both open the slot
(``slot_pipe_no_forward_c``, ``slot_pipe_no_forward_w``).

4.3 Commit meeting a close
--------------------------

When a timeout close and a commit meet on one slot, the one that enters the
pipeline first wins. The outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Order
     - Outcome
   * - Close requested in the same cycle as the commit (the close enters
       first) or in any earlier cycle
     - The slot closes with TOUT and the link missing. The commit then finds
       the slot closed with its L1ID, so it is dropped as late, counted, and
       its pages are freed.
   * - Commit entered one or more cycles before the close, and it completes
       the slot
     - The slot closes complete without TOUT, and the close finds it no
       longer open and is ignored.
   * - Commit entered one or more cycles before the close, and links are
       still missing
     - The fragment joins the slot, and the close then closes it with TOUT
       and the fragment in the record.

5 Rules for the specification
=============================

The rules below come from the models. The specification adopts them with
five differences, none of which changes whether a decision is forwarded or
a fragment placed.

* D2. The specification counts discards in the order unknown handle,
  duplicate, stale (L1ID, generation or epoch) and wrong node.
* D3. The decision table stores the epoch of each entry at dispatch. A flush
  empties the table, so this is at least as strong as comparing with the
  register, and an ``EPOCH`` write during a run strands no decision.
* D5. The generation of the design has three bits, so ``MAX_REASSIGN`` acts
  as at most seven, where the model's two-bit generation allows three.
* D6. The design charges the new node of a reassignment in the cycle it is
  chosen and returns the old node's credit one cycle later, where the model
  moves the credit in one step. For that cycle both nodes hold the credit,
  which can only delay a pick.
* S7. The design has no ageing request. A released slot is free when a
  fragment's L1ID lies inside the placement window and the slot's tag lies
  outside it, and after a vote for a new reference a released slot is free
  when its tag lies a slot count or more from the voted L1ID (section 5.1 of
  the specification). The model's ageing
  request stands for this rule, because both free a released slot only when
  its tag lies further behind the newest L1ID than any waiting or late
  fragment can be.

5.1 Decisions
-------------

D1. A decision is forwarded only when its epoch equals the epoch register,
its handle is below the fresh-index counter, the entry is valid and its
L1ID, generation and node equal the entry's. The entry is then freed and the
node's credit returned.

D2. A decision that fails is discarded and counted by the first reason that
applies, in this order: stale epoch, unknown handle, duplicate (entry not
valid or L1ID different), stale generation, wrong node. The first two are
decided without a table read.

D3. The epoch is compared with the register and is not stored in the table.
It changes only with a flush, when no entry is valid.

D4. A flush drops every outstanding entry with neither a decision nor a
forced accept. A decision for such an event is discarded when it arrives,
provided it arrives before the fourth flush after its dispatch, when the
2-bit epoch repeats.

D5. A handle's generation is 0 when the handle is allocated and steps by one
with each reassignment. The maximum-reassignment register is at most 3.

D6. Reassignment picks an eligible node other than the current one, moves
the credit to it and sends it a notice. With no such node the event is
force-accepted. The old node's miss count steps in both cases.

D7. L1IDs do not repeat within a run while a decision for the earlier use
can still arrive. A run restart that steps the L1ID back needs a flush.

D8. The sweep and the decision path read only handles below the fresh-index
counter.

D9. Table operations (allocate, decision, sweep update, flush) take effect
one at a time in pipeline order, and each sees the result of every earlier
one, through forwarding from every stage between read and write into the
read stage. Dispatch and reassignment take their node from the same pick,
so one credit is never spent twice.

D10. Each node's outstanding count equals its assigned entries and never
exceeds its credit limit.

5.2 Slot pipeline
-----------------

S1. Commits, timeout closes, releases, ageing requests and mask changes all
change slot state through the one pipeline of read, compute and write
stages, one request per cycle. Priority is sweep request, release, commit.

S2. The read stage takes the result of the compute stage and of the write
stage for the same slot, the compute stage first. There is no other
forwarding and no stall.

S3. A sweep request enters the pipeline in the cycle after the sweep reads
the slot state. A close applies only to a slot that is open when the close
reaches the compute stage, and is ignored otherwise.

S4. A link has at most one commit in the pipeline. A commit that must wait
returns to the head of its link and is retried.

S5. A commit and a close that meet on one slot take effect in pipeline
order, as given in section 4.3. The fragment is either in the record or
dropped late and counted.

S6. A commit for a newer L1ID waits while the slot is open or closed and
queued, and may open the slot once its release has been written.

S7. Once per ECR the sweep sends an ageing request for every released slot.
It frees the slot when its tag is more than 2\ :sup:`30` (64 ECRs) behind G,
and is ignored otherwise.

S8. The record reader reads all descriptors of a closed slot before it
requests the release. Pages are freed as they are read.

S9. TOUT is set in a record exactly when an expected link is missing.

6 Directed tests
================

Each counterexample and each design variant above gives a directed test,
listed below. The decision tests use the formal configuration (4 table
entries, 2 nodes) unless noted.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Test
     - Stimulus
     - Expected result
   * - M1
     - Dispatch L1ID 0x10 to node 0 (handle 0) and hold its decision. Flush
       and step the epoch, restart the run at L1ID 0x10 so that handle 0
       goes to node 0 again, then deliver the held decision, then the new
       one.
     - The old decision is discarded as stale epoch. The new decision is
       forwarded once and the credit of node 0 returns to 0.
   * - M2
     - Fill all 4 handles. Node 0 sends the decision for handle 0 twice,
       the second copy held back. Dispatch a new event, which takes handle 0
       on node 0, then deliver the held copy.
     - The copy is discarded as duplicate and the new event stays
       outstanding until its own decision.
   * - M3
     - Reassign mode, maximum reassignments 2. Handle 0 goes to node 0, is
       reassigned to node 1, node 0 is revived, and the entry is reassigned
       back to node 0 (generation 2). Deliver node 0's first decision
       (generation 0), then its decision with generation 2.
     - The first is discarded as stale generation, the second is forwarded.
   * - M4
     - Write 4 to the maximum-reassignment register.
     - The register holds at most 3.
   * - M5
     - Reassign mode, node 1 dead or at its credit limit. Let node 0's event
       become overdue, then deliver node 0's late decision.
     - The event is force-accepted once and node 0's credit returns. The
       late decision is discarded as duplicate.
   * - M6
     - Reset, or flush, from random table and free-list RAM contents. Run
       the sweep for more than one pass with nothing dispatched, then send a
       decision for handle 3.
     - No forced accept or decision leaves the block, all credits stay 0,
       and the decision is discarded as unknown handle.
   * - M7
     - Handle 0 on node 0 is reassigned to node 1. Node 0's decision arrives
       after the reassignment, node 1's after that, then node 1's decision a
       second time.
     - Node 0's decision is discarded as stale generation, node 1's is
       forwarded, its copy is discarded as duplicate. Outstanding counts go
       from (1, 0) to (0, 1) to (0, 0).
   * - A1
     - Two links commit fragments of one new L1ID in consecutive cycles.
     - One slot opens, both links are present, and one complete record
       leaves.
   * - A2
     - As A1 with one idle cycle between the commits.
     - As A1.
   * - A3
     - Link 0 commits L1ID X, and in the next cycle link 1 commits
       X + slot count.
     - The second commit waits until X is closed and released, then opens
       the slot. Two records leave.
   * - A4
     - L1ID X is open with link 0 only. The sweep's close of X and link 1's
       commit of X reach the pipeline in the same cycle.
     - The record of X has TOUT with link 1 missing. Link 1's fragment is
       dropped late, counted, and its pages return to the free list.
   * - A5
     - As A4, but link 1's commit enters one cycle before the close.
       Repeat with a third link enabled and silent.
     - With two links the record is complete without TOUT. With three, the
       record has TOUT, link 1 present and the third link missing.
   * - A6
     - L1ID X closed and queued behind a stalled record output. Link 0
       commits X + slot count, then the output is released.
     - The commit waits and opens the slot only after the release of X.
       Two records leave.
   * - A7
     - After reset, run 129 ECRs with one trigger each (low L1ID bits 0),
       then one event with low L1ID bits 1.
     - The last event leaves as a complete record. Without the release
       rule of S7 it would be dropped as late.
   * - A8
     - As A7, and then send a fragment for the L1ID of the last emitted
       event on slot 0.
     - The fragment is dropped late and opens no slot.
