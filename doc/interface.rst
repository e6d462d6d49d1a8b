=======================================
Lorgues-RoIB interface specification
=======================================

.. contents::
   :depth: 2

1 Description
=============

Lorgues-RoIB builds one region-of-interest record for each level-1 accept
from fragments that arrive on up to sixteen links, and sends each record to
one of up to 256 second-level nodes. A node answers each record with a
decision, which the block checks against its decision table and forwards to
the event builder. The block runs on one clock (480 MHz in the reference
flow) with one active-low asynchronous reset.

Fragments are parsed and checked per link, buffered in a shared store of
64-byte pages and attached to an event slot selected by the L1ID. A slot
closes when every expected link has delivered or when its timeout expires,
and the closed slot leaves as one record on a 128-bit AXI4-Stream whose TDEST
names the node. The node is the eligible node with the lowest weighted load.
Each dispatched record holds one entry of a 16,384-entry decision table until
its decision is forwarded, or until the entry is reassigned or force-accepted.

Two builds ship with the same ports. RoIB-D builds and dispatches. RoIB-R
also issues RoI-guided data requests on the request stream. In RoIB-D the
request stream never asserts TVALID.

Field names such as BCMM, EVMM, TOUT, IDTE, DOFL and LRS are those of the
Specification of the LVL1/LVL2 trigger interface, section 3.2.1 (error bits
of the first status word) and section 3.2.2 (status bits of the second
status word). The fragment format is the standard ROD format of section 3,
table 1 of the same document.

2 Configurations
================

All sizes come from one configuration. The builds and their sizes are listed
in the table below.

.. list-table:: Configurations
   :header-rows: 1

   * - Field
     - RoIB-D, RoIB-R
     - Reduced (layout)
     - Formal
   * - Links
     - 16
     - 4
     - 2
   * - Event slots
     - 256
     - 64
     - 4
   * - Pages of 64 bytes
     - 8,192 (512 KB)
     - 1,024 (64 KB)
     - 8
   * - Link FIFO words
     - 512
     - 512
     - 16
   * - Nodes
     - 256
     - 256
     - 2
   * - Decision entries
     - 16,384
     - 1,024
     - 4

3 Ports
=======

Every output is driven from the rising edge of ``clk_i``. Every input is
sampled on the rising edge. The AXI4-Stream ports follow the AMBA
AXI4-Stream protocol: once TVALID is asserted, TVALID and the payload stay
stable until TREADY is seen, and every packet ends with TLAST. The ports of
the full-size builds are listed below. The link buses are arrays of
``links`` entries, so the reduced and formal builds have fewer.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``link_data_i[k]``
     - in
     - 16 x 32
     - Link word
   * - ``link_ctrl_i[k]``
     - in
     - 16
     - Word is a control word
   * - ``link_valid_i[k]``
     - in
     - 16
     - Word present this cycle (no ready)
   * - ``link_xoff_o[k]``
     - out
     - 16
     - Stop sending (section 4.1)
   * - ``dec_in_tvalid_i``, ``dec_in_tready_o``
     - in, out
     - 1, 1
     - Decisions from the nodes
   * - ``dec_in_tdata_i``
     - in
     - 64
     - Decision word (section 8.1)
   * - ``dec_out_tvalid_o``, ``dec_out_tready_i``
     - out, in
     - 1, 1
     - Decisions to the event builder
   * - ``dec_out_tdata_o``
     - out
     - 64
     - Decision word (section 8.1)
   * - ``rec_tvalid_o``, ``rec_tready_i``
     - out, in
     - 1, 1
     - Record stream
   * - ``rec_tdata_o``
     - out
     - 128
     - Record beat (section 6)
   * - ``rec_tkeep_o``
     - out
     - 16
     - Byte enables, in groups of four
   * - ``rec_tlast_o``
     - out
     - 1
     - Last beat of a record or notice
   * - ``rec_tdest_o``
     - out
     - 8
     - Node number
   * - ``mon_tvalid_o``, ``mon_tready_i``
     - out, in
     - 1, 1
     - Monitor stream
   * - ``mon_tdata_o``, ``mon_tkeep_o``, ``mon_tlast_o``
     - out
     - 128, 16, 1
     - Copy of a selected record
   * - ``req_tvalid_o``, ``req_tready_i``
     - out, in
     - 1, 1
     - Request stream (RoIB-R)
   * - ``req_tdata_o``, ``req_tlast_o``
     - out
     - 128, 1
     - Request beat (section 9)
   * - ``req_tdest_o``
     - out
     - 8
     - Readout server number
   * - ``busy_o``
     - out
     - 1
     - BUSY level (section 10)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1, 1, 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 response

4 Link input
============

4.1 Word protocol
-----------------

