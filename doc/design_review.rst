=============
Design review
=============

The architecture was reviewed against the requirements before design work,
by working concrete cases through it and by recomputing its budgets. Rows 1
to 11 come from the first review of the architecture and rows 12 to 15 from
a second one. Rows 16 and 17 are faults found in the RTL of the decision
table, and rows 18 to 20 faults found in the RTL of the assembler. Rows 21
to 28 come from the review of the request builder, the assembler's window
and vote rules, the split decision table, the error log and the per-node
counters. Rows 29 to 36 come from the review of the vote with one candidate
per link, and rows 37 to 40 from the review of the registered commit path
between the page store and the link receivers, both made before their RTL.
Rows 41 to 49 come from the review of the decision sweep that marks overdue
entries and leaves their actions to a queue, made on its specification.
Rows 50 to 54 come from the review of the dispatcher's node scan (sixteen
nodes a cycle), made on its specification before its RTL. Rows 55 to 59 come
from the review of several chips splitting the events by L1ID modulo N, made
on the architecture before its RTL. Rows 60 and 61 are faults found in the
assembler's sequence rules after that work, rows 62 to 64 faults found at
the ports of the link receiver, the timeout sweep and the reset release,
rows 65 and 66 further faults of the hold time-out, and row 67 a fault of
the macros chosen for the RAMs, found in layout. Each fault that was shown is listed in the table below with its failing case, its severity,
the fix as built or the reason for none, and the test or run that covers
it. The status column gives the result of the make target named in it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 29 18 12

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 1
     - After a reset or a flush the fresh-index counter starts at 0, but the
       decision RAM still holds old or random entries. A sweep over the
       whole table force-accepts events that do not exist, takes a node's
       outstanding count below zero and puts a handle on the free list a
       second time. The per-node counter RAM also starts with random
       values.
     - high
     - The sweep and the decision path read only handles below the
       fresh-index counter. A pass clears the counter RAM after either reset,
       and APB accesses to it wait until the pass is done.
     - ``top_reset_mid_traffic``, ``top_flush_mid_record``, ``decide_sweep_fresh``,
       ``csr_node_pass``, ``top_node_clear``; ``make model`` (``decision``,
       ``decision_sweep_all``)
     - passed (``make test``, ``make model``); the counter clearing pass by
       ``csr_node_pass`` and ``top_node_clear``
   * - 2
     - In RoIB-R an event sets about 2,000 of the 2,048 dedupe bits. A walk
       of one ROB per cycle needs about 2,000 cycles per event against 480,
       so RoIB-R runs at about a quarter of the rate, and a find-first over
       2,048 bits in one cycle cannot meet 480 MHz.
     - high
     - The walk emits one request per readout server per cycle. Server
       spans are contiguous and at most 64 ROBs long, and their boundaries
       are kept in flops, so the loop holds neither a RAM read nor a
       2,048-bit search.
     - ``robreq_throughput``, ``top_throughput_r``, ``top_throughput_r_long``;
       synthesis timing of ``lrb_robreq_walk``
     - passed (``make test``, ``make test-long``, ``make synth``)
   * - 3
     - A data-first fragment with 20 data words and 2 status words: the
       descriptor had no status count or data-first flag, so the first
       status word was taken as an RoI and requested ROBs.
     - high
     - The descriptor carries the status count and the data-first flag, and
       the record builder marks the RoI words in its sideband.
     - ``record_directed``, ``robreq_directed``, ``top_req_random``
     - passed (``make test``)
   * - 4
     - All 16 links deliver one event together at one word per cycle. With
       one page-write port the first record beat came 85 to 107 cycles after
       the last end marker, and about 200 with maximum fragments, against a
       limit of 48.
     - high
     - The page store has four banks, one per beat position, and the writer
       moves up to four beats per cycle from four links.
     - ``top_latency_all_links``, ``top_latency_isolated``
     - passed (``make test``): at most 41 cycles with all links together, 19
       isolated
   * - 5
     - 256 nodes at the default limit of 3 credits allow 768 decisions
       outstanding. At a 10 ms mean decision time dispatch runs at 77 kHz,
       the slots fill and BUSY rises.
     - high
     - None to the default, which the requirements set to 3. The
       specification states that outstanding decisions are bounded by the
       sum of the credit limits, and the throughput run uses 64 credits per
       node at a 10 ms mean.
     - ``top_throughput`` (400 events), ``top_throughput_long`` (20,000 events),
       ``top_capacity_decisions``, ``top_capacity_credits``
     - passed (``make test``, ``make test-long``)
   * - 6
     - A link loses its first fragment after an ECR, and its next fragment,
       about 2\ :sup:`24` ahead, was forced onto stale L1IDs that opened
       phantom events and held the other links. A low-bit flip to
       X + 2\ :sup:`b` made the good fragments X + 1 to X + 2\ :sup:`b` look
       like duplicates, losing up to 128 of them.
     - high
     - A fragment is placed by its own L1ID within a window around the last
       in-sequence L1ID. A forward jump in the window is held until the
       link's next fragment tells a skip from damage, an L1ID outside the
       window is placed at the link's next L1ID with EVMM, and duplicates
       are found by the present bit or by an L1ID equal to the link's last
       one (row 20). The specification states that the low 24 bits wrap
       only with an ECR and that a backward step needs a flush.
     - ``assemble_seq_*``, ``top_robustness``, ``top_errors``
     - passed (``make test``, ``make test-long``)
   * - 7
     - A flush while a 100-beat record waits at beat 40 with TREADY low
       dropped TVALID without a handshake or TLAST. The node's next record
       was appended to the broken one, and a TDEST router kept the old
       route.
     - high
     - A flush first raises XOFF, holds the decision TREADY low, starts no
       new packet and lets every started packet run to TLAST. Only then is
       the datapath reset, and a status bit reports completion.
     - ``top_flush_mid_record``, ``top_reset_mid_traffic``, ``record_quiesce``
     - passed (``make test``)
   * - 8
     - An average event takes about 48 pages, so the store holds about 168
       of them. One silent link at 1 MHz with a 150 µs timeout keeps about
       150 events open and needs 6,800 to 9,000 pages, more than the store.
     - medium
     - The specification states the capacity. The default water marks raise
       XOFF and BUSY well before the page reserve, so normal throttling
       truncates no good fragment, and truncation with DOFL stays for real
       exhaustion.
     - ``top_silent_link_pages`` (320 events in ``make test``, 2,000 in
       ``make test-long``), ``top_pages_exhausted``; ``page_buf_reserve`` and
       ``page_buf_exhaust_small`` in the unit
     - passed (``make test``, ``make test-long``): XOFF and BUSY rose at
       1,025 free pages and the fewest free pages seen was 977, against a
       reserve of 64
   * - 9
     - The sweep read open times through the tag RAM port only in cycles
       without a commit. Two links sending 5-word fragments back to back
       took the port one cycle in three, so one round over 256 slots took
       384 cycles and the stated closure bound was false.
     - high
     - Open times have their own array, read only by the sweep, and close
       requests have first priority in the slot pipeline. The bound is the
       timeout plus the slot count plus a fixed pipeline depth.
     - ``assemble_min_frag``, ``assemble_timeout_exact``; ``make formal``
       (``close_sweep`` and ``close_assembler``, unbounded), ``fv_close``,
       ``fv_sweep``
     - passed (``make test``, ``make formal``)
   * - 10
     - A node with 3 events outstanding changes weight from 4 to 1. Its load
       was raised at the old cost and lowered at the new one, underflowed,
       and the node was never picked again.
     - medium
     - No load is stored. The scan forms each node's load from its
       outstanding count and the cost of its weight as it reads the node, so
       a weight change takes effect at the next read (interface
       specification section 7.5).
     - ``dispatch_weight_change``, ``dispatch_weight_change_five``
     - passed (``make test``)
   * - 11
     - An event becomes overdue in reassign mode while every other node is
       dead or at its credit limit, so it has nowhere to go.
     - medium
     - The event is force-accepted.
     - ``decide_sweep_no_candidate``; ``make model`` (``decision``,
       ``decision_no_fallback``)
     - passed (``make test``, ``make model``)
   * - 12
     - Two ECRs without a trigger between them (L = G = 0x05000064, next
       event 0x07000000) put every link's good fragments outside the window,
       so they are placed at L + 1 with EVMM for ever and dropped once L + 1
       leaves the window. A damaged high L1ID bit in the first fragment
       after reset locks the links in the same way.
     - high
     - G is taken by a vote. When more than half of the enabled links hold
       candidates outside the window that lie less than the slot count from
       one L1ID (row 29), G takes that L1ID, their L is reloaded and their
       fragments are placed without EVMM. After reset
       the first fragments wait for the vote. An L1ID behind G votes as
       well, so links that return after 128 or more ECRs retake G.
     - ``assemble_seq_two_ecr``, ``assemble_seq_reset_damage``,
       ``assemble_idle_gap_all``, ``assemble_idle_gap_all16``,
       ``top_seq_double_ecr``
     - passed (``make test``)
   * - 13
     - A released slot that no later event reuses keeps its tag. After 128
       ECRs the serial compare sees that tag as newer than the current
       L1IDs, so good fragments for the slot are dropped as late and the
       slot stays blocked.
     - high
     - A released slot is taken as free when its tag lies outside the
       window of the out-of-sequence rules and the fragment's L1ID inside
       it, and a vote frees every released slot whose tag lies a slot count
       or more from the voted L1ID.
       This holds after a pause with no fragment at all, where the newest
       placed L1ID is as old as the tags, and after a pause of 255 ECRs,
       where the old tags lie in the next-ECR part of the new window. A tag
       can still equal an L1ID exactly 2\ :sup:`32` later, after 256 ECRs
       without an event in its slot, which costs that one event.
     - ``assemble_ecr128``, ``assemble_stale``, ``assemble_idle_gap``,
       ``assemble_idle_gap_all``, ``assemble_idle_gap_all16``,
       ``assemble_idle_gap_runs``, ``assemble_vote_keep``,
       ``assemble_vote_cycle``, ``top_ecr_stale_tags``, ``top_idle_gap``;
       ``make model``
       (``slot_pipe``, ``slot_pipe_no_ageing``)
     - passed (``make test``); the 2\ :sup:`32` case is a known issue
   * - 14
     - At a low trigger rate a fragment with a damaged L1ID (0x1021 for
       0x1001) is placed at its own L1ID when the hold time-out expires. It
       opens a slot in the future, which times out before event 0x1021
       arrives, so every real fragment of that event is dropped as late.
     - high
     - A held fragment waits for its link's next fragment, or is placed
       when an open slot with the held L1ID nears its own timeout. G has
       passed the link's L in this case, so the hold time-out of rows 60
       and 65 waits ``2 x TIMEOUT``, and a next fragment within that time
       places the damaged fragment at L + 1 with EVMM. On a link silent
       for longer the hold time-out drops it, because no other link and no
       open slot holds its L1ID (row 66, section 5.3).
     - ``assemble_seq_aged``, ``assemble_seq_hold_kept``,
       ``assemble_seq_late_resolved``, ``top_seq_hold_lowrate``,
       ``top_seq_moved_next``
     - passed (``make test``)
   * - 15
     - After a flush and a run restart, a decision from the old run can
       carry the handle, generation, node and L1ID of a new event, and is
       forwarded for it.
     - high
     - A 2-bit epoch register, stepped with each flush, is carried in the
       record header, the reassignment notice and the decision word. Each
       decision-table entry keeps the epoch of its dispatch, and a decision
       is forwarded only when its epoch matches.
     - ``decide_epoch``, ``top_discards``; ``make model`` (``decision``,
       ``decision_no_epoch``)
     - passed (``make test``, ``make model``)
   * - 16
     - A node presents a decision in every cycle, valid or not. The sweep
       and the retry of a pending reassignment took only cycles with no
       decision presented, so no entry was ever found overdue, and with a
       reassignment pending no record was dispatched.
     - high
     - Retries and decisions take the table cycles in turn. The sweep keeps
       a lag of the cycles that they took from it, two per cycle lost and
       one back per read, and goes first while the lag is 512 or more, which
       gives it two table cycles in three. The table is split by handle
       parity, so one sweep read covers two entries. At the specified decision rate
       a pass over 16,384 entries takes 8,226 cycles (17.1 us).
     - ``decide_sweep_flood``, ``decide_sweep_flood_reduced``,
       ``decide_sweep_pass``, ``decide_sweep_pair``, ``top_decision_flood``
     - passed (``make test``)
   * - 17
     - The new node of a reassignment was checked as eligible in one cycle
       and charged its credit in the next. Disabling that node, or lowering
       its credit limit to its outstanding count, in the cycle between gave
       it the event anyway.
     - medium
     - The retry decides the move from flops, and the dispatcher charges
       the new node in the cycle in which it is checked. The old node's
       credit returns one cycle later.
     - ``decide_sweep_move_window``; assertion ``a_move_eligible`` in
       ``lrb_dispatch``
     - passed (``make test``)
   * - 18
     - Link 1 delivers 0x1000 and then 0x0FF9 for event 0x1001, a damaged
       L1ID inside the window but behind the link's last one. The slot
       rules dropped it as late or duplicate without EVMM, so the damage
       was never flagged and event 0x1001 timed out without the link.
     - high
     - A link never steps back, so an L1ID behind its last one (L) is
       damage. It is held until the link's next fragment, for at most
       ``TIMEOUT`` cycles, and placed at L + 1 with EVMM only as rows 21
       and 22 state. Otherwise it is dropped into ``WINDOW``. An L1ID equal
       to L is a duplicate. Behind an L that a damaged L1ID set, the slot
       rules still apply directly, so one forward-damaged fragment does not
       push the good ones after it off their events.
     - ``assemble_seq_backward``, ``assemble_seq_back_extra``,
       ``assemble_seq_back_aged``, ``assemble_seq_back_timeout``,
       ``assemble_seq_other``,
       ``assemble_seq_random_*``
     - passed (``assemble_*`` unit tests, ``top_seq_backward``,
       ``top_seq_behind_last``, ``top_robustness``, which draws L1ID damage
       in both directions)
   * - 19
     - After reset the links' first fragments arrive 40,000 cycles (83 us)
       apart, within the skew of the reference documents. At the reduced size a
       candidate of the reference vote lapsed after 64 units of 480 cycles
       (64 us), so the first link's fragment was placed alone before the
       others could vote.
     - medium
     - A candidate lapses ``TIMEOUT`` cycles after it was entered, so a
       vote lasts as long as the event it belongs to at every
       configuration.
     - ``assemble_vote_lapse``, ``top_vote_skew``
     - passed (``make test``)
   * - 20
     - A link repeats its fragment for 0x1000 after event 0x1000 has
       closed. The copy was counted in ``LATE``, while the same copy
       before the close was counted in ``DUP``.
     - low
     - A fragment whose L1ID equals its link's last one is a duplicate
       whatever the state of its slot, and ``DUP`` counts it.
     - ``assemble_dup``, ``assemble_dup_closed``, ``assemble_close_meet``,
       ``top_seq_backward``
     - passed (``make test``)
   * - 21
     - Every link has placed events B to B + 9 and traffic stops. Link 2
       repeats its fragment for B + 3, which is held behind L. No next
       fragment comes, so after ``TIMEOUT`` it is placed at L + 1 = B + 10
       with EVMM, opens that slot alone and closes it with TOUT. When the
       real event B + 10 arrives, links 0, 1 and 3 are late and link 2 is a
       duplicate. A candidate outside the window that lapses does the same.
     - high
     - A fragment held behind L is placed at L + 1 only when an open slot
       holding L + 1 reaches three quarters of its timeout before the hold
       time-out, and is otherwise dropped into ``WINDOW`` with L unchanged.
       A lapsed candidate, or one left by another candidate's vote, is never
       placed at L + 1 and is dropped into ``WINDOW`` instead. A slot of
       L + 1 that opens more than a quarter of ``TIMEOUT`` after the hold
       began does not take the fragment, which is listed as a known issue.
     - ``assemble_seq_back_timeout``, ``assemble_seq_back_lowrate``,
       ``assemble_seq_outside_lowrate``, ``top_seq_behind_last``,
       ``top_vote_skew``
     - passed (``assemble_*`` unit tests and the named top-level tests)
   * - 22
     - Link 1 sends B to B + 4 and then repeats B + 3 and B + 4. Each is
       placed at L + 1, so L runs two events ahead and every later fragment
       of the link is placed two events late with EVMM until a flush. A
       pause of 256 ECRs does the same to every link.
     - high
     - A fragment held behind L is placed at L + 1 only when the link's
       next fragment is newer than L + 1, or as row 21 states, and is
       otherwise dropped into ``WINDOW`` with L unchanged.
     - ``assemble_seq_replay_two``, ``assemble_seq_pause256``,
       ``top_seq_backward``
     - passed (``assemble_*`` unit tests and the named top-level tests)
   * - 23
     - Link 1 has L = B + 4 and receives a stale fragment B - 0x400 and then
       the real B + 5. The stale one is judged without a vote and placed at
       B + 5 with EVMM, and the real B + 5 is dropped as a duplicate.
     - medium
     - The next-fragment test of row 22 applies to a candidate judged
       without a vote. On a link that is not fresh, a candidate whose next
       fragment is not newer than L + 1 is dropped into ``WINDOW``.
     - ``assemble_seq_outside_stale``
     - passed (``assemble_*`` unit tests)
   * - 24
     - After a flush the first fragment of link k is B + k. Links 0 to 3
       fill the four vote candidates, and links 4 to 15 find no room and
       drop every fragment into ``WINDOW`` until the first candidate lapses,
       up to ``TIMEOUT``.
     - medium
     - Each link holds at most one candidate and always has room for one,
       and section 5.3 states the outcome.
     - ``assemble_vote_five``, ``top_vote_sixteen``
     - passed (``make test``)
   * - 25
     - Section 9.6 says a record that leaves while ``REQ_CTRL.ENABLE`` is 0
       sends no request, but section 9.8 samples ENABLE when the record's
       first beat leaves the input queue, which can be after software sets
       it.
     - low
     - Section 9.6 refers to the sampling rule of section 9.8.
     - none, a specification wording
     - closed by the wording
   * - 26
     - Section 8.3 says a retry is ready under the same conditions as the
       sweep, which include that no reassignment is pending, while a retry
       exists only when one is pending.
     - low
     - Section 8.3 states the retry's own conditions.
     - none, a specification wording
     - closed by the wording
   * - 27
     - Each reassignment adds 16 cycles to a sweep pass. Eight nodes of 64
       credits declared dead together give 16,418 cycles (34.2 us), and a
       decision flood gives about 34.7 us, both above 34 us.
     - low
     - The sweep marks overdue entries and never waits for an action, as
       row 48 states, so a reassignment takes no cycle from a pass.
     - ``decide_sweep_dead_eight``, ``decide_sweep_flood_full``
     - passes (``make test``)
   * - 28
     - With ``OVERDUE`` at 4,095 and a pass longer than 16,384 cycles, an
       entry seen at age 4,094 is next seen at age 0 modulo 4,096 and
       escapes for a further 140 ms.
     - low
     - The due mark is kept until the entry is acted on or freed, as row 49
       states, so ``OVERDUE`` keeps its whole range.
     - ``decide_sweep_overdue_max``
     - passes (``make test``)
   * - 29
     - After a flush link k resumes at B + k, and the first fragment of link
       3 arrives first, damaged to B + 3 + 2^20. Each link holds its own
       candidate, no L1ID reaches a majority, every next fragment waits, and
       the damaged candidate lapses first. It sets G while G is unset, so up
       to several hundred undamaged fragments of the other links are dropped
       into ``WINDOW`` and a record opens at the damaged L1ID.
     - high
     - The vote of X counts the enabled links whose candidates lie less
       than the slot count from X. The ninth link on B + k wins, every
       candidate near the winner is placed at its own L1ID, and the damaged
       one is judged again and dropped. Section 5.3 states that a damaged
       first fragment can still set G when no more than half of the enabled
       links deliver within ``TIMEOUT``.
     - ``assemble_vote_staggered``, ``assemble_vote_five``,
       ``assemble_vote_forming``
     - passed (``assemble_*`` unit tests)
   * - 30
     - Links 0 to 7 hold candidate 0x0700_0000 outside the window and wait
       with 0x0700_0001, links 8 to 15 are silent, and software disables
       links 8 to 15. A change of the enables counted no vote and no further
       candidate could be entered, so the candidates lapsed and were dropped
       and event 0x0700_0000 was lost on every live link.
     - high
     - A fragment waiting for the vote counts its link's candidate again at
       its decision, and every such fragment is decided again after each
       change of the assembler's copy of ``LINK_EN``. The vote is won a few
       cycles after the change. A vote with no fragment waiting behind its
       candidates still waits for a further candidate or lapses, as section
       5.3 states.
     - ``assemble_vote_masked``, ``assemble_vote_masked4``,
       ``assemble_vote_enable``
     - passed (``assemble_*`` unit tests)
   * - 31
     - In the case of row 29 without the damage, no vote forms and every
       link waits for the first lapse after each flush, 150 us at the reset
       ``TIMEOUT``, behind XOFF.
     - low
     - The vote over the window of row 29 is won by the ninth first fragment,
       so no link waits for a lapse.
     - ``assemble_vote_five`` (no lapse, no ``WINDOW`` drop),
       ``assemble_vote_staggered``
     - passed (``assemble_*`` unit tests)
   * - 32
     - A count taken one stage ahead adds the previous decision's entry
       without its enable, and a link entering right after another one on
       the same L1ID takes no stamp from it. A vote could then be won at
       exactly half of the enabled links, and two candidates of one vote
       lapsed a cycle apart.
     - low
     - The added entry is counted only with the enable that the decision
       stage will see, and the entered L1ID is compared directly with the
       following one. Each candidate lapses ``TIMEOUT`` cycles after its
       own entry, so no stamp is shared.
     - assertions ``a_enter_count``, ``a_recount`` and ``a_holders`` in
       ``lrb_assemble_vote``; ``assemble_vote_random_*``,
       ``assemble_vote_enable``, ``assemble_vote_join_lapse``
     - passed (``assemble_*`` unit tests)
   * - 33
     - A candidate judged again without a vote on a fresh link inside the
       window could be read as placed with EVMM, or at L + 1 from the reset
       value of L.
     - low
     - Section 5.3 states that a fragment judged without a vote is first
       tested by the in-sequence rows, so on a fresh link inside the window
       it is placed at its own L1ID without EVMM.
     - ``assemble_vote_five`` and ``assemble_vote_staggered`` (no EVMM),
       ``assemble_vote_forming``
     - passed (``assemble_*`` unit tests)
   * - 34
     - A link holding candidate 0x0700_0000 receives a copy of it. The
       candidate was judged again without a vote and placed at L + 1 with
       EVMM, which opened a record of an event that never happened.
     - low
     - A next fragment equal to the link's candidate is a duplicate,
       dropped and counted in ``DUP``, and the candidate stays.
     - ``assemble_vote_candidate_copy``
     - passed (``assemble_*`` unit tests)
   * - 35
     - A link disabled right after a flush delivers a damaged fragment that
       would be a candidate. No rule said what happens, and one reading let
       it set G without a vote.
     - low
     - Section 5.3 states that such a fragment is judged without a vote and,
       while G is unset, dropped and counted in ``WINDOW``.
     - ``assemble_vote_disabled_first``
     - passed (``assemble_*`` unit tests)
   * - 36
     - A link holding candidate 0x0700_0123 receives 0x0800_0000, the first
       after an ECR. Only candidate plus one waited, so the candidate was
       judged again and placed at L + 1 before the slower links could vote.
     - low
     - The first L1ID after an ECR from the candidate also waits for the
       vote.
     - ``assemble_vote_ecr_next``
     - passed (``assemble_*`` unit tests)
   * - 37
     - A held fragment of link k falls due (taken, lapsed or aged) while the
       link drains a backlog of short fragments alone. With the tail at the
       stage head counted in ``commit_wait[k]``, the block or the wait of
       link k is set in every cycle, so the held fragment is passed by up to
       about 18 later fragments of its link, and section 5.3 gives no rule
       for a second next fragment or for one that meets a won or lapsed
       candidate not yet placed.
     - low
     - ``commit_wait[k]`` counts a tail only in a cycle in which it may be
       taken. The page writer leaves a tail for the cycle after its link's
       block clears and while the assembler offered a held fragment of that
       link in the cycle before (``hold_due``), so a due held fragment goes
       first. One fragment can still pass when its tail could be taken in the
       cycle the held fragment fell due, or when a lower-numbered link's held
       fragment was offered instead; the rule of section 5.3 for that next
       fragment is left to the assembler's vote rules and is listed.
     - ``page_buf_commit_wait``, ``page_buf_commit_wait_formal`` (no tail
       taken after a held offer or in the cycle after its block), assertions
       ``a_take_free`` in ``lrb_page_write``, ``a_commit_block`` and
       ``a_held_not_waiting`` in ``lrb_assemble``; ``top_link_masked``,
       ``top_reset_mid_traffic``, ``top_idle_gap``
     - passes (``make test``); the remaining pass is a known issue
   * - 38
     - A held release of link k and the next commit of link k meet on the
       link's sequence state. With L = 100 and 103 held ahead, an aged
       release of 103 and the tail of 102 reaching the stage head in the same
       stretch give different records (103 placed at 101 with EVMM, or 103 at
       its own L1ID and 102 and the real 103 dropped), and the cycle that
       decides it cannot be seen at the ports.
     - low
     - Sections 4.5 and 12 state that the order of a held fragment and the
       next fragment of its link is free and that either order is decided by
       the rules of section 5.3.
     - none, a specification wording; no top-level test drives a link more
       than the skew late against its own held fragment
     - open, a known issue (the reference model predicts one order only)
   * - 39
     - The signal table defined ``commit_block[k]`` without fragments that
       wait for the vote. If such a fragment did not hold the block, the page
       writer could take the following tail and a link would have two commits
       past the writer.
     - low
     - A commit that waits for the vote is parked and holds the block, as a
       commit waiting for its slot does, as the signal table of section
       4.5 states.
     - assertion ``a_busy`` in ``lrb_assemble`` (the block equals the parked
       and in-flight commits) and ``a_commit_block``,
       ``assemble_seq_random_full``, ``top_random_d``
     - passes (``make test``)
   * - 40
     - The round robin "among the links with a tail at the head" would, read
       literally, grant a link whose block is set or whose commit is queued,
       and lose a take in that cycle.
     - low
     - The tail arbiter requests only for links whose tail may be taken, and
       section 4.5 says the round robin runs among those.
     - ``page_buf_block`` (no fragment of another link stuck behind a blocked
       link), ``page_buf_latency`` (16 links ending together, one commit per
       cycle)
     - passes (``make test``)
   * - 41
     - Force mode under a decision flood. Handles 3,936 to 4,000 fall
       overdue at one tick T. The sweep queues 32 of them and marks handle
       4,000 due with the queue full. The nodes of the queued entries answer,
       so their queue entries are dropped, and only about 8 entries are
       forced. Handle 4,000 is queued a pass later and forced about 25,100
       cycles after T, above the bound of section 8.4 (16,832 cycles with A
       = 8), which counted only reassigned and forced entries.
     - medium
     - A counts every entry that leaves the queue, reassigned, forced or
       dropped. Each pass lost to a full queue still takes 32 entries off it.
     - the bound of section 8.4 checked for every action in
       ``decide_sweep_all_overdue``, ``decide_sweep_dead_eight`` and
       ``decide_sweep_flood_full`` (forwarded overdue entries counted in A),
       and by the reference model in every top-level test
     - passes (``make test``)
   * - 42
     - Reassign mode with the record stream held and the notice buffer
       full. Software writes MODE = 1, the retry of the head enters with no
       room test, and MODE = 0 is written back before its check cycle. The
       check cycle moves the entry and puts a third notice into the
       two-entry buffer.
     - medium
     - Notice room is tested in the check cycle. A move chosen without room,
       or with stale candidates, changes nothing and the entry is retried.
     - assertion ``a_move_other`` (room for the notice at every move),
       ``a_redo_changes_nothing``; ``decide_sweep_random`` changes the mode
       under traffic. No test writes the mode twice within one retry.
     - passes (``make test``)
   * - 43
     - A stale decision for the queue head, from a dead node, is in the write
       stage in the check cycle of the head's retry. If the retry is dropped
       on any decision to its handle, the head is popped while the entry
       keeps its queued mark. The sweep skips queued entries, so the event
       never gets a decision.
     - high
     - A retry in flight and a queue entry are dropped only by a forwarded
       decision. Section 12 states that a discarded decision leaves a queued
       entry and its retry unchanged.
     - ``decide_sweep_retry_discard`` (stale and wrong-node decisions at
       every offset around the mark and the retry, two meetings in the
       check cycle); assertions ``a_queued_live`` (every queued entry has
       exactly one live queue entry), ``a_drop_freed``, ``a_act_once``
     - passes (``make test``)
   * - 44
     - Reassign mode, record stream held, two notices in the buffer, and
       every other node dead or at its credit limit. Retries in reassign
       mode waited for notice room, so no forced accept left while the
       record stream was held, although forced accepts leave on the
       decision stream.
     - low
     - A retry needs no notice room to enter. The room is tested only when a
       move is chosen. A head that is forced leaves while the record stream
       is held. A head that waits for room is retried every three cycles,
       which costs the sweep its share of table cycles but stays within the
       pass bound (12,288 cycles measured with the notices held).
     - ``decide_sweep_retry_room`` (forced with the notices held),
       ``decide_sweep_all_overdue_held``, ``decide_sweep_dead_eight_held``
     - passes (``make test``)
   * - 45
     - Software rewrites ``NODE_CFG`` of all 256 nodes at one write every 3
       cycles. Each write can make the candidates stale for the selection
       latency, so retries in reassign mode wait about 770 cycles, with no
       term for it in the bound.
     - low
     - Section 8.3 states what makes the candidates stale (a pick or move
       within the selection latency, or a candidate no longer eligible), and
       section 8.4 adds the cycles spent waiting for them beyond the
       selection latency to the bound.
     - none, a specification wording. No test writes ``NODE_CFG`` in a
       burst during retries.
     - closed by the wording
   * - 46
     - The bound of section 8.4 used 16,320 cycles per pass and a queue of
       32 at every size, so at the formal size (4 entries, a pass of about
       260 cycles) it gave 16,832 cycles and the liveness check of the
       formal harness could not take its figure from the specification.
     - low
     - The bound uses P, the pass bound of the configuration from the table
       of section 8.3, and P is 16,320 cycles at full size.
     - none, a specification wording. ``fv_decide`` keeps its own bound
       (longest wait 358 cycles, ``make test T=fv_decide``)
     - closed by the wording
   * - 47
     - Wording: with room for one only the even entry of a pair is queued;
       records wait only while the head is live; the due mark is cleared by
       freeing and allocation; a retry in flight counts against the output
       FIFO for its own room test and for TREADY.
     - low
     - Sections 8.3 and 12 say so.
     - assertion ``a_out_room`` (no output FIFO overflow),
       ``decide_sweep_backpressure``
     - passes (``make test``)
   * - 48
     - A deferred entry stopped the sweep, each reassignment added 16 cycles to a pass and a
       pair of overdue entries cost three more table cycles, so a pass took
       about 68 us with every entry overdue, 34.2 us with eight dead nodes
       and 34.7 us under a decision flood, against 34 us.
     - high
     - The sweep marks overdue entries due and queued and never waits for an
       action. Retries from a 32-entry queue act on them. A lag rule gives
       the sweep two table cycles in three, so a pass over 16,384 handles
       takes at most 15,058 cycles (31.4 us) under any load.
     - ``decide_sweep_all_overdue``, ``decide_sweep_dead_eight``,
       ``decide_sweep_flood_full``, each also with the notices held, at
       16,384 entries; ``top_sweep_all_overdue``,
       ``top_sweep_dead_eight_held``
     - passes (``make test``); longest pass 12,314 cycles
   * - 49
     - With the sweep of row 48 and ``OVERDUE`` at 4,095, an entry seen at
       age 4,094 was next seen at age 0 and escaped for a further 140 ms.
     - low
     - The due mark is kept until the entry is acted on or freed, and a pass
       is shorter than one time unit, so every age is read.
     - ``decide_sweep_overdue_max`` (age 4,094 then 4,095 over the full
       table, and entries overdue across the wrap of the clock)
     - passes (``make test``)
   * - 50
     - Reassign mode, one overdue entry at the head of the queue, records of
       one link waiting back to back. A record is picked in cycle t. The
       next choice is offered at t + 22, but records wait while the head is
       live, so the retry takes it and moves the entry at about t + 24. The
       move discards the passes, and the next record is picked at about
       t + 46, against the bound of section 7.3 of at most G + R + 1 = 22
       cycles after the previous pick. With 32 live entries queued, records
       wait about 700 cycles. ``top_dispatch_short`` measured a wait of
       622 cycles with four silent nodes (92 notices).
     - low
     - Records never wait for a pending reassignment, and a move discards
       no pass. It only makes the candidates stale until
       a pass counts it, and a record whose lowest node the move filled
       takes the second node of the choice. Section 7.3 gives the wait as
       G + R + 1 cycles after the previous pick, or G + R + 2 (23 at full
       size) when a move is charged in the cycle the choice is first
       offered.
     - ``top_dispatch_short`` (longest wait with reassignments 23 cycles),
       ``dispatch_reassign``, ``decide_sweep_backpressure``
     - passes (``make test``)
   * - 51
     - Section 8.3 gives the pass bound of 15,058 cycles for allocations at
       most once every six cycles (section 7), a spacing that section 7
       does not give. Picks come at most once every 22 cycles, which gives
       about 13,140 cycles.
     - low
     - The pass-time table cites the spacing of G + R + 1 cycles of section
       7.3 and gives 13,143 cycles. Section 8.5 uses the same spacing.
     - none, a specification wording
     - closed by the wording
   * - 52
     - Software revives node 9, which is idle and the only node of load 0,
       in cycle w, and a record granted at w + 3 goes to node 12. Section
       7.2 reads the alive flag as it stands when the group is read, and
       section 7.5 says that a ``NODE_CFG`` write takes effect at the next
       read, but no section says in which cycle a ``NODE_REVIVE`` write
       sets the alive flag, so the outcome cannot be judged.
     - low
     - Section 7.5 lists the cycle from which each change is seen: a
       ``NODE_CFG`` write from the cycle after its access cycle, a revival
       from the second cycle after it, and a death from the second cycle
       after the check cycle of the retry whose miss declares it.
     - reference model (a revival is taken as read by the scan from the
       cycle of the write); no test revives a node under traffic
     - closed by the wording
   * - 53
     - Sixteen links deliver empty fragments together (41 cycles from the
       last end word to the first beat, ``top_latency_all_links``), record
       stream idle, reassign mode. A retry
       moves an overdue entry just before the record is granted. Records
       wait while the reassignment is pending, and the move discards the
       passes, so the grant comes at least 22 cycles later and the first
       beat about 63 cycles after the end word, against 48 in section 6.6.
       The one-beat notice is the only other traffic on the stream.
     - low
     - Records never wait for a reassignment, a move discards no pass, and
       the grant falls back to the second node of the choice, so a move
       costs a record at most the one cycle of its charge. Section 6.6
       holds with reassignments and states the remaining conditions: the
       choice holds two eligible nodes, and no node death or ``NODE_CFG``
       write has taken both since they were read. Otherwise the grant can
       wait up to 2G + R cycles after the change (listed in
       ``KNOWN_ISSUES.txt``).
     - ``top_latency_all_links`` (41 cycles with empty fragments, without
       reassignments),
       ``top_dispatch_short`` (longest wait with reassignments 23 cycles);
       no test moves an entry in the cycle of an idle-stream grant
     - passes (``make test``)
   * - 54
     - Reassign mode, every node dead or at its credit limit (as in
       ``top_sweep_all_overdue``, every node silent). A pass then finds no
       eligible node. Section 7.4 makes the candidates fresh only in a cycle
       in which a choice is offered, and section 7.2 does not say whether a
       pass without an eligible node offers a choice. Read as not offered,
       the candidates are never fresh, no retry acts, and the overdue
       entries are never forced, which breaks one decision per dispatched
       record.
     - medium
     - Sections 7.2 and 7.4 state that a pass with no eligible node offers
       an empty choice, whose candidates are fresh, so a retry forces its
       entry.
     - ``top_sweep_all_overdue``, ``decide_sweep_all_overdue``,
       ``dispatch_reassign_five`` and ``dispatch_reassign_formal`` (the
       unit is judged in every cycle, 5,542 and 14,876 cycles with a fresh
       empty choice)
     - passes (``make test``)
   * - 55
     - N = 2, 256 slots. L1ID 20,000 (quotient 10,000) times out without
       link 7, and its slot is released with its tag. Link 7's fragment
       20,000 arrives 160 µs later, in sequence. The window was kept in
       L1IDs but the tag held the quotient, so the tag never fell inside the
       window, the slot opened again and L1ID 20,000 left a second record
       and got a second decision.
     - high
     - One number space. Tags, windows and every comparison are 32-bit
       serial arithmetic on L1IDs, and only the slot index is the quotient
       modulo the slot count. The reach beyond the oldest open L1ID, the
       late distance and the page reserve are measured in L1IDs, N times
       their single-chip value. Section 16.6 lists each rule with its
       distance.
     - ``sys_timed_out_n2``, ``sys_basic_n2``, ``sys_basic_n3``,
       ``sys_basic_n16``, ``top_chip_foreign_n2``, ``top_chip_reserve``;
       ``slots_prove`` and ``slots_cover`` with N a fixed free input of 1 or
       2. The review's case at N = 16 has no directed test of its own
     - passes (``make test``, ``make formal``)
   * - 56
     - N goes from 2 to 3, each chip flushed over its own APB. Chip 2's
       flush ends first and its links run on while chips 0 and 1 still use
       the old split. L1ID 1,001 is built by chips 1 and 2, and L1ID 1,000
       by none.
     - high
     - With N above 1 written or in effect, a chip leaves a reset or a flush
       held: XOFF stays asserted on every link, link words are discarded and
       BUSY is asserted until a ``CTRL.RUN`` write. Software flushes every
       chip, waits for every flush-done and then writes RUN to each, and the
       OR of the XOFFs holds every link until the last chip runs (sections
       16.3 and 16.4).
     - ``sys_change_n`` (the chips' flushes ending at different times under
       traffic, one record per L1ID), ``top_chip_barrier``, ``top_chip_reg``
     - passes (``make test``)
   * - 57
     - N = 3 under traffic, chip 1 alone is reset by its pin. Its register
       returned to N = 1 and index 0, so it built every L1ID and, once its
       nodes were enabled, sent records that chips 0 and 2 also sent.
     - high
     - The reset value of the chip count and index comes from the straps
       ``chip_count_i`` and ``chip_index_i``, and with N above 1 the chip
       leaves reset held until RUN (section 16.3).
     - ``sys_reset_one_n3``, ``top_chip_barrier``, ``top_chip_reg``
     - passes (``make test``)
   * - 58
     - N = 3, L1ID 0x0100_0000, the first event after the first ECR. Its
       L1ID modulo 3 is 1, but the plan split by event count and gave it to
       chip 0, so a system built to the requirement's rule looked for it on
       the wrong chip.
     - high
     - An event belongs to chip L1ID mod N on the full 32 bits, found by a
       recurrence of eight 4-bit digits in each receiver. At the 2\ :sup:`32`
       wrap the quotient restarts, and a slot still held by an event from
       before the wrap makes the newer fragment wait (sections 16.2 and
       16.8). The latency target is measured again with N = 3.
     - ``sys_ecr_wrap_n3``, ``sys_ecr_wrap_n16`` (every record judged by the
       reference model), ``top_chip_foreign_n3``, ``top_chip_latency_n3``,
       ``sys_latency_n3``
     - passes (``make test``)
   * - 59
     - N = 16 after a flush, links resuming near L1ID 50,000, link 9's first
       fragment damaged to 52,048. In a window of 4,096 L1IDs it counted in
       the vote and became link 9's L, unmarked and unflagged, and about
       2,000 undamaged fragments of link 9 then fell behind L and were
       dropped.
     - high
     - The sequence rules keep their windows (vote distance, fresh links,
       hold, damage) at the slot count in L1IDs for every N, because they
       measure link skew and damage. Only the slot table's reach, the wait
       beyond the oldest open L1ID, becomes the slot count times N
       (section 16.6).
     - ``sys_damage_first_n16``, ``sys_robust_n3``, ``sys_throughput_n3``
     - passes (``make test``)
   * - 60
     - ``TIMEOUT`` 3,000, links 0 to 3 send events 1 to 4 together, none
       sends event 5, and all send event 6. Every link holds 6 ahead of
       L + 1 and no slot of 6 is open, so nothing releases it. Event 6 is
       held until each link's next fragment and, at the end of a run, until
       the flush discards it. One enabled link that loses a fragment does
       the same.
     - high
     - A fragment held ahead of L + 1 is placed at its own L1ID without
       EVMM ``TIMEOUT`` cycles after the decision that held it, if G was not
       newer than L then and has not moved since, and every other link
       holding the same L1ID is placed with it. The event closes within
       ``TIMEOUT`` + slots + 16 cycles of its first commit (section 5.3). A
       next fragment within ``TIMEOUT`` resolves the hold as before. A hold
       after G passed L or moved times out at ``2 x TIMEOUT`` (row 65).
     - ``assemble_seq_lost_all``, ``assemble_seq_lost_all16``,
       ``assemble_seq_lost_all_formal``, ``assemble_seq_lost_one``,
       ``assemble_seq_hold_kept``, ``top_seq_hold_timeout``,
       ``top_seq_hold_timeout_one``, ``top_seq_hold_resolved``,
       ``top_seq_fix_reduced_r``
     - passes (``make test``)
   * - 61
     - Every link sends 0x0100_0000 to 0x0100_0008. Link 5's copy of
       0x0200_0000 carries 0x1200_0000, outside the window, and is placed
       at L + 1 = 0x0100_0009 and dropped as late, so 0x0200_0000 times out
       without link 5. A copy of 0x0300_0000 damaged to 0x0300_0003 is held,
       resolved by 0x0300_0001 at its own L1ID with EVMM, and the link's real
       0x0300_0003 is then a duplicate.
     - high
     - A damaged fragment is placed at the link's next L1ID, which is E, the
       first L1ID after the next ECR from L, when the link's next fragment
       carries E + 1, and L + 1 otherwise. This applies to a held fragment
       ahead of or behind L and to a candidate judged again by the next
       fragment. The owner and slot of E are those of E + 1 stepped back
       once (section 16.6).
     - ``assemble_seq_ecr_candidate``, ``assemble_seq_ecr_candidate16``,
       ``assemble_seq_ecr_held``, ``assemble_seq_ecr_held16``,
       ``assemble_seq_ecr_behind``, ``assemble_seq_ecr_chips3``,
       ``assemble_seq_ecr_foreign3``, ``top_seq_ecr_damage``,
       ``top_seq_fix_reduced_r``
     - passes (``make test``)
   * - 62
     - ``SKID_MARGIN`` 64 and one link that sends fragments of 11 stored
       words back to back, with the record stream held. The source sends 60
       words after it first sees XOFF, but XOFF counted four words per free
       FIFO entry while each fragment also takes a tail entry and a partly
       filled last entry, so 11 words are dropped and one fragment is lost
       as short.
     - high
     - XOFF rises when fewer than ``floor(SKID_MARGIN / 2) + 3`` entries
       are free, the most that the margin's words plus the lag can take in
       any packing, and the limit of ``SKID_MARGIN`` is 245 (section 4.1).
     - ``link_rx_margin_eleven``, ``link_rx_margin_mixed``,
       ``link_rx_margin_worst``, ``top_xoff_well_formed``,
       ``top_xoff_mixed``, ``top_xoff_smallest``,
       ``top_xoff_wide_margin``, ``top_xoff_narrow_margin``,
       ``top_xoff_reduced_r``
     - passes (``make test``)
   * - 63
     - Half the slot count of events open 25 cycles apart under a long
       ``TIMEOUT``, which is then written to 300. Every slot is overdue at
       once, but the sweep closes each overdue slot it meets from its
       position in the round, so the newer half closes before the older.
     - medium
     - Each round takes ``TIMEOUT`` and the cycle count in its first cycle
       and closes the slots overdue then, in visit order from the oldest
       open slot. The closure bound becomes ``t0 + TIMEOUT + 2 x slots + 5``
       (section 5.4).
     - ``assemble_sweep_filed``, ``assemble_sweep_running``,
       ``assemble_sweep_behind``, ``assemble_sweep_bound``,
       ``top_order_timeout_write``, ``top_order_timeout_write_reduced``,
       ``top_order_running``, close proof of ``make formal``
     - passes (``make test``, ``make formal``)
   * - 64
     - Straps N = 2. ``rst_ni`` rises in the resolution window of the first
       flop of the register block's synchronizer, so the registers leave
       reset a cycle after the datapath. HELD is never set, and the links
       run before ``CTRL.RUN``.
     - high
     - The datapath synchronizer is held clear while the register block's
       synchronizer is in reset, so its first flop never sees ``rst_ni``
       rise with a 1 at its input, and the datapath always leaves a pin
       reset three cycles after the registers (section 11).
     - ``top_reset_release``, ``top_reset_release_r``
     - passes (``make test``)
   * - 65
     - ``TIMEOUT`` 3,000, every link sends events 1 to 4 together. (a) Every
       link but link 0 sends 5, and link 0 alone sends 6. (b) Every link but
       link 1 sends 6, link 1 then sends 5 and 7. No link word follows. The
       hold of 6 begins with G newer than L in (a), and G moves under it in
       (b), so the hold time-out of row 60 never acts. No slot of 6 opens,
       and the fragments of 6 are held until the links' next fragments or
       the flush discards them, though in (b) all but one arrived.
     - high
     - Such a hold times out at ``2 x TIMEOUT`` after its decision, the
       second ``TIMEOUT`` counted from the end of the first. The fragment is
       placed at its own L1ID, and every other link holding the same L1ID is
       placed with it. Row 66 takes the EVMM and the mark of L off this
       placement and drops a fragment that no other link holds. A next fragment
       or an open slot of the L1ID within that time resolves the hold as
       before. The event then closes within ``2 x TIMEOUT`` + slots + 16
       cycles of its first commit, or by its own timeout when a link is
       missing (section 5.3).
     - ``assemble_seq_late_*`` (13 tests), ``top_seq_moved_alone``,
       ``top_seq_moved_joint``, ``top_seq_moved_next``,
       ``top_seq_moved_mark``, ``top_seq_moved_write`` (each on every
       build), ``top_seq_moved_trials_reduced``, ``top_bound_*``,
       ``top_chip_hold_n3``, ``sys_hold_g_newer_n2``, ``sys_hold_g_moved_n2``
       and their N = 3 forms, ``sys_hold_mark_n*``,
       ``sys_hold_two_records_n*``
     - passes (``make test``)
   * - 66
     - ``TIMEOUT`` 3,000, every link sends events 1 to 4 together. (a) All
       send 5, the last link's copy with L1ID 9, and then no link word for
       10,000 cycles, then 6 to 10. The hold time-out of row 65 places the
       copy at 9 with EVMM, event 9 opens alone and times out, and the real
       9 gets no record. (b) As row 65 (b): one of the fifteen fragments of
       6, all with L1ID 6, leaves with EVMM. (c) ``TIMEOUT`` 20: event e
       without link j, then e + 1 on every link. Link j's e + 1 joins by the
       hold time-out with EVMM, or is late once the slot has closed, because
       the release that section 5.3 makes at once waits for the sweep.
     - high
     - The hold time-out never gives EVMM and never marks L. The fragment
       goes to the slot rules at its own L1ID when another link holds that
       L1ID as it is sent, or no other link is enabled. Otherwise it joins,
       is a duplicate, is late or waits as those rules say, but where it
       would open the slot it is dropped into ``WINDOW`` with L unchanged.
       A chip that does not own the L1ID drops it when the L1ID is newer
       than G. With ``TIMEOUT`` at most the slot count an open slot lets its
       held fragments go when it opens and when a fragment of its L1ID is
       held, and row 68 adds a fragment held behind L whose L + 1 it holds
       (sections 5.3 and 16.6).
     - ``top_timeout_damaged_silent``, ``top_timeout_alone``,
       ``top_timeout_agree``, ``top_timeout_short`` (each on RoIB-D, RoIB-R
       and the reduced RoIB-R build), ``assemble_seq_timeout_*``,
       ``assemble_chips_timeout2``, ``assemble_chips_timeout3``,
       ``sys_hold_silent_n2``, ``sys_hold_silent_n3``,
       ``sys_hold_join_n2``, ``sys_hold_join_n3``, and the tests of row 65
     - passes (``make test``)
   * - 67
     - The architecture places the deep arrays on the 128 x 64 register
       file and the software tables on the one-port RAMs. The abstracts of
       both run their 96 nm M4 power rails to 24 nm from the signal pins,
       where the technology asks 72 nm between such metal and any other M4
       shape. Six 128 x 64 register files with a flop on every pin routed
       with 237 violations, 148 of them against the rails.
     - high
     - The RAM wrappers tile onto the 64 x 64 and 32 x 46 register files
       only, whose rails keep 72 nm off the pins, and the one-port wrapper
       lays its arrays onto them with one address for the read and the
       write. The layout reads the platform's abstracts unchanged.
     - ``wrappers_macro``, ``make pnr-block``, ``make pnr``
     - passes (``make pnr-block``, ``make pnr``, ``make test``)
   * - 68
     - Reduced RoIB-R, ``TIMEOUT`` 16. Events 1 to 5 on every link, then
       event 6 on links 0 to 2 and, two cycles later, link 3's copy with
       L1ID 3. The copy is held behind L while slot 6 is open and waits for
       the sweep's visit, which comes after slot 6 has closed with TOUT.
       Record 6 leaves without link 3 and the copy is dropped into
       ``WINDOW``. The full-size builds lose the copy the same way at
       ``TIMEOUT`` 64 and 128.
     - high
     - With ``TIMEOUT`` at most the slot count a hold behind L on L + 1 of
       this chip asks for a look-up of the slot of L + 1. The issue stage
       sends it as an aged visit after close requests and releases and
       ahead of every fragment, lowest link first, and an open slot holding
       L + 1 lets the copy go to L + 1 with EVMM (section 5.3).
     - ``top_seq_behind_open``, ``top_seq_behind_open_r``,
       ``top_seq_behind_open_reduced_r``, rows M81 to M83
     - passes (``make test``)
