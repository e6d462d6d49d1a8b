============
Verification
============

The unit and top-level testbenches are described with their tests in the
manifests ``dv/**/tests.txt``. This document covers the formal proofs of
``make formal``, which check at the formal configuration (2 links, 4 slots,
8 pages, 2 nodes, 4 decision entries) the properties that simulation misses
most easily, and the line and branch coverage of ``make coverage``.

1 Formal proofs
===============

1.1 Harnesses
-------------

Each proof runs SymbiYosys on a harness in ``dv/formal/`` that instantiates
the unit unchanged and sees only its ports. The harness drives the inputs
from one free stimulus vector, and keeps them legal by construction: valid
signals and payloads are held until taken, chains are dropped or read only
while the harness holds them, credits are returned only by nodes that hold
one. Auxiliary state built from the port traffic records who owns what, and
the properties compare the unit's outputs with it. Reset is asserted in the
first cycle and is free after it, so a reset in mid-traffic is part of every
proof.

Each property is written twice in its harness. Under ``FORMAL`` it is a
clocked ``assert property`` of one expression, the form that the Yosys
front end accepts. Otherwise it is a concurrent assertion with an
implication, and the testbench ``lrb_fv_tb`` runs the harness in the
simulator from random stimulus, with a reset every 5,000 cycles. Those runs
are the tests of ``dv/formal/tests.txt`` and are part of ``make test``.

1.2 Properties
--------------

The properties and the jobs that prove them are listed below. A bounded
proof (BMC) shows that no violation exists in the first N cycles after
reset. An unbounded proof holds in every reachable state. Every job passes
in ``make formal``.

.. list-table:: Formal properties
   :header-rows: 1
   :widths: 14 30 12 12 10 10 12

   * - Job
     - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Target
   * - ``pages``
     - Page conservation: a chain is never committed on the head page of a
       chain still held, the free count plus the pages of held chains never
       exceeds the page count and equals it once the unit is quiet for 4
       cycles, every beat read back carries the tag of its own fragment, and
       ``last`` comes with the last beat
     - ``lrb_page_buf``
     - smtbmc, Bitwuzla
     - 14
     - pass
     - ``make formal``
   * - ``slots``
     - One record per slot: a slot opens only when free or released, is
       handed to the record builder once per opening with an L1ID of its own
       slot, and is shown open only after it opened
     - ``lrb_assemble``, ``lrb_timeout``
     - smtbmc, Bitwuzla
     - 17
     - pass
     - ``make formal``
   * - ``decide``
     - One decision per dispatch: no output names an allocation not yet
       made, an allocation gets at most one output, with its own handle and
       epoch, a forwarded decision follows a decision accepted with the
       entry's L1ID, handle, epoch, generation and node, a forced accept
       carries accept only, and notices step the generation by one
     - ``lrb_decide``
     - smtbmc, Bitwuzla
     - 16
     - pass
     - ``make formal``
   * - ``credit``
     - Credits within their limits: a grant goes to an enabled, live node in
       range whose outstanding count is below its credit limit in the cycle
       of the grant, and every outstanding count equals the count of grants
       and moves less returns seen at the ports, so it never underflows
     - ``lrb_dispatch``
     - ABC PDR
     - unbounded
     - pass
     - ``make formal``
   * - ``close``
     - Slot closure: a slot opened at cycle t0 is no longer shown open at
       t0 + ``TIMEOUT`` + slots + 16 (section 5.4 of the interface
       specification), with ``TIMEOUT`` equal to the slot count
     - ``lrb_assemble``, ``lrb_timeout``
     - smtbmc, Bitwuzla
     - 34
     - pass
     - ``make formal``

In ``decide`` one allocation, the K-th since reset, is followed. K is free,
so the proof covers every allocation. Once the tracked allocation has its
output, a later one may be taken up, which lets a random run check many
allocations between resets. Allocations carry their own index as
L1ID, so an output word names the allocation it answers. Decisions take
their fields from the last notice or allocation of a handle, each field
possibly spoiled, so matching, stale, duplicate, unknown and wrong-node
decisions all occur. ``OVERDUE`` is 0 or 1, so the sweep reassigns and
forces entries within the proof depth, and ``MAX_REASSIGN`` is at most 3, so
generations 4 to 7 stand for old generations.