A link presents at most one 32-bit word per cycle. ``link_valid_i`` marks a
word and ``link_ctrl_i`` marks it as a control word. There is no ready. Each
link has a 512-word FIFO. ``link_xoff_o[k]`` is asserted while the free space
in link k's FIFO is below the skid margin (register ``SKID_MARGIN``, 64 words
at reset) or while a global water mark is crossed (section 10). A link source
must stop within the skid margin of words after it sees XOFF. XOFF reflects
the words presented up to three cycles earlier, so the margin must cover that
lag as well as the source's own reaction. The margin must not exceed the FIFO
size less 12 words (500), or XOFF can be held on an open fragment for ever.

The FIFO holds 128 entries of four words. A fragment takes one entry per four
stored words, rounded up, plus a tail entry that is reserved when its first
word is stored. A word that needs an entry when none is free is dropped and
its fragment is flagged DOFL.

4.2 Fragment format
-------------------

A fragment starts with the start control word and ends with the end control
word. Their values are registers (``START_WORD``, ``END_WORD``) and a word is
taken as either only when ``link_ctrl_i`` is set. A control word of any other
value inside a fragment, and a data word that carries the start or end value
without the control flag, are stored as data. Between the start and end words
the fragment holds the stored words listed below. Stored words are kept exactly as they
arrived, and the control words are not stored.

.. list-table:: Stored fragment words
   :header-rows: 1

   * - Position
     - Content
     - Check
   * - 0
     - Header marker
     - equals ``HDR_MARKER``
   * - 1
     - Header size
     - equals ``HDR_SIZE``
   * - 2
     - Format version
     - equals ``FMT_VERSION``
   * - 3
     - Source identifier
     - equals ``SRC_ID[k]``
   * - 4
     - L1ID (32 bits)
     -
   * - 5
     - BCID (bits 11:0)
     -
   * - 6
     - Trigger type (bits 7:0)
     -
   * - 7
     - Detector event type
     -
   * - 8 ..
     - D data words and S status words, data first when the flag is 1
     -
   * - n-3
     - Status count S
     -
   * - n-2
     - Data count D
     -
   * - n-1
     - Data-first flag (bit 0; 1 means data before status)
     -

A fragment is at most 63 words including both control words, so at most 61
words are stored. The stored word count n of a well-formed fragment is
``8 + D + S + 3``. The first status word is the first word of the status
block and the second status word follows it. A fragment with S = 0 has both
status words taken as zero, and one with S = 1 has the second taken as zero.

4.3 Receive checks
------------------

The receiver hunts for the start control word and checks each fragment as
listed below. The flag column gives the bit set in that link's error summary
of the record (section 6.4). A link's counters are described in section 13.

.. list-table:: Receive checks
   :header-rows: 1

   * - Condition
     - Action
     - Flag
     - Counter
   * - Word other than the start word while hunting (data or control)
     - word discarded
     - IDTE on the link's next fragment
     - ``GARBAGE``
   * - Word 0 differs from ``HDR_MARKER``
     - kept
     - IDTE
     - ``IDTE``
   * - Word 1 differs from ``HDR_SIZE``
     - kept
     - IDTE
     - ``IDTE``
   * - Word 2 differs from ``FMT_VERSION``
     - kept
     - IDTE
     - ``IDTE``
   * - Word 3 differs from ``SRC_ID[k]``
     - kept
     - IDTE
     - ``IDTE``
   * - More than 63 words including control words
     - words past 61 stored discarded up to the end word
     - DOFL
     - ``DOFL``
   * - Stored count n differs from ``8 + D + S + 3`` (n of at least 11)
     - kept
     - IDTE
     - ``IDTE``
   * - Start word before the end word
     - fragment ends as truncated, next one starts
     - IDTE
     - ``IDTE``
   * - Word arrives with the FIFO full
     - word dropped
     - DOFL
     - ``DOFL``
   * - Fewer than five stored words
     - fragment dropped, never placed
     -
     - ``SHORT``

The 63-word cap counts the words received, dropped ones included. Header
positions, the count check and the status positions use the words actually
stored. The count check also fails when S or D has any bit above bit 5 set.
Garbage marks the next fragment that starts, even if that fragment is then
dropped as short. A fragment of at least five but fewer than eleven stored
words always fails the count check. Missing header words read as zero. For an oversize fragment,
a truncated one and one that fails the count check, the status words are not
extracted: both are taken as zero, and the status count and data-first flag
of its descriptor are zero. The stored words of every placed fragment,
including a damaged one, appear in its record exactly as received.

4.4 Damage kinds
----------------

Every damage kind of the robustness target maps to one flag, as listed below.
The per-field rows of a corrupted header give the receive check that fires.

