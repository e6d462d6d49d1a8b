=============
Design review
=============

The architecture was reviewed against the requirements before design work,
by working concrete cases through it and by recomputing its budgets. Rows 1
to 11 come from the first review and rows 12 to 15 from a second one. Rows
16 and 17 are faults later found in the built decision table, rows 18
to 20 faults found in the built assembler, and rows 21 to 28 come from a
review of the later changes (the request builder, the assembler's window
and vote rules, the split decision table, the error log and the per-node
counters). Each
fault that was shown is listed in the table below with its failing case,
its severity, the fix or the reason for none, and the test or run that
covers it. Tests marked "not built yet" do not exist yet. The status column
gives the result of the make target named in it, on the design as it stands.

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
     - passed (``make test``, ``make test-long``); the walk misses 480 MHz
       by 67.6 ps in ``make synth``, a known issue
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
     - passed (``make test``): at most 40 cycles with all links together, 17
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
       1,023 free pages and the fewest free pages seen was 977, against a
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
     - A weight change recomputes the load as the outstanding count times
       the new cost.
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
     - G is acquired by a vote: when more than half of the enabled links
       deliver agreeing L1IDs outside the window, G takes that L1ID, their L
       is reloaded and their fragments are placed without EVMM. After reset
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
     - There is no fixed hold time-out. A held fragment waits for its link's
       next fragment, or is placed when an open slot with the held L1ID
       nears its own timeout.
     - ``assemble_seq_aged``, ``top_seq_hold_lowrate``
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
     - A pending retry goes ahead of decisions. The sweep keeps a lag of
       the cycles that decisions took from it and, once the lag reaches
       256, takes every second cycle. The table is split by handle parity,
       so one sweep read covers two entries. At the specified decision rate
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
       ``TIMEOUT`` cycles, and placed at L + 1 with EVMM, unless that next
       fragment is L + 1 itself, which leaves it no event and drops it into
       ``WINDOW``. An L1ID equal to L is a duplicate. Behind an L that a
       damaged L1ID set, the slot rules still apply directly, so one forward-damaged fragment does not push
       the good ones after it off their events. Rows 21 and 22 later
       narrowed when the held fragment goes to L + 1.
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
     - Place a fragment held behind L at L + 1 only when the link's next
       fragment is newer than L + 1, and otherwise drop it into ``WINDOW``
       and leave L unchanged.
     - ``assemble_seq_replay_two``, ``assemble_seq_pause256``,
       ``top_seq_backward``
     - passed (``assemble_*`` unit tests and the named top-level tests)
   * - 23
     - Link 1 has L = B + 4 and receives a stale fragment B - 0x400 and then
       the real B + 5. The stale one is judged without a vote and placed at
       B + 5 with EVMM, and the real B + 5 is dropped as a duplicate.
     - medium
     - Apply the next-fragment test of row 22 to a candidate judged without
       a vote. On a link that is not fresh, a candidate whose next fragment
       is not newer than L + 1 is dropped into ``WINDOW``.
     - ``assemble_seq_outside_stale``
     - passed (``assemble_*`` unit tests)
   * - 24
     - After a flush the first fragment of link k is B + k. Links 0 to 3
       fill the four vote candidates, and links 4 to 15 find no room and
       drop every fragment into ``WINDOW`` until the first candidate lapses,
       up to ``TIMEOUT``.
     - medium
     - Keep one candidate per link, and state the outcome in section 5.3.
     - ``assemble_vote_five``
     - fails, a known issue
   * - 25
     - Section 9.6 says a record that leaves while ``REQ_CTRL.ENABLE`` is 0
       sends no request, but section 9.8 samples ENABLE when the record's
       first beat leaves the input queue, which can be after software sets
       it.
     - low
     - Section 9.6 refers to the sampling rule of section 9.8.
     - not built yet
     - open
   * - 26
     - Section 8.3 says a retry is ready under the same conditions as the
       sweep, which include that no reassignment is pending, while a retry
       exists only when one is pending.
     - low
     - State the retry's own conditions.
     - none, a specification wording
     - open
   * - 27
     - Each reassignment adds 16 cycles to a sweep pass. Eight nodes of 64
       credits declared dead together give 16,418 cycles (34.2 us), and a
       decision flood gives about 34.7 us, both above 34 us.
     - low
     - None yet. The misses are listed.
     - ``decide_sweep_flood``, ``decide_sweep_pair``
     - open, a known issue
   * - 28
     - With ``OVERDUE`` at 4,095 and a pass longer than 16,384 cycles, an
       entry seen at age 4,094 is next seen at age 0 modulo 4,096 and
       escapes for a further 140 ms.
     - low
     - Clamp ``OVERDUE`` a few units below its maximum and state the limit.
     - not built yet
     - open, a known issue