In ``pages`` every data beat carries a 16-bit tag made of its link and its
fragment number. A page taken by two chains, or a chain that lost a page,
shows up as a wrong tag when the chain is read. Chains cut for want of pages
(DOFL) are dropped, and whole chains are dropped or read.

In ``slots`` and ``close`` the record builder is replaced by the harness,
which reads descriptors and releases closed slots in the order they were
handed over. For ``close`` the link mask stays at both links, which keeps
the proof shallow, and a mask change is covered by ``slots`` and by
simulation only.

1.3 Run time
------------

``make formal`` runs the five jobs one after the other, each in
``build/formal/JOB``, and prints one line per job with its engine, depth and
time. A job that fails, is undecided, crashes or passes the time limit of
``FORMAL_TIMEOUT`` seconds (2,400 by default) fails the target. The times of
the last passing runs are listed below. They were taken while other builds
loaded the 2-core machine, so a quiet machine should need about half.

.. list-table:: Job times (``make formal``)
   :header-rows: 1
   :widths: 20 20 20

   * - Job
     - Depth
     - Time
   * - ``pages``
     - 14
     - 78 s
   * - ``slots``
     - 17
     - 654 s
   * - ``decide``
     - 16
     - 283 s
   * - ``credit``
     - unbounded
     - 9 s
   * - ``close``
     - 34
     - 965 s

The target takes about 33 minutes in all, well over the five minutes that
``make ci`` allows a step, so it is not part of ``make ci``. Each bounded job
spends most of its time in its last two or three cycles, and one cycle more
roughly doubles its time.

1.4 Simulation of the properties
--------------------------------

The tests below run each harness with its concurrent assertions in the
simulator for 20,000 cycles. They are listed in ``dv/formal/tests.txt`` and
run in ``make test``. A check is counted for each tracked output, grant,
committed chain, read beat or quiet cycle, opening and close, or cycle with
a slot open.

.. list-table:: Simulation tests
   :header-rows: 1
   :widths: 20 20 60

   * - Test
     - Job
     - Harness
   * - ``fv_pages``
     - ``pages``
     - ``lrb_fv_pages``
   * - ``fv_slots``
     - ``slots``
     - ``lrb_fv_slots``
   * - ``fv_decide``
     - ``decide``
     - ``lrb_fv_decide``
   * - ``fv_credit``
     - ``credit``
     - ``lrb_fv_credit``
   * - ``fv_close``
     - ``close``
     - ``lrb_fv_slots`` with ``CloseBound`` set

1.5 Planted faults
------------------

Each job was run on a copy of the RTL with one line changed, to show that it
can fail. The copies are not kept. The faults and the results are listed
below, with the cycle of the counterexample.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 10 20 44 26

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
   * - ``decide``
     - ``lrb_decide.sv``
     - The L1ID is left out of the decision match
     - ``f_out_earned`` fails, cycle 7
   * - ``pages``
     - ``lrb_page_free.sv``
     - The counter of never-used pages does not advance
     - ``f_head_exclusive`` fails, cycle 6
   * - ``pages``
     - ``lrb_page_free.sv``
     - A returned page adds two to the free count
     - ``f_within_count`` fails, cycle 9
   * - ``slots``
     - ``lrb_assemble_rules.sv``
     - A closing slot is written back as open
     - ``f_open_state_known`` fails, cycle 7
   * - ``close``
     - ``lrb_timeout.sv``
     - A slot is taken as overdue 24 cycles late
     - ``f_within_bound`` fails, cycle 31

1.6 Limits
----------

The bounded jobs show no violation within their depth only. In ``close`` a
slot must open early enough for its bound to fall inside the depth, so the
check covers slots opened in the first few cycles after reset. ``TIMEOUT``
is held at the slot count in the harness, in simulation too, and larger
values are left to the tests of the assembler and of the top level.