.. list-table:: Damage kinds and their flags
   :header-rows: 1

   * - Damage
     - Flag in the error summary
     - Other effect
   * - Header marker corrupted
     - IDTE
     -
   * - Header size corrupted
     - IDTE
     -
   * - Format version corrupted
     - IDTE
     -
   * - Source identifier corrupted
     - IDTE
     -
   * - L1ID corrupted forward, or outside the window
     - EVMM (out-of-sequence rules, section 5.3)
     - placed at the link's next L1ID
   * - L1ID corrupted backward, inside the window
     - none
     - slot rules of section 5.1, counted in ``LATE`` or ``DUP``
   * - BCID corrupted
     - BCMM (section 6.3)
     -
   * - Truncated (end word early)
     - IDTE (count check)
     -
   * - Oversize
     - DOFL
     -
   * - End marker missing
     - IDTE (truncated by the next start word)
     -
   * - Garbage between fragments
     - IDTE on the next fragment
     - ``GARBAGE`` counts the words
   * - Duplicated fragment
     - none, the copy is dropped
     - ``DUP`` counts it
   * - L1ID skipped (fragment lost)
     - TOUT on the event, the link in the missing bitmap
     -
   * - Link silent
     - TOUT on each event, the link in the missing bitmap
     -

5 Event assembly
================

5.1 Slots
---------

The block has ``slots`` event slots. An event's slot is its L1ID modulo the
slot count. A slot is free, open, closed and queued, or closed and released.
A slot opens with the L1ID of the first fragment placed in it and records the
link mask enabled at that moment as its expected mask. A fragment placed at
L1ID X is treated as below.

.. list-table:: Slot rules
   :header-rows: 1

   * - Slot state
     - Outcome
   * - Free, or closed and released with a tag older than X
     - The slot opens with X and the fragment joins it
   * - Open with X and the link not present
     - The fragment joins the slot
   * - Open with X and the link present
     - Duplicate. Dropped, pages freed, counted in ``DUP``
   * - Open, or closed and queued, with a tag older than X
     - The fragment waits (below)
   * - X at or beyond the oldest open L1ID plus the slot count
     - The fragment waits
   * - Closed (queued or released) with X, or any state with a tag newer
       than X
     - Late. Dropped, pages freed, counted in ``LATE``. It never opens a
       slot

A waiting fragment stops only its own link. Fragments of other links keep
being placed, and the link's FIFO and XOFF absorb the wait. The fragment is
placed as soon as its slot is released or the oldest open L1ID moves on.

A released slot whose tag's ECR count (L1ID bits 31:24) is more than 64 ECRs
behind the newest placed L1ID is taken as free when a fragment reaches it. A
released tag that old is never taken as newer than a new L1ID, so a run that
leaves slots untouched for 128 or more ECRs loses no event, provided that
fragments keep being placed. After a pause of 128 to 255 ECRs in which no
fragment is placed at all, the newest placed L1ID cannot tell an old tag from
a new one, and that case needs a flush.

Three further rules keep one stale fragment from stalling the block. A
fragment older than the oldest open L1ID and at least one slot count behind
the newest placed L1ID is late. When no slot is open, the newest placed L1ID
restarts at the next fragment placed, even one far behind it. An L1ID exactly
2^31 from a tag counts as older than the tag.

5.2 L1ID comparison and wrap
----------------------------

L1IDs are compared in serial-number arithmetic on 32 bits: X is newer than Y
when ``(X - Y) mod 2^32`` lies in 1 to 2^31 - 1. The wrap of the extended
L1ID after 256 ECRs is therefore a forward step. The low 24 bits must not wrap
without an ECR, and a run restart that steps the L1ID backwards needs a flush
(section 11). The block gives no guarantee for either.

5.3 Out-of-sequence rules
-------------------------

For each link the block keeps the L1ID at which it last placed, or judged in
sequence, a fragment of that link (L). The reference G is the newest L1ID of
a placed fragment that was judged in sequence. The window holds every L1ID
less than the slot count away from G or from the value G had before its last
ECR step, and the first slot count of L1IDs after the next ECR. A link is
fresh after reset, after it is enabled, and while L lies outside the window.
The rules are listed below.

.. list-table:: Sequence rules
   :header-rows: 1

   * - Incoming L1ID X
     - Placement
   * - L + 1, or the first after an ECR (top byte of L plus one, low 24 bits
       zero), on a link that is not fresh
     - In sequence. Placed at X at once
   * - X in the window on a fresh link
     - In sequence. Placed at X at once
   * - G unset, or X outside the window
     - Candidate for the reference vote (below)
   * - Ahead of L + 1 and in the window
     - Held until the link's next fragment (below)
   * - At or behind L, in the window
     - Slot rules of section 5.1 apply directly

A held fragment is resolved by the link's next fragment. If that carries the
held L1ID plus one, the link skipped events and the held fragment is placed at
its own L1ID without EVMM. If it carries L + 2, the held L1ID was damaged and
the held fragment is placed at L + 1 with EVMM. Any other next L1ID places
the held fragment at its own L1ID with EVMM, and the next fragment is then
judged by these rules. There is no fixed hold time-out. A held fragment is
also released, at its own L1ID without EVMM, when an open slot already holds
that L1ID and reaches three quarters of its timeout (``TIMEOUT`` minus the
slot count when a quarter of ``TIMEOUT`` is less than the slot count), so a
skip is never held past the event's own timeout.

A fragment becomes a candidate if its link is enabled and X is newer than G,
or G is unset. The block keeps four candidate L1IDs and the links holding
each. When those links are more than half of the enabled links, G takes the
L1ID, each of those links sets L to it, their fragments are placed there
without EVMM, and every other candidate is judged again without a vote. A
link whose next fragment carries its candidate plus one, or arrives while G
is unset, waits for the vote. Any other next fragment has the candidate
judged again without a vote first. A candidate lapses after the slot count of
480-cycle units (one slot count of events at 1 MHz), counted from reset, and
is then judged again without a vote.

A fragment judged without a vote is placed at L + 1 with EVMM if it lies
outside the window and L + 1 is inside it, and is otherwise dropped and
counted in ``WINDOW``. If it is ahead of L + 1 in the window it is placed at
its own L1ID with EVMM. While G is unset it is placed at its own L1ID and sets
G. After reset and after a flush the first fragments wait for the vote, so
one damaged first fragment cannot lock the other links out.

5.4 Completion and timeout
--------------------------

A slot closes as complete when its present bitmap covers its expected mask
AND the currently enabled mask. The test is made on every placement and again
by the sweep when the enabled mask changes, so a link masked under traffic
cannot hold events open. A slot opened at cycle t0 that is not complete is
closed with TOUT once ``(now - t0) mod 2^17`` reaches ``TIMEOUT`` (72,000
cycles, 150 us, at reset; at most 130,048). The sweep visits one slot per
cycle and starts each round at the oldest open slot, so overdue slots close
in L1ID order. A slot opened at t0 is closed, and enters the close queue, no
later than ``t0 + TIMEOUT + slots + 16`` cycles, provided that ``TIMEOUT`` is
at least the slot count. The missing bitmap of a
closed slot holds the links of its expected mask that are still enabled and
not present.

Closed slots leave as records in the order they closed. A slot is released
once the record builder has read its descriptors.

5.5 Mask change during a fragment
---------------------------------

A link's enable is sampled with its start word, in the cycle the word is
presented. A fragment already
started when its link is disabled is received whole and placed by the normal
rules. While a link is disabled its words are discarded without being counted,
and after it is enabled again it hunts for a start word.

6 Record format
===============

6.1 Beats
---------

A record is three header beats followed by the fragments of the present links
in link order. Each fragment starts on a new beat, and its stored words are
packed four to a beat with word i of the beat in bits ``32i+31:32i``. The last
beat of a fragment carries TKEEP for its valid words only (``4'hF`` per valid
word, from the low end) and zero in the unused words. Every other beat has
TKEEP all ones. A present fragment with zero stored words (section 10.3)
occupies no beat. TDEST is the node number on every beat, and TLAST marks the
last beat. The record length in beats is
``3 + sum over present links of ceil(n_k / 4)``, at most 259.

The fields of header beat 0 are listed below.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - L1ID
   * - 43:32
     - Event BCID (section 6.3)
   * - 51:44
     - Trigger type (section 6.3)
   * - 65:52
     - Handle
   * - 68:66
     - Generation, zero in a record
   * - 70:69
     - Epoch (section 8)
   * - 71
     - TOUT, the slot closed on its timeout
   * - 79:72
     - Node
   * - 95:80
     - Present bitmap, bit k for link k
   * - 111:96
     - Missing bitmap
   * - 115:112
     - Kind, 1 for a record, 2 for a reassignment notice
   * - 124:116
     - Record length in beats, header included
   * - 127:125
     - Zero

Header beat 1 holds each link's stored word count n in bits ``8k+7:8k``.
Header beat 2 holds each link's error summary in bits ``8k+7:8k``. Fields of
links that are not present, or beyond the configured link count, are zero.

6.2 Error summary
-----------------

The error summary byte of link k is laid out as below. Each bit is the OR of
the block's own finding and the same common bit of the fragment's first status
word, except LRS, which is bit 1 of the second status word.