The harnesses see ports only. A page that is held by a chain but never read
is checked by the counts and by its head, not by its tag. A slot that opens
and completes in one pass raises no ``open_valid_o``, so ``slots`` accepts
the close of a free slot while ``slots_used_o`` counts more slots than the
harness holds. For a few cycles after a release this count still includes
the released slot, and a wrong close of a free slot in that window would
not be seen.

In ``decide`` the depth reaches forwarded decisions, forced accepts and
reassignment notices, but no decision forwarded after a reassignment. A
stale decision of an older generation is therefore checked by the test
``fv_decide`` only. Only at most one output per allocation is checked. That
every allocation gets an output is not, because the overdue sweep works in units
of 16,384 cycles. The simulation tests of the units and of the top level
check it.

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
from 223 of the 226 tests of ``dv/**/tests.txt``, the top-level tests of
RoIB-D and RoIB-R at full size included. ``assemble_vote_five`` is a listed
failing test. Two tests failed in Verilator although they pass in the
default simulator (``decide_sweep_flood_reduced`` and
``top_reassign_target``). ``KNOWN_ISSUES.txt`` lists them as a weakness and
not as failing tests, so the target reported a failure, and their data is
not in the figures.

.. list-table:: Line and branch coverage of the RTL
   :header-rows: 1
   :widths: 30 20 20 30

   * - Points
     - Covered
     - Total
     - Coverage
   * - Line
     - 717
     - 719
     - 99.7 % (target 90 %)
   * - Branch
     - 1,083
     - 1,090
     - 99.4 % (target 90 %)

Every file of ``rtl/`` reaches 100 % except the ones below.

.. list-table:: Files below 100 %
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Line points
     - Branch points
     - Total
   * - ``lrb_assemble_seq.sv``
     - 64 of 65
     - 82 of 84
     - 98.0 %
   * - ``lrb_flush.sv``
     - 7 of 7
     - 9 of 10
     - 94.1 %
   * - ``lrb_link_rx.sv``
     - 52 of 53
     - 82 of 82
     - 99.3 %
   * - ``lrb_robreq_map.sv``
     - 21 of 21
     - 35 of 36
     - 98.2 %
   * - ``lrb_robreq_regs.sv``
     - 48 of 48
     - 69 of 72
     - 97.5 %

The points not reached are the byte-strobe arms of the request-builder
registers, one wrap case of the request map, three rare arms of the L1ID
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
     - 163,399
   * - Sixteen first L1IDs after a flush: every link's first L1ID differs and every first fragment is placed (row 24)
     - ``cover_vote_sixteen_first``
     - ``top_vote_sixteen``
     - not run
   * - A reassignment takes its new node's last credit (row 17)
     - ``cover_reassign_last_credit``
     - ``top_hold_dispatch``
     - 8
   * - A fragment held behind L is dropped at its hold time-out (row 21)
     - ``cover_fragment_behind_last``
     - ``top_seq_behind_last``
     - 1
   * - A server table write waits for the walk while the request stream is held
     - ``cover_server_write_stalled``
     - ``top_req_table_writes``
     - 2,644

The point ``cover_vote_sixteen_first`` belongs to design review row 24. Its
test ``top_vote_sixteen`` is not in this tree yet, so the point is reported
as a known issue and not judged.

2.6 Run time
------------

``make coverage`` at 8 jobs, from an empty build folder, took 21.5 minutes
and 99 minutes of processor time while other work shared the machine (load
average 13 to 35 on 8 cores). The 36 Verilator builds took 118 minutes in
all, the longest being the RoIB-R testbench at 11.8 minutes, and the 226
test runs 35 minutes in all, the longest being ``top_reassign_target`` at
4.3 minutes, which runs into its watchdog.

``make coverage`` is not part of ``make ci`` yet. On the shared machine it
takes about two thirds of the half hour that ``make ci`` aims at for all its
targets together.