.. list-table:: Error summary byte
   :header-rows: 1

   * - Bit
     - Name
     - Set by the block when
   * - 0
     - BCMM
     - the link's BCID differs from the event BCID
   * - 1
     - EVMM
     - the fragment was placed at another L1ID than its own (section 5.3)
   * - 2
     - TOUT
     - never by the block (the event's TOUT is in beat 0)
   * - 3
     - IDTE
     - a receive check of section 4.3 failed
   * - 4
     - DOFL
     - the fragment was cut by size, a full FIFO or page exhaustion
   * - 5
     - LRS
     - never by the block
   * - 7:6
     - zero
     -

6.3 Event BCID and trigger type
-------------------------------

The event BCID is the BCID carried by the most present fragments. A tie goes
to the BCID of the lowest-numbered link among the tied values. Every present
link whose BCID differs from the event BCID gets BCMM. The trigger type is
taken from the lowest-numbered present link that carries the event BCID.

6.4 Reassignment notice
-----------------------

A reassignment notice is one beat in the layout of header beat 0, with kind 2,
length 1, the new node, handle and generation, the epoch, the L1ID and every
other field zero. TDEST is the new node, TKEEP all ones and TLAST set. Notices
are merged into the record stream between records, never inside one.

6.5 Monitor stream
------------------

Records that match the monitor selector are copied beat for beat to the
monitor stream, with their TDATA, TKEEP and TLAST and without TDEST.
Reassignment notices are never copied, and copies leave in record order. A
record matches when ``MON_SEL.ENABLE`` is set and either its trigger type AND
``TTYPE_MASK`` equals ``TTYPE_VALUE`` AND ``TTYPE_MASK``, or ``MON_SEL.ERRORS``
is set and the record has TOUT or a nonzero error summary byte. A prescale
counter counts matching records and selects the first of every N
(``MON_PRESCALE.N``, where 0 and 1 select every match). It restarts at reset,
at a flush and at every write to ``MON_PRESCALE``. The decision is made when
header beat 0 is formed, with the selector of that cycle.

The monitor FIFO holds 512 beats, and a selected record is copied only if the
FIFO can take the whole record, counting space promised to copies in
progress. The monitor stream therefore never stalls the record stream. A
selected record that does not fit is counted in ``MON_SKIPS``, and every copy
in ``MON_COPIES``. A match passed over by the prescale counter is counted in
neither. At reset the selector copies nothing.

6.6 Latency
-----------

With the record stream idle, a node eligible and a decision entry free, the
first beat of a record is presented no more than 48 cycles after the cycle in
which the last end word of its event was presented on a link. This holds when
all links deliver together at one word per cycle.

7 Dispatch
==========

Each node has an enable, a weight (1 to 15, zero read as one), a credit limit
(0 to 255, 3 at reset), an outstanding count and an alive flag. A node is
eligible when it is enabled, alive and below its credit limit. Every node is
disabled at reset. The load of a node is its outstanding count times the cost
``floor(4096 / weight)``. Each record goes to an eligible node of lowest
load, ties to the lowest node number, as seen by a selection pipeline of
``ceil(log2(nodes) / 2)`` cycles (four at 256 nodes). After a pick the next
pick waits for that latency, so picks come at most once every five cycles at
full size. The selection never uses a view that misses an earlier pick, and a
node at its credit limit, or disabled, in the cycle of the pick never receives
the record. When no node is eligible, records wait. A reassignment (section
8.3) counts as a pick for the selection latency, and records wait while a
reassignment is pending.

A weight change recomputes the node's load from its outstanding count with
one shared multiplier, so the load never drifts. An idle node takes the new
weight at once. A busy node's load is recomputed within about ten cycles,
plus about four for each other busy node whose weight changed at the same
time. A credit limit lowered below the outstanding count takes no
credit back. The node receives no record until its outstanding count falls
below the new limit. Configuration written during dispatch takes effect for
the picks that follow, within the selection latency.

8 Decision exchange
===================

8.1 Decision word
-----------------

The decision word is used on both decision streams with the layout below.

.. list-table:: Decision word
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - L1ID
   * - 45:32
     - Handle
   * - 53:46
     - Node
   * - 56:54
     - Generation
   * - 60:57
     - Decision bits, bit 57 is accept, the others are passed through
   * - 62:61
     - Epoch
   * - 63
     - Forced, set only by the block on a forced accept

8.2 Handles and forwarding
--------------------------

Each dispatched record takes a handle, the index of a free decision entry.
The entry holds the L1ID, node, generation (zero at dispatch), epoch, a coarse
dispatch time and a reassignment count. The handle, generation and epoch go in
the record header, and the node returns them in its decision word with the
L1ID and its own node number.

A decision is checked as below, in order. The first failing test gives the
discard reason and its counter. A decision that passes every test is
forwarded: its output word carries the entry's L1ID, handle, node, generation
and epoch, the decision bits from the input and forced clear. The entry is
then freed and the node's credit returned. Bit 63 of an input word is
ignored.

.. list-table:: Decision checks
   :header-rows: 1

   * - Test
     - Discard reason
     - Counter
   * - Handle below the number of handles ever issued since the last reset
     - unknown handle
     - ``DEC_UNKNOWN``
   * - Entry valid
     - duplicate
     - ``DEC_DUPLICATE``
   * - L1ID, generation and epoch equal the entry's
     - stale
     - ``DEC_STALE``
   * - Node equals the entry's node
     - wrong node
     - ``DEC_WRONG_NODE``

One decision is accepted per cycle. Decisions leave in the order they were
accepted, with forced accepts merged between them. The decision output has an
eight-entry FIFO, and TREADY on the decision input falls when the FIFO and the
decisions still in the table pipeline would exceed it.

The epoch is the ``EPOCH`` register when the record is dispatched. Each flush
increments it, so a decision from a run that ended in a flush never matches an
entry of the next run.

8.3 Overdue events
------------------

A sweep reads one entry per cycle when the decision path does not need the
table, covering only handles already issued, so one pass over 16,384 entries
takes about 34 us. The sweep and reassignments use only cycles in which no
allocation or decision is presented. An entry is overdue when
``(now - dispatch time) mod 4096`` reaches ``OVERDUE`` (1,464 at reset, about
50 ms), with times in units of 16,384 cycles counted from the datapath
reset.
In reassign mode the entry moves to the eligible node of lowest load other
than its own, its generation is incremented, a reassignment notice goes to the
new node and the credit moves with it. The new node is the eligible node of
lowest load other than the entry's own, ties to the lowest number. A
reassignment restarts the dispatch time and counts against ``MAX_REASSIGN``.
Notices wait in a two-entry buffer. If no other node is eligible, or after
``MAX_REASSIGN`` reassignments (2 at reset), or in force-accept mode, a forced
accept is emitted and the entry is freed. The forced accept carries the
entry's L1ID, handle, node, generation and epoch, decision bits 4'b0001 and
forced set.
Either way the old node's miss count is incremented. A node whose miss count
reaches ``DEAD_MISSES`` (4 at reset) is declared dead and takes no new work
until software revives it through ``NODE_REVIVE``. A ``DEAD_MISSES`` of zero
declares a node dead at its first miss. The miss count saturates at 255. A
forwarded decision from a node clears its miss count without reviving it, and
a revival clears it too.

8.4 Bounds
----------

Decisions outstanding are bounded by the number of entries and by the sum of
the nodes' credit limits. The reset default of three credits allows 768.
Software raises the credits to use the table: 16,384 outstanding at 1 MHz
needs 64 per node.

9 Request stream
================

In RoIB-R each request is one beat with TLAST set and TDEST naming the
readout server. Bits 31:0 hold the L1ID, 39:32 the node, 47:40 the server,
61:48 the handle, 62 LRS and 127:64 the ROB bitmap of the server's span. The
request builder is not part of this release, and the request stream stays
idle in both builds.

10 Flow control and capacities
==============================

10.1 Capacities
---------------

The page store holds 8,192 pages of 64 bytes. An average event of 41 stored
words per link takes about 48 pages, so the store holds about 168 average
events or 127 maximum ones, fewer than the 256 slots. Pages, not slots, are
the usual limit.

10.2 Water marks, XOFF and BUSY
-------------------------------

XOFF on link k is the OR of its own skid margin and the global marks. The
global XOFF rises when the slots in use reach ``SLOT_HI`` or the free pages
fall below ``PAGE_ON``, and falls when the slots in use are below ``SLOT_LO``
and the free pages are at or above ``PAGE_OFF``. BUSY rises when any of the
slot, page or decision-entry marks is crossed (decision entries in use at or
above ``DEC_HI``) or no node is eligible, and falls only when every resource
is back past its low mark and a node is eligible. The default marks put XOFF
and BUSY well before the page reserve, so normal throttling truncates no
undamaged fragment.

10.3 Page reserve
-----------------

When the free pages fall to the reserve (``RESERVE_PAGES``, links times four
at reset), a new page is granted only to a fragment whose L1ID lies within the
oldest ``RESERVE_EVENTS`` open events. A page is granted when the free pages
exceed ``RESERVE_PAGES``, or when ``(L1ID - oldest open L1ID) mod 2^32`` is
below ``RESERVE_EVENTS``, or when no event is open. A fragment refused a page
keeps the pages it has, discards the rest of its words and is placed with
DOFL. Like an oversize fragment it loses its status words (status count,
data-first flag and status bits read as zero). A
fragment that got no page at all is placed with zero stored words and DOFL.
Pages are never overwritten.

11 Reset and flush
==================

The reset pin resets the whole block, registers included, and may cut packets
short on every output. A flush resets the datapath only, so registers and
counters survive it. Writing 1 to ``CTRL.FLUSH`` starts a flush, which runs
as below.

1. XOFF is raised on every link, the decision input holds TREADY low, and no
   new record, notice or decision beat is started.
2. Every packet already started on an output runs to TLAST. Decisions queued
   but not yet presented are discarded. On the monitor stream no new copy is
   presented, a copy whose first beat has been presented runs to TLAST, and
   copies still queued are discarded by the datapath reset.
3. The datapath is reset for four cycles and leaves reset.
4. ``STATUS.FLUSH_DONE`` is set, ``CTRL.FLUSH`` reads zero again and
   ``EPOCH`` is incremented.

A ``CTRL.FLUSH`` write during a flush is ignored, and starting a flush clears
``FLUSH_DONE``. Setting ``FLUSH_DONE`` wins over a write-one-to-clear in the
same cycle, and an ``EPOCH`` write in the cycle the flush ends wins over the
increment. XOFF and the other quiesce conditions hold until the datapath
reset ends.

While the datapath is in reset every link sees XOFF, the decision input holds
TREADY low, the output streams hold TVALID low, BUSY is asserted, and APB
accesses to registers that read datapath state complete with PSLVERR. No port
accepts a transfer while the logic behind it is in reset. The first cycle
after the datapath leaves reset accepts traffic and register accesses.

Datapath state never depends on RAM contents after a reset. Handles are
issued fresh from zero after each reset, and the sweep covers only handles
issued since.

12 Concurrent requests
======================

Where two requests meet on one address or resource, the outcome is as listed
below.

.. list-table:: Concurrent requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - A fragment commit and a timeout close on one slot in the same cycle
     - The close is applied first. The fragment is late and dropped
   * - A commit that completes a slot and a timeout close of that slot
     - Whichever enters the slot pipeline first decides. The slot leaves as
       exactly one record, complete or with TOUT
   * - A decision and the sweep on one entry
     - Applied in pipeline order. If the decision is first it is forwarded and
       the sweep finds the entry free. If the sweep reassigns first, the
       decision is stale
   * - A decision and an allocation of one entry
     - The allocation is first only if the entry was free, so the decision
       is a duplicate or stale
   * - An APB write to a table during lookups
     - Lookups before the write see the old value, lookups after it the new
   * - A weight or credit change during dispatch
     - Takes effect within the selection latency (section 7)
   * - A mask change during a fragment
     - Section 5.5
   * - A link enable change and a completion test on one slot
     - The test uses the mask of the cycle in which the sweep visits the slot
   * - A revival and a miss of one node in one cycle
     - The revival wins
   * - A reassignment and a record pick
     - Never in one cycle. The record waits

13 Registers
============

Registers are 32 bits wide on a 16-bit byte address. Writes honour PSTRB.
Reserved bits read zero and ignore writes. An access to an unmapped address,
or with ``paddr[1:0]`` not zero, completes with PSLVERR, and a write to a
read-only register is ignored. Writes complete in the first access cycle.
Reads hold PREADY low for one cycle (one wait state). A transfer that starts
while the registers are still in reset is held with PREADY low until they
leave it (two cycles after ``rst_ni`` rises) and is then performed. Counters are 32 bits,
wrap, and survive a flush. The register map of the first release is listed
below.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C52_4201
     - block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - per build
     - 4:0 links, 12:8 log2 slots, 20:16 log2 pages, 24 RoIB-R
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - 0 FLUSH (self-clearing), 1 MODE (0 reassign, 1 force-accept)
   * - 0x000C
     - ``STATUS``
     - RO, bit 0 W1C
     - 0
     - 0 FLUSH_DONE, 1 datapath in reset, 2 BUSY (reads 0x4 after reset,
       as BUSY is high while no node is enabled)
   * - 0x0010
     - ``LINK_EN``
     - RW
     - all links
     - bit k enables link k
   * - 0x0014
     - ``EPOCH``
     - RW
     - 0
     - 1:0 epoch
   * - 0x0018
     - ``START_WORD``
     - RW
     - 0xB0F0_0000
     - start control word
   * - 0x001C
     - ``END_WORD``
     - RW
     - 0xE0F0_0000
     - end control word
   * - 0x0020
     - ``HDR_MARKER``
     - RW
     - 0xEE12_34EE
     - header marker
   * - 0x0024
     - ``HDR_SIZE``
     - RW
     - 0x0000_0020
     - header size
   * - 0x0028
     - ``FMT_VERSION``
     - RW
     - 0x0000_0001
     - format version
   * - 0x002C
     - ``SKID_MARGIN``
     - RW
     - 64
     - 9:0 words
   * - 0x0030
     - ``TIMEOUT``
     - RW
     - 72,000
     - 16:0 cycles, larger writes saturate at 130,048
   * - 0x0034
     - ``SLOT_MARKS``
     - RW
     - HI = 7/8, LO = 3/4 of the slots
     - 8:0 SLOT_HI, 24:16 SLOT_LO
   * - 0x0038
     - ``PAGE_MARKS``
     - RW
     - ON = 1/8, OFF = 1/4 of the pages
     - 13:0 PAGE_ON, 29:16 PAGE_OFF
   * - 0x003C
     - ``DEC_MARKS``
     - RW
     - HI = entries - 64 (entries - 1 for 64 entries or fewer), LO = entries
       - 256 (HI - 1 for 256 entries or fewer)
     - 14:0 DEC_HI, 30:16 DEC_LO
   * - 0x0040
     - ``RESERVE``
     - RW
     - PAGES = 4 x links, EVENTS = 8
     - 13:0 RESERVE_PAGES, 24:16 RESERVE_EVENTS
   * - 0x0044
     - ``DEC_CTRL``
     - RW
     - OVERDUE 1,464, MAX_REASSIGN 2, DEAD_MISSES 4
     - 11:0 OVERDUE, 15:12 MAX_REASSIGN (values above 7 act as 7, so the
       three-bit generation never returns to an old value on one node),
       23:16 DEAD_MISSES
   * - 0x0048
     - ``NODE_REVIVE``
     - WO
     -
     - 7:0 node to revive. A write without PSTRB[0], or naming a node
       beyond the node count, is ignored
   * - 0x0050
     - ``SLOTS_USED``
     - RO, datapath
     - 0
     - 8:0 slots open or queued
   * - 0x0054
     - ``FREE_PAGES``
     - RO, datapath
     - pages
     - 13:0
   * - 0x0058
     - ``DEC_USED``
     - RO, datapath
     - 0
     - 14:0 decision entries in use
   * - 0x0060
     - ``MON_SEL``
     - RW
     - 0
     - 7:0 TTYPE_MASK, 15:8 TTYPE_VALUE, 16 ERRORS, 17 ENABLE (section 6.5)
   * - 0x0064
     - ``MON_PRESCALE``
     - RW
     - 0
     - 15:0 N, one copy of every N matching records (0 and 1 copy every
       match). Every write restarts the count
   * - 0x0100 + 4k
     - ``SRC_ID[k]``
     - RW
     - k
     - source identifier of link k
   * - 0x0400 + 4n
     - ``NODE_CFG[n]``
     - RW
     - credit 3, weight 1, disabled
     - 7:0 credit limit, 11:8 weight, 16 enable
   * - 0x0800 + 4n
     - ``NODE_STAT[n]``
     - RO, datapath
     - 0, alive
     - 7:0 outstanding, 15:8 miss count (saturating), 16 alive
   * - 0x1000 + 64k + 4c
     - link counters
     - RO
     - 0
     - c = 0 ``FRAGS``, 1 ``GARBAGE``, 2 ``SHORT``, 3 ``IDTE``, 4 ``DOFL``,
       5 ``DUP``, 6 ``LATE``, 7 ``EVMM``, 8 ``BCMM``, 9 ``MISSING``,
       10 ``WINDOW``, 11 ``FIFO_OVF``
   * - 0x2000 + 4c
     - block counters
     - RO
     - 0
     - c = 0 ``RECORDS``, 1 ``TOUT_RECORDS``, 2 ``NOTICES``, 3 ``DEC_IN``,
       4 ``DEC_FORWARDED``, 5 ``DEC_FORCED``, 6 ``DEC_REASSIGNED``,
       7 ``DEC_UNKNOWN``, 8 ``DEC_STALE``, 9 ``DEC_DUPLICATE``,
       10 ``DEC_WRONG_NODE``, 11 ``MON_COPIES``, 12 ``MON_SKIPS``

A register marked datapath completes with PSLVERR while the datapath is in
reset. A link counter counts fragments (``FRAGS``, ``IDTE``, ``DOFL``,
``DUP``, ``LATE``, ``EVMM``, ``BCMM``, ``MISSING``, ``WINDOW``) or words
(``GARBAGE``, ``FIFO_OVF``). ``FRAGS`` counts fragments placed in a slot, so
duplicates and late fragments are counted only in ``DUP`` and ``LATE``.
``IDTE`` and ``DOFL`` count placed fragments whose error summary carries the
bit, whether the block found the fault or the fragment's first status word
reported it. ``EVMM`` counts in the same way. ``SHORT`` counts dropped short fragments.
``MISSING`` counts records that closed with the link in the missing bitmap.
The error log and the per-node counters are not part of this release.
