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

Up to sixteen chips can share the same links, each building the events whose
L1ID modulo the chip count equals its own index (section 16). A single chip,
with its straps at the default, builds every event.

Field names such as BCMM, EVMM, TOUT, IDTE, DOFL and LRS are those of the
Specification of the LVL1/LVL2 trigger interface, section 3.2.1 (error bits
of the first status word) and section 3.2.2 (status bits of the second
status word). The fragment format is the standard ROD format of section 3,
table 1 of the same document.

2 Configurations
================

All sizes come from one configuration. The shipped builds, RoIB-D and
RoIB-R, have the full size. The reduced builds are the same two designs at
the size that ``make pnr`` lays out, because the full size is far past
40,000 cells. The formal configuration is the size at which the
formal proofs run. The sizes of every configuration are listed in the table
below.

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
     - 16
     - 2
   * - Decision entries
     - 16,384
     - 1,024
     - 4

The reduced builds take the four figures that the requirements set for
layout: 4 links, 64 KB of pages, 64 slots and 1,024 decisions. The link FIFO keeps its
full depth, because it is sized by the link latency and the skid margin,
which do not change with the link count. The node count is cut from 256 to
16, because the dispatcher's per-node state and its selection tree grow with
the node count while the reduced build holds only 1,024 decisions. Sixteen
nodes at 64 credits each let all 1,024 decisions be outstanding, with the
same 64 credits per node that 16,384 decisions need at full size. At the
reset default of three credits, 48 decisions can be outstanding in the
reduced builds.

Fields that carry a node number keep their full width of eight bits in every
configuration (TDEST, the header's node field and the decision word), and
the upper bits are zero for the nodes that exist. ``NODE_CFG``,
``NODE_STAT`` and the per-node counters exist for the configured nodes only
(section 13). A decision word that names a node at or above the node count
never matches a decision entry, so it is discarded by the checks of section
8.2 like any other decision that names the wrong node.

3 Ports
=======

Every output is driven from the rising edge of ``clk_i``. Every input is
sampled on the rising edge. The AXI4-Stream ports follow the AMBA
AXI4-Stream protocol: once TVALID is asserted, TVALID and the payload stay
stable until TREADY is seen, and every packet ends with TLAST. The straps ``chip_count_i`` and ``chip_index_i`` must be
held steady, because they stand for the ``CHIP`` register until its first
legal write (section 16.3). The ports of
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
     - Asynchronous reset, active low (section 11)
   * - ``chip_count_i``
     - in
     - 5
     - Strap, chip count N (1 to 16), 1 on a single chip (section 16.3)
   * - ``chip_index_i``
     - in
     - 4
     - Strap, chip index (0 to N - 1), 0 on a single chip (section 16.3)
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
link has a FIFO of 128 entries of four words (512 words). A fragment takes one
entry per four stored words, rounded up, plus a tail entry. Its first stored
word reserves the first entry and the tail entry, and the fifth, ninth and
every fourth stored word after them reserves one more entry. A fragment
dropped as short releases its reservations when it ends. An entry is freed
when the block reads it out of the FIFO. A word that needs an entry when none
is free is dropped and its fragment is flagged DOFL.

``link_xoff_o[k]`` is asserted while link k's FIFO lacks room for the skid
margin, while a global water mark is crossed (section 10), and on every link
while the datapath is in reset or the chip is held (section 16.3).

The skid margin M is counted in link words (register ``SKID_MARGIN``, 64 at
reset). Values above 245 act as 245, and with M = 0 the link asserts no XOFF
of its own. For M of 1 or more the FIFO lacks room when fewer than
``floor(M / 2) + 3`` entries are free, which is 35 entries at reset and 125 at
M = 245. Free entries are those neither holding stored words nor reserved.
XOFF in cycle t is decided on the free entries of cycle t - 2, which count the
words presented up to cycle t - 4 and the entries read out up to cycle t - 3.
In the formal build, whose FIFO holds four entries, the threshold is one entry
for every M of 1 or more, and the guarantee below does not hold there.

A link source must stop within the skid margin after it sees XOFF. The words
of cycles t - 3 to t - 1 are already presented when XOFF is first seen in
cycle t, so the margin must cover that lag of three words as well as the
source's own reaction. Besides the word of cycle t, the source may present at
most M - 3 words until it sees XOFF deasserted, and the count starts again
when XOFF is next seen asserted. A source that keeps this rule loses no word,
whatever the sizes of its fragments and however long the FIFO is not read.
Beyond the words counted by the last decision that deasserted XOFF it
presents at most M + 2 words, and any n link words (n of 1 or more) take at
most ``floor(n / 2) + 2`` entries beyond those reserved before them.
Fragments of five stored words, each ended by the next start word, come
closest to that bound, and short, truncated and oversize fragments and
garbage take no more. The threshold is exactly the bound for M + 2 words.

The limit of 245 keeps the threshold at 125 entries or fewer. An open
fragment whose source has stopped holds at most three entries reserved, so
the link's own XOFF falls once the FIFO has been read out, and the fragment
can be finished.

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
The count check runs on every fragment, oversize and truncated ones included.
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
   * - L1ID corrupted forward or backward, or outside the window
     - EVMM (out-of-sequence rules, section 5.3)
     - placed at the link's next L1ID
   * - L1ID corrupted to the link's previous L1ID
     - none, taken as a duplicate
     - ``DUP`` counts it, and the event times out without the link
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

4.5 Commit path
---------------

Each link FIFO hands its entries to the page store through an input stage of
two entries per link, held in the page store. The stage's ready to the link
FIFO depends only on the stage's registered occupancy, so the pop of a link
FIFO never waits on the page store's arbitration in the same cycle. The page
writer takes data entries from the heads of the stages, up to four beats per
cycle into the four banks, and one tail entry per cycle. A tail entry becomes
a fragment commit in a commit queue of two entries, which the assembler takes
by valid and ready. A tail is taken while the queue's registered count is
below two, so the assembler's ready moves only the queue. The internal
signals of this path are listed below.

.. list-table:: Commit path signals
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``entry_valid``, ``entry_ready``
     - link FIFO k, input stage k
     - Entry transfer. Ready is the stage's room, from registered state
   * - ``commit_valid``, ``commit_ready``, ``commit``
     - commit queue, assembler
     - Fragment commit at the head of the queue
   * - ``commit_block[k]``
     - assembler, page writer
     - Link k has a commit or a held fragment in the slot pipeline, or a
       commit waiting for its slot or for the vote (section 5.3)
   * - ``hold_due[k]``
     - assembler, page writer
     - A held fragment of link k was offered for sending in the previous
       cycle
   * - ``commit_wait[k]``
     - page writer, assembler
     - Link k has a commit in the commit queue, or a tail at the head of its
       input stage that may be taken in this cycle

The path keeps one invariant, the commit block:

  A commit of link k is offered only while ``commit_block[k]`` is clear, and
  ``commit_block[k]`` stays clear until that commit is accepted.

Two rules keep it. The page writer takes the tail entry of link k in a cycle
only if the tail is at the head of its stage, ``commit_block[k]`` is clear in
that cycle and in the one before, ``hold_due[k]`` is clear and no commit of
link k is in the queue. The round robin runs among the links whose tail may
be taken. The assembler sends a held fragment of link k (section 5.3) only in
a cycle in which ``commit_wait[k]`` is clear. ``commit_wait[k]`` is set in
every cycle in which the tail of link k may be taken and from the take until
its commit is accepted, and ``commit_block[k]`` is raised only when the
assembler accepts a commit or a held fragment of link k. Neither side can
therefore raise the block while a commit of link k is taken, queued or
offered, and a link has at most one commit between the page writer and the
decision on it.

Commits of one link are offered in fragment order, and commits of different
links in the order in which their tails were taken. A held fragment that is
due to be sent is normally sent before the next fragment of its link is
committed, because the page writer leaves that link's tail alone for the
cycle after the link's block clears and while the held fragment is offered.
The next fragment goes first when its tail could already be taken in the
cycle in which the held fragment fell due, and when a held fragment of a
lower-numbered link was offered instead in the cycle after the block cleared.
The held fragment is then decided after that fragment. Neither cycle can be
seen at the ports, so the order of a held fragment and the next fragment of
its link is free, and either order is decided by the rules of section 5.3.

Either reset empties the input stages and the commit queue and clears
``commit_wait``, ``hold_due`` and ``commit_block``, and no entry or commit in
them is kept. The input stage takes one cycle between a link FIFO and the
page store. The commit queue takes none, because a commit taken into an empty
queue is offered in the next cycle. The first status read-back of a
data-first fragment starts one cycle after its end word, so the tail of such
a fragment comes one cycle later. A link whose next tail waits for its block
loses one cycle after the block clears. The bound of section 6.6 holds with
these cycles included.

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

A released slot is taken as free when X lies inside the window of section
5.3 and the slot's tag lies outside it. When G is taken by the vote at the
L1ID V, every slot released at that moment is judged against V until it
opens again. Such a slot is also free when its tag is the slot count or more
away from V in either direction. Otherwise it keeps its tag, so a copy of an
event already emitted near V is late and the event still leaves as one
record. The slot of V itself is therefore free for the voted fragment unless
its tag equals V. A later vote judges every released slot again against its
own L1ID. An old tag never counts as newer than a new L1ID, however long the
slot or the whole block has been idle. A tag can still equal an L1ID exactly
2^32 later, when no event has used its slot for 256 ECRs, and that one event
is then late.

Three further rules keep one stale fragment from stalling the block. A
fragment older than the oldest open L1ID and at least one slot count behind
the newest placed L1ID is late. When no slot is open, the newest placed L1ID
restarts at the next fragment placed, even one far behind it. An L1ID exactly
2^31 from a tag counts as older than the tag.

With several chips (section 16) only the fragments of this chip reach these
rules. The slot is then the quotient of the L1ID by the chip count N, modulo
the slot count, and the reach beyond the oldest open L1ID and the late
distance behind the newest placed L1ID are the slot count times N. The
window of section 5.3 keeps its width. Section 16.6 restates each rule for
N chips.

5.2 L1ID comparison and wrap
----------------------------

L1IDs are compared in serial-number arithmetic on 32 bits: X is newer than Y
when ``(X - Y) mod 2^32`` lies in 1 to 2^31 - 1. The wrap of the extended
L1ID after 256 ECRs is therefore a forward step. The low 24 bits must not wrap
without an ECR, and a run restart that steps the L1ID backwards needs a flush
(section 11). The block gives no guarantee for either. A pause of a multiple
of 256 ECRs can bring the links back at L1IDs just behind their last ones.
These are taken as damage (section 5.3) until the L1IDs pass the old ones.

5.3 Out-of-sequence rules
-------------------------

These rules run over every fragment of every link, also when several chips
share the links and another chip owns the L1ID (section 16.5), and their
window is the slot count for any chip count. For each link the block keeps
the L1ID at which it last placed, or judged in
sequence, a fragment of that link (L). The reference G is the newest L1ID of
a placed fragment that was judged in sequence. The window holds every L1ID
less than the slot count away from G or from the value G had before its last
ECR step, and the first slot count of L1IDs after the next ECR. A link is
fresh from a reset, a flush or its enable until it sets L, and while L lies
outside the window.
The rules are listed below, and the first row that matches applies.

.. list-table:: Sequence rules
   :header-rows: 1

   * - Incoming L1ID X
     - Placement
   * - L + 1, or the first after an ECR (top byte of L plus one, low 24 bits
       zero), on a link that has set L since the last reset, flush or
       enable, also while L lies outside the window
     - In sequence. Placed at X at once
   * - X in the window on a fresh link
     - In sequence. Placed at X at once
   * - G unset, or X outside the window
     - Candidate for the reference vote (below)
   * - Ahead of L + 1 and in the window
     - Held until the link's next fragment (below)
   * - Equal to L, on a link that is not fresh
     - Duplicate. Dropped, pages freed and counted in ``DUP``, whatever the
       state of its slot
   * - Behind L and in the window, with L not marked
     - Damaged. Held until the link's next fragment (below) if L + 1 is in
       the window, otherwise dropped and counted in ``WINDOW``
   * - Behind L and in the window, with L marked
     - Slot rules of section 5.1 apply directly at X

A link never steps backward, so an L1ID behind L is damage. L is marked as
set by damage when a fragment is placed at its own L1ID with EVMM, which
happens to a fragment held ahead and resolved by any other next L1ID and to
a fragment ahead of L + 1 that is judged without a vote. Any other change of L
clears the mark. The mark keeps a forward-damaged L from pushing the link's
undamaged fragments behind it onto L + 1, because those are placed at their
own L1IDs until one of them follows L. Such a placement, a duplicate and a
drop leave L and its mark unchanged.

A damaged fragment that these rules place at the link's next L1ID is placed
at L + 1, or at E, the first L1ID after the next ECR from L (top byte of L
plus one, low 24 bits zero). E is taken when the link's next fragment carries
E + 1, which shows that the link crossed that ECR, and L + 1 otherwise.

A held fragment is resolved by the link's next fragment. If that carries the
held L1ID plus one, the link skipped events and the held fragment is placed at
its own L1ID without EVMM. If it carries L + 2 or E + 1, the held L1ID was
damaged and the held fragment is placed at the link's next L1ID (L + 1 or E)
with EVMM. Any other next L1ID places the held fragment at its own L1ID with
EVMM, and the next fragment is then judged by these rules.

A fragment held ahead of L + 1 is also let go with no next fragment, in two
cases, and never with EVMM:

* An open slot already holds that L1ID and reaches three quarters of its
  timeout (``TIMEOUT`` minus the slot count when a quarter of ``TIMEOUT`` is
  less than the slot count, and at once when ``TIMEOUT`` is at most the slot
  count), so a skip is never held past the event's own timeout. The fragment
  is placed without EVMM.
* The hold time-out. It acts ``TIMEOUT`` cycles after the decision that held
  the fragment when G was not newer than L at that decision and no placement
  has moved G since, and otherwise ``2 x TIMEOUT`` cycles after that
  decision. When another link holds the same L1ID ahead of its own L + 1 as
  the fragment is sent, or no other link is enabled, the fragment is placed
  at its own L1ID by the slot rules of section 5.1, like an event that every
  enabled link lost or that the one enabled link lost. Otherwise the slot
  rules apply at its L1ID except that it never opens a slot: it joins an
  open slot that holds its L1ID (or is a duplicate or late there, or waits,
  as section 5.1 says), and where it would open the slot it is dropped and
  counted in ``WINDOW`` instead, with L and its mark unchanged. In every
  other case L takes the held L1ID, unmarked, as for the three-quarter
  release. With several chips, a chip that does not own the L1ID has no
  slot to look at, and takes the fragment as one that an open slot holds
  when its L1ID is not newer than G (section 16.6).

The hold time-out sends the fragment back into the slot pipeline no earlier
than ``TIMEOUT`` + 2 cycles, or ``2 x TIMEOUT`` + 2 cycles, after the decision
that held it, and exactly then when the pipeline is idle and no other fragment
of its link is in flight. A move of G decided in one of the three cycles
before ``TIMEOUT`` + 2 does not lengthen it. Every other link that holds the same L1ID
ahead of its own L + 1 when that fragment is sent has its fragment placed at
that L1ID too, without EVMM, right after it. When every enabled link holds the
L1ID at that moment, the event closes as complete within ``TIMEOUT`` + slots +
16 cycles of the commit of its first fragment, or ``2 x TIMEOUT`` + slots + 16
when the hold time-out that sends it acts at ``2 x TIMEOUT``. With no further
fragment on any link, a fragment held ahead of L + 1 is therefore sent no
later than ``2 x TIMEOUT`` + 2 cycles after its hold decision, plus one cycle
for each held fragment of another link sent before it (at most links - 1)
and one for each cycle that the slot pipeline gives to a close or a release
of a slot or to a look-up of the slot of L + 1 for a fragment held behind L
(below). Held fragments that fall due together are sent one per cycle,
lowest link first. The age of a hold is compared in every cycle with the
``TIMEOUT`` in effect, so a write of ``TIMEOUT`` also moves the time-outs of
holds already running, and the second ``TIMEOUT`` of a hold that waits
``2 x TIMEOUT`` counts from the end of the first.

A G newer than L, or a move of G, shows that other links have sent events
past the link's L, so the held L1ID is then more likely damaged, and the hold
waits twice as long for the next fragment or an open slot. When the held
L1ID is undamaged, the other links' fragments of it open its slot, and the
three-quarter release or the hold time-out, whichever comes first, places it
there without EVMM. A forward-damaged L1ID that no other link holds and no
open slot holds is dropped by the hold time-out, so it never opens the slot
of an event still to come, whose real fragments would then all be late, and
the link's next fragments are judged against its L as before.

A fragment held behind L is resolved by the link's next fragment as well.
If that is newer than L + 1, the held fragment is placed at the link's next
L1ID (L + 1 or E) with EVMM before the next fragment is judged. Any other
next L1ID shows that the link
replayed or restarted behind L, and the held fragment is then dropped and
counted in ``WINDOW`` with L left unchanged. The held fragment is also placed
at L + 1 with EVMM when an open slot holding L + 1 reaches three quarters of
its timeout. With ``TIMEOUT`` at most the slot count that is at once, also
for a slot that was already open when the fragment was held. The assembler
then looks the slot of L + 1 up in the slot pipeline after the hold
decision, in the first cycle that no close or release of a slot takes and
ahead of every fragment, lowest link first. If neither has happened once ``TIMEOUT`` cycles have passed
since it was held, it is dropped and counted in ``WINDOW``. It never opens
the slot of L + 1, because the real event would then be late on every other
link.

A fragment becomes a candidate if its link is enabled, X is outside the
window, in either direction, or G is unset, and the link holds no other
fragment (a held fragment is resolved first, as above). A link holds at most
one candidate, and a link that holds none always has room for one, so up to
one candidate per link (sixteen at full size) is held at once. The vote of X
counts the enabled links that hold a candidate less than the slot count away
from X in serial arithmetic. It is counted when a candidate of X is entered,
with the entering link included, and X wins when the count is more than half
of the enabled links. The vote is decided at the decision of the fragment
that completes it, in fragment order like every other rule of this section,
so it adds no latency. Links that resume at neighbouring events, each with a
different first L1ID, therefore vote for one another, while a damaged L1ID
far from them gathers no votes. Only the L1ID of the decision is tested in a
cycle and a win ends every vote, so two L1IDs never win at once.

When X wins, G takes X. Every link that holds a candidate less than the slot
count from X sets L to that candidate, enabled or not, and the fragment is
placed at its own L1ID without EVMM. Every other candidate is judged again
without a vote. The vote also clears the value G had before its last ECR
step, and the released slots are from then on judged against X as section
5.1 states.

A link whose next fragment carries its candidate plus one or the first L1ID
after an ECR from its candidate (top byte plus one, low 24 bits zero), or
arrives while G is unset, waits for the vote. At that decision the link's own
candidate C is counted again as if it were entered, with the link counted
once, and C wins if the count is more than half of the enabled links. The
waiting fragment then follows C, which is placed as above. A next fragment
equal to the candidate is a duplicate. It is dropped and counted in ``DUP``,
and the candidate stays. Any other next fragment has the candidate judged
again without a vote first, except on a link that is not fresh when the next
fragment is not newer than L + 1. The candidate is then stale, and it is
dropped and counted in ``WINDOW`` so that it cannot take L + 1 from the
fragment behind it.

A candidate lapses once ``TIMEOUT`` cycles (section 5.4) have passed since
the decision that entered it, and is then judged again without a vote. The
reset ``TIMEOUT`` of 150 us is above the 100 us skew of the reference
documents, so the first fragments of one event all arrive before the first
of them lapses. Because a candidate can lie behind G, links that return
after a pause of 128 or more ECRs, whose L1IDs then compare older than G,
take the reference again by the vote.

A change of the enabled links does not count a vote by itself. After each
change of the assembler's copy of ``LINK_EN`` (section 5.5), every fragment
that waits for the vote is decided again, so a vote that the change gives a
majority is won at the first of these decisions on a link that holds one of
its candidates. A vote with no fragment waiting behind its candidates is won
only when a further candidate is entered, and otherwise lapses. A link
disabled while it holds a candidate keeps it, but is not counted while it is
disabled. A fragment
that would be a candidate on a disabled link is judged without a vote, and
while G is unset it is dropped and counted in ``WINDOW``. A reset or a flush
discards every candidate with its fragment, and the first fragments after it
vote afresh.

A fragment judged without a vote is first tested by the first two rows of the
table, so on a fresh link inside the window it is placed at X in sequence
without EVMM, and the stale L of a fresh link takes no part beyond the first
row. Outside the window it is placed at the link's next L1ID with EVMM if that L1ID is
inside the window and the link is not fresh, and is otherwise dropped and
counted in ``WINDOW``. Inside the window on a link that is not fresh, such a
fragment is placed at its own L1ID with EVMM if it is ahead of L + 1, and at
the link's next L1ID with EVMM at once if it is behind an L that is not
marked. While G is unset it is placed at its own L1ID and sets G. The link's
next L1ID is E only for a candidate judged again because its link's next
fragment carries E + 1, and L + 1 for every other fragment judged without a
vote.
A candidate that lapsed, or that was left when another candidate took G, is
never placed at the link's next L1ID. Where these rules would place it there,
it is dropped and counted in ``WINDOW``, because nothing shows that its link
lost that L1ID and it would otherwise open that slot alone.

After reset and after a flush the first fragments wait for the vote, so one
damaged first fragment cannot lock the other links out as long as more than
half of the enabled links deliver their first fragments within ``TIMEOUT``.
If fewer do, no vote is won, the first fragments wait until the first
candidate lapses, and that candidate sets G whatever its L1ID.

5.4 Completion and timeout
--------------------------

A slot closes as complete when its present bitmap covers its expected mask
AND the currently enabled mask. The test is made on every placement and again
by the sweep when the enabled mask changes, so a link masked under traffic
cannot hold events open. The enabled mask of this section and of sections 5.1
and 5.3 is the assembler's copy of ``LINK_EN`` (section 5.5).

A slot opened at cycle t0 that is not complete is overdue once
``(now - t0) mod 2^17`` reaches ``TIMEOUT`` (72,000 cycles, 150 us, at reset;
at most 130,048). The sweep runs in rounds of the slot count of cycles and
visits one slot per cycle. Each round starts at the oldest open slot, so it
visits the open slots in L1ID order. ``TIMEOUT`` and the cycle count are
taken in the first cycle of each round, which is the round's reference time.
A round closes with TOUT exactly the slots that were open and overdue at its
reference time and are still open and not complete when it visits them.
Slots that are overdue at the same reference time therefore close in L1ID
order, whether they fell due through the running count or through a write of
``TIMEOUT``, and a slot that falls due during a round is closed by the next
round. A write of ``TIMEOUT`` applies from the next round.

A slot opened at t0 is closed, and enters the close queue, no later than
``t0 + TIMEOUT + 2 x slots + 5`` cycles, provided that ``TIMEOUT`` is at
least the slot count and has not been written since t0. The first reference
time at which the slot is overdue lies at most ``slots - 1`` cycles after it
falls due, and that round may visit it last. The missing bitmap of a closed slot holds the links of its expected mask that
are still enabled and not present. With several chips the sweep, its order
and the bound are the same, taken over the slots of this chip (section 16.6).

Closed slots leave as records in the order they closed. A slot is released
once the record builder has read its descriptors.

5.5 Mask change during a fragment
---------------------------------

A link's enable is sampled with its start word, in the cycle the word is
presented. A fragment already
started when its link is disabled is received whole and placed by the normal
rules. While a link is disabled its words are discarded without being counted,
and after it is enabled again it hunts for a start word.

The assembler keeps its own copy of ``LINK_EN``, which follows the register
one cycle after the link receivers do. The expected mask of a slot, the
completion test, the enabled links of the vote and the freshness of a link
enabled again all use this copy. A slot opened in that one cycle after a
write therefore records the mask before the write, and the sweep completes
it as section 5.4 states.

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
     - the fragment was placed at another L1ID than its own, or at its own
       where its link's next fragment or a judgement without a vote shows
       it out of sequence (section 5.3); never for a fragment let go by the
       three-quarter release or the hold time-out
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
taken from the lowest-numbered present link that carries the event BCID. A
fragment placed with zero stored words (section 10.3) takes part with the
BCID it was received with.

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
in ``MON_COPIES`` when it is selected, also when a flush then discards it. A
match passed over by the prescale counter is counted in neither. At reset the
selector copies nothing.

6.6 Latency
-----------

With the record stream idle, a node eligible and a decision entry free, the
first beat of a record is presented no more than 48 cycles after the cycle in
which the last end word of its event was presented on a link. This holds when
all links deliver together at one word per cycle, and whatever reassignments
are pending or made, because a record never waits for a reassignment and the
grant falls back to the second node of the choice (section 7.3).

It also needs the offered choice to hold two eligible nodes, with neither
declared dead nor changed by a ``NODE_CFG`` write since the scan read it.
Otherwise both nodes can have lost their eligibility, and the grant then
waits for a pass that read every node after the last such change, up to
2G + R cycles after it (37 at full size, 7 at 16 nodes, section 7.2).

7 Dispatch
==========

7.1 Nodes and load
------------------

Each node has an enable, a weight (1 to 15, zero read as one), a credit limit
(0 to 255, 3 at reset), an outstanding count and an alive flag. A node is
eligible when it is enabled, alive and below its credit limit. Every node is
disabled at reset. The load of a node is its outstanding count times the cost
``floor(4096 / weight)``. Each record goes to the eligible node of lowest
load, ties to the lowest node number, as seen by the scan of section 7.2.
When no node is eligible, records wait.

7.2 Scan
--------

A scan reads the nodes in groups of L consecutive nodes, one group per
cycle, and keeps the lowest and second lowest eligible node of each pass. A
pass reads groups 0 to G - 1 in G consecutive cycles, group g holding nodes
g x L to g x L + L - 1, and the next pass follows at once. In the cycle in
which a group is read, each of its nodes is taken with its enable, alive
flag, credit limit, outstanding count and weight as they stand in that cycle.
A pick or a reassignment in a cycle counts in the outstanding count from the
next cycle, as does a credit return. The lowest and second lowest nodes of a
pass (its choice) are offered from the R-th cycle after the cycle in which
its last group was read, until the choice of the next pass replaces them.
The figures of each configuration are listed below.

.. list-table:: Scan figures
   :header-rows: 1

   * - Nodes
     - L (nodes per group)
     - G (groups per pass)
     - R (cycles to the choice)
     - Picks at most once every
   * - 256 (full size)
     - 16
     - 16
     - 5
     - 22 cycles
   * - 16
     - 16
     - 1
     - 5
     - 7 cycles
   * - 5
     - 8
     - 1
     - 5
     - 7 cycles
   * - 2
     - 2
     - 1
     - 4
     - 6 cycles

In general L is the smaller of 16 and the node count rounded up to a power
of two, G is ``ceil(nodes / L)`` and R is ``ceil(log2(L) / 2) + 3``. Group
slots beyond the last node are never chosen.

A record pick in cycle t discards every pass with a group read in cycle
t + 1 or earlier and withdraws the offered choice from records. The next pass
reads group 0 in cycle t + 2, so its choice counts the pick. No choice is
offered to records from cycle t + 1 until that pass completes, G + R + 1
cycles after the pick. The withdrawn choice stays in place as the
reassignment candidates of section 7.4 until then. A reassignment, a credit
return, a death, a revival and a configuration change discard nothing. After
a reset of the datapath the scan starts as after a pick in the last cycle of
the reset, so group 0 is first read in the second cycle out of reset.

A pass that finds no eligible node offers an empty choice, with no lowest
and no second node. No record is granted from it, and its candidates are
fresh under the rule of section 7.4, so a retry in reassign mode forces its
entry.

The state behind a choice offered to records was therefore read between R
and R + 2G - 2 cycles before it is used (5 to 35 cycles at full size, exactly
5 at 16 nodes). The candidates kept after a pick can be older, up to
3G + 2R - 2 cycles (56 at full size, 11 at 16 nodes). A node whose load fell,
or which became eligible, in that time is seen by a later pass.

Sixteen nodes a cycle need one compare tree over 16 group slots and a
multiplier per slot. The loads are formed from the counts and weights as
they are read, so no load is stored per node. A tournament tree updated
along the path of each changed node would hold a best and second node for
each of its 255 inner points (about 14,800 flops) and would still need a
pass of its own after a weight change. Thirty-two nodes a cycle would halve
the pass but double the compare tree and the multipliers. At full size a
choice is needed once per record, at least three beats and about 170 on
average at one million events per second, against one pick in 22 cycles.
Synthesized alone at full size, the unit takes 32,155 cells, and its worst
path keeps +133.2 ps at 2,083 ps (``make synth-unit UNIT=lrb_dispatch``).

7.3 Grant
---------

In every cycle in which a choice is offered to records and no reassignment
charges a node, the choice's lowest node is offered for a record (a grant) if
it is eligible in that cycle, and otherwise its second node if that one is
eligible. A record that is ready takes the grant in the same cycle, and its
node is charged. A node that is disabled, dead or at its credit limit in the
cycle of the grant never receives the record, whatever the age of the loads
behind the choice. If neither node is eligible, no record is granted until a
later pass offers another choice. A pending reassignment never holds up a
grant. A reassignment charged in a cycle takes that cycle, and the record is
granted in the next one.

A record that waits for a node is granted in the first cycle that meets the
conditions above. A record pick withdraws the choice, and a reassignment
makes the candidates stale until a pass that counts it completes (section
7.4), so at most one reassignment is charged after a choice was read and
before that choice is replaced. While no configuration changes, no node dies
and the choice holds two eligible nodes, one of them is therefore still
eligible at the grant. Records that wait back to back are then picked
G + R + 1 cycles apart, or G + R + 2 when a reassignment is charged in the
cycle in which the choice is first offered (22 or 23 cycles at full size, 7
or 8 at 16 nodes). The record stream waits on dispatch at most G + R + 2
cycles after the previous pick for each record, with reassignments pending
or made.

A record's node is fixed and charged at its pick, and its handle and
dispatch time (section 8.2) are taken when its decision entry is allocated
after the pick. Nodes are picked for at most three records ahead of the
record stream, so a record is picked after the first beat of the third
record before it was accepted. While the record stream is held, a pick can
precede the record's first beat by any number of cycles. A node that is
declared dead, disabled or given a lower credit limit after the pick still
receives the record. The record is then outstanding on that node like any
other, and the sweep reassigns or forces it when it is overdue (section 8.3).

7.4 Reassignment candidates
---------------------------

The reassignment of section 8.3 takes the lowest and second lowest node of
the last completed pass as its candidates, so that the entry's own node can
be excluded. A record pick withdraws that choice from records but leaves it
as the candidates until the next pass completes (section 7.2), so the
candidates do not count the picks made since. The candidates are fresh in a
cycle in which that pass read group 0 in a later cycle than the last
reassignment and the last credit returned with a miss by a node that is
alive after that miss, and each of its nodes is eligible in that cycle. An
empty choice (section 7.2) is fresh under the same rule.

A reassignment and a credit returned with a miss discard nothing, and records
are still granted from the offered choice, but the candidates wait for a pass
that counts them. That pass completes at least G + R cycles after the
reassignment (21 at full size, 6 at 16 nodes), and at most 2G + R - 1 cycles
after the last reassignment or miss (36 at full size), or 3G + 2R - 1 (57)
when a record pick restarts the scan in that time. A miss that declares its
node dead, or that falls on a dead node, does not make the candidates wait,
because a dead node is never a fresh candidate. The new node of a reassignment is held to the same rule as
a record: it is eligible in the cycle in which it is charged.

7.5 Configuration changes
-------------------------

A weight, enable or credit limit change takes effect for a node at its next
read by the scan, and an enable or credit limit change also at the grant
check of section 7.3. No load is stored, so a weight change needs no
recompute and never leaves a load behind. A credit limit lowered below the
outstanding count takes no credit back. The node receives no record until
its outstanding count falls below the new limit.

The cycles in which these changes reach the scan and the grant check are
listed below. The access cycle is the first access cycle of the APB write,
in which it completes (section 13), and the check cycle is that of the retry
whose miss declares the node dead (section 8.3).

.. list-table:: Node state changes
   :header-rows: 1

   * - Change
     - Seen from
   * - ``NODE_CFG`` write
     - The cycle after the access cycle
   * - ``NODE_REVIVE`` write (alive flag set, miss count cleared)
     - The second cycle after the access cycle
   * - Death by a miss
     - The second cycle after the check cycle, the miss falling in the
       cycle between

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

One decision is accepted per cycle, except in the cycles that section 8.3
gives to allocations, the sweep and retries, which section 8.5 bounds.
Decisions leave in the order they were accepted, with forced accepts merged
between them. The decision output has an eight-entry FIFO. Outside a flush
the table pipeline takes a decision or a retry only while the FIFO and the
decisions and retries still in the table pipeline hold fewer than six beats.
The last two entries are kept for the decisions that a flush finds in the
input stage.

Decisions enter through a two-entry input stage, which adds one cycle ahead
of the table pipeline. TREADY on the decision input is a register of that
stage, gated only by the flush, so it depends on no input of the current
cycle. It is high while the second entry is free and no flush is under way.
When the table pipeline takes no decision, the waiting decision stays in the
first entry, the next one fills the second entry, and TREADY falls in the
cycle after that. It rises again in the cycle after the table pipeline takes
a decision from the stage. Decisions in the stage are checked in the order
they were accepted on the port.

When a flush begins, TREADY falls at once, and the decisions already held in
the stage (at most two) are still taken by the table pipeline, one per cycle
after any allocation. Each is checked, counted in ``DEC_IN`` and in the
counter of its result, and logged, exactly as outside a flush. A forwarded one
frees its entry and returns its credit, and its output beat is discarded with
the other decisions not yet presented (section 11). The flush waits until the
stage is empty.

The epoch is the ``EPOCH`` register when the record is dispatched. Each flush
increments it, so a decision from a run that ended in a flush never matches an
entry of the next run.

8.3 Overdue events
------------------

The table is held in two banks by handle parity. The sweep reads the even and
the odd entry of one handle pair in a single table cycle and visits the pairs
in handle order, covering only handles already issued when the read enters
the table pipeline. After the last issued pair it starts again at pair 0. An
entry is overdue when ``(now - dispatch time) mod 4096`` reaches ``OVERDUE``
(1,464 at reset, about 50 ms), with times in units of 16,384 cycles counted
from the datapath reset.

The sweep never waits for an action. When it reads a valid entry that is not
queued and is either overdue or already marked due, it writes the entry back
marked due. If the overdue queue has room, the entry is also marked queued
and its handle enters the queue. Both entries of a pair can be marked and
queued by one read, the even one first. With room for one, only the even one
is queued and the odd one is left due. An entry marked due stays due until it
is reassigned or freed, so the wrap of the age modulo 4096 never hides it. A
due entry that finds the queue full is queued by a later read of the sweep.
An allocation, a forwarded decision, a reassignment and a forced accept clear
both marks.

The overdue queue holds 32 entries, each with the handle, node and
reassignment count of its entry. A forwarded decision on a queued entry
frees the entry as usual, and its queue entry is dropped without a table
cycle when it reaches the head. A decision that is discarded (section 8.2)
leaves the entry and its queue entry as they were. The head of the queue is
acted on by a retry, which reads the entry again in a table cycle of its own.
One retry is in flight at a time, so a retry enters at most once every three
cycles, and in force mode with no decision waiting it enters every three
cycles. The entry is acted on as it stands in
the retry's check cycle, with the mode, ``MAX_REASSIGN`` and candidates of
that cycle, even if ``OVERDUE`` or the mode changed after it was queued.

The table pipeline takes one operation per cycle. An allocation always goes
first. The sweep keeps a lag count, which rises by two in each cycle in which
the sweep was ready but a retry or a decision entered, and falls by one, not
below zero, in each cycle in which the sweep entered. While the lag is below
512, a retry or a decision goes ahead of the sweep, and while it is 512 or
more the sweep goes first. When a retry and a decision both wait, they take
the cycle in turn. In every cycle that the sweep or a retry takes ahead of a
decision, the table pipeline takes no decision from the input stage (section
8.2). The sweep is ready when a handle has been issued and no flush is under
way. A retry is ready when the head of the queue holds a live entry, no retry
is in flight, no flush is under way and the output FIFO has room. In reassign
mode it also needs the dispatcher's candidates fresh (section 7.4). A retry in
the table pipeline counts against the room of the output FIFO as a decision
does, both for the retry's own room test and for taking a decision from the
input stage.

In the retry's check cycle the new node is chosen, the eligible node of
lowest load other than the entry's own, ties to the lowest number, and that
node is charged its credit in the same cycle. A node disabled, dead or at its
credit limit in that cycle is never chosen. Records do not wait for the
retry, and a record pick never falls in the cycle of a charge (section 7.3).
The candidates come from the scan of section 7.2, so a node that became
eligible, or a load that changed by a forwarded decision or a record pick,
after the scan read it for the candidates is not yet seen, and the entry can
then be forced although that node is eligible. A retry that enters before
the candidates have counted the previous retry's miss finds them stale in
its check cycle. The old node's credit is returned, with a miss, one cycle
later, so for one cycle the event holds a credit on both nodes. The entry's
generation is incremented, its dispatch time restarts, its marks are cleared,
the reassignment counts against ``MAX_REASSIGN`` and a reassignment notice for
the new node enters a two-entry buffer in the cycle after the charge. If the
candidates are not fresh in the check cycle, or a move is chosen while the
notice buffer is full, nothing is changed and the same entry is retried.

If no other node is eligible at the retry, or after ``MAX_REASSIGN``
reassignments (2 at reset), or in force-accept mode, a forced accept is
emitted and the entry is freed. The forced accept carries the entry's L1ID,
handle, node, generation and epoch, decision bits 4'b0001 and forced set.
Either way the old node's miss count is incremented. A node whose miss count
reaches ``DEAD_MISSES`` (4 at reset) is declared dead and takes no new work
until software revives it through ``NODE_REVIVE``. A ``DEAD_MISSES`` of zero
declares a node dead at its first miss. The miss count saturates at 255. A
forwarded decision from a node clears its miss count without reviving it, and
a revival clears it too.

The new node and the test for another eligible node use the dispatcher's
state in the retry's check cycle. That state counts records already picked
but not yet presented and notices not yet presented. A notice waits in its
buffer while the record stream is held. A retry whose entry is to be moved
then finds no room and is retried, and the entries behind it in the queue
wait. The sweep goes on meanwhile. A forced accept needs no room for a
notice, so an entry at the head that is forced leaves while the record stream
is held. It leaves on the decision stream, which a held record stream does
not stop. It is therefore not ordered against the notices and records around
it, and it can declare a node dead before a record picked for that node is
presented (section 7).

The pass times that follow from these rules are listed below. A pass is
timed from one read of pair 0 by the sweep to the next.

.. list-table:: Sweep pass time
   :header-rows: 1

   * - Load on the table
     - Pass over N issued handles
   * - Decisions and records at one million per second each, nothing
       overdue
     - N / 2 (rounded up) plus one cycle per decision and per allocation,
       8,226 cycles or 17.1 us at N = 16,384 (``decide_sweep_pass`` in
       ``make test``)
   * - Any mix of decisions (input valid in every cycle), retries, held
       notices and held outputs
     - At most 3N / 4 + 257 cycles plus one cycle per allocation. At
       N = 16,384 with allocations at most once every G + R + 1 = 22
       cycles (section 7.3) this is 13,143 cycles or 27.4 us
   * - Every entry overdue and every node dead, force-accept mode, the
       decision output taking every beat, no decision and no allocation
     - 3N / 4 cycles, as a retry enters every three cycles and each retry
       gives the sweep two reads. 12,288 cycles or 25.6 us at N = 16,384

The requirement is a pass of at most 16,320 cycles (34 us). The same bound
holds between any two reads of one entry, and it is shorter than one time
unit, so the sweep reads every entry at every age. An entry at ``OVERDUE``
4,095 is therefore marked due in the first pass after its age reaches 4,095.

8.4 Bounds
----------

Decisions outstanding are bounded by the number of entries and by the sum of
the nodes' credit limits. The reset default of three credits allows 768 at
full size.
Software raises the credits to use the table: 16,384 outstanding at 1 MHz
needs 64 per node.

An overdue entry is marked due at most one pass (P cycles, the pass bound of
the configuration from the table above) after its age reaches ``OVERDUE``.
With the decision output taking beats and the candidates fresh, a retry enters
within 16 cycles of the previous one, so the 32 entries of a full queue leave
it within 512 cycles. A due entry that finds the queue full therefore waits
one more pass for each 32 entries that leave the queue ahead of it. An overdue
entry is acted on within ``(1 + floor(A / 32)) x P + 512`` cycles after its
age reaches ``OVERDUE``, where A is the number of other entries that left the
queue in that time, reassigned, forced or dropped. At full size P is 16,320
cycles, the requirement, which the pass bound of 13,143 cycles meets. Every
cycle in which the retries wait for room in the output FIFO or the notice
buffer, for fresh candidates (section 7.4), or for a flush, adds one cycle to
the bound. An overdue entry is acted on once. It can meet a decision at any
point, and section 12 gives the outcome.

8.5 Decision input acceptance
-----------------------------

The table pipeline takes no decision from the input stage in a cycle that
goes to an allocation, to a sweep read while the sweep lag is 512 or more, or
to a retry, nor while the output FIFO has no room (section 8.2). Between two
decisions taken, the rules of section 8.3 give the sweep at most four such
reads and retries at most one. The output FIFO lacks room only after the
decision output has held a beat, and while the output takes a beat in every
cycle that it presents one, the FIFO lacks room for at most one cycle. At
full size, while the table has a free entry, allocations come at least 22
cycles apart (G + R + 1), one cycle after their picks (section 7.3).

Outside a flush, TREADY of the decision input therefore obeys the bounds
listed below. In them, a is the number of allocations and h the number of
cycles in which the decision output presented a beat that was not taken,
both counted over the cycles of the bound and the cycle before them. V is a
number of consecutive cycles in which TVALID of the decision input is high.

.. list-table:: Decision input acceptance
   :header-rows: 1

   * - Quantity
     - Bound
   * - Cycles in a row with TREADY low
     - At most 7 + a + h
   * - The same, with the decision output taking every beat in the cycle it
       is presented
     - At most 6 + a, so at most 7 with allocations 22 cycles apart
   * - Decisions accepted in V cycles, with the decision output taking
       every beat and no retry entering the table pipeline
     - At least (V - a - 10) / 3. With allocations 22 cycles apart this is
       about 32 % of V in a long run
   * - Decisions accepted in V cycles, with the decision output taking
       every beat
     - At least (V - a - 19) / 6. With allocations 22 cycles apart this is
       about 16 % of V in a long run

During a flush TREADY stays low until the datapath reset ends (section 11).

9 Request stream
================

In RoIB-R the request builder reads every record as it leaves on the record
stream and turns the RoI words of its fragments into data requests, one
request for each readout server that holds data of the event. Each RoI word
is mapped through the RoI map to a range of ROB numbers, the ranges of one
event are merged so that every ROB is requested once, and the ROBs are then
grouped by the server table into one request per server. The request goes to
the server on the request stream and carries the node that received the
record, so the server can send the data straight to that node. In RoIB-D the
request stream never asserts TVALID and the register window of section 13.1
answers every access with PSLVERR.

9.1 RoI words
-------------

The RoI words of a record are the data words of its present fragments.
Reassignment notices carry none. With the stored word count n of a fragment,
its status count S and its data-first flag F as they are placed in the slot
(section 4.3), the data word count is ``D' = n - 11 - S``. When D' is at
least one, the RoI words are the stored words at positions ``lo`` to
``lo + D' - 1``, where ``lo`` is 8 when F is 1 and ``8 + S`` when F is 0.
When D' is zero or negative the fragment has no RoI word. For a well-formed
fragment D' equals the data count D of its trailer. An oversize, truncated or
count-failing fragment has S and F of zero, so its RoI words are its stored
words from position 8 to position n - 4.

The RoI words of a record are numbered in record order: by link, lowest
first, and within a fragment by stored position. Only the first
``ROI_LIMIT`` RoI words of a record are mapped. When a record has more, the
rest are ignored and every request of the event carries LRS.

9.2 Map index
-------------

Each link has a field selector ``LINK_SEL[k]`` that forms a 12-bit map index
from an RoI word w of link k. The fields of the selector are BASE, POS_LSB,
POS_W, TYPE_LSB and TYPE_W (section 13.1). A width above 12 acts as 12. The
index is computed as follows.

1. ``p = (w >> POS_LSB) mod 2^POS_W`` (the position bits)
2. ``t = (w >> TYPE_LSB) mod 2^TYPE_W`` (the type bits)
3. ``index = ((t * 2^POS_W + p) mod 4096) XOR BASE``

A shift is a logical shift of the 32-bit word, so bits above bit 31 read as
zero. At reset every selector gives ``index = w[27:16]``, which holds the
crate, module, FPGA and local coordinate of an electron/photon or tau/hadron
RoI word as laid out in the Specification of the LVL1/LVL2 trigger
interface, section 6.2.1. Links that carry different RoI formats are kept
apart in the map by different BASE values or type fields.

9.3 RoI map and ROB ranges
--------------------------

The RoI map has 4,096 entries, each holding a first ROB F (11 bits) and a
ROB count C (7 bits). The ROB space R is the ``ROB_SPACE`` register, where 0
and values above 2,048 act as 2,048. With ``c = min(C, 64)``, an entry
requests the ROBs below.

* No ROB when c is zero or F is at least R.
* Otherwise the ROBs ``(F + i) mod R`` for i from 0 to c - 1. The range
  wraps past the last ROB of the space to ROB 0, as in the scaling tests of
  The Second Level Trigger of the ATLAS experiment at CERN's LHC, section
  III.B. When c is at least R, every ROB below R is requested.

The ROBs of all mapped RoI words of one record are merged, so a ROB requested
by several RoI words is requested once. ROB numbers at or above R are never
requested.

9.4 Server table, spans and pieces
----------------------------------

The server table has 2,048 entries, one per ROB number, each holding the
8-bit number of the readout server that holds that ROB. A span is a maximal
run of consecutive ROB numbers whose entries hold the same server, and ROB 0
always starts a span. A span is cut into pieces of 64 ROBs counted from its
first ROB, and its last piece holds the rest. A piece therefore holds at most
64 ROBs, all of one server.

One request is sent for every piece that contains at least one ROB requested
by the event. Bit i of its ROB bitmap is set when ROB ``P + i`` is requested,
where P is the first ROB of the piece. Bits for ROB numbers outside the piece
are zero. An event that requests no ROB sends no request, even when it has
LRS.

The table is well formed when every span that contains a ROB below R holds
at most 64 ROBs and no two such spans have the same server. Each server then
receives at most one request per event, and P is the first ROB of its own
span, which the server knows. A table that is not well formed still requests
every ROB exactly once from the server of its table entry, but a server can
then receive several requests for one event, and the beat does not tell which
piece each one covers. ``REQ_STATUS.SPAN_ERR`` is set when the builder forms
a request for a piece that does not start a span, or a second request of one
event to one server. A request is formed a few cycles before it reaches the
head of the request queue, so the bit can be set before the request is
presented, and it stays set if a flush then discards the request.

9.5 Request beat
----------------

Each request is one beat with TLAST set, and ``req_tdest_o`` holds the
server. The fields of the beat are listed below. The epoch of the record does
not fit in the beat and is not sent.

.. list-table:: Request beat
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - L1ID of the record
   * - 39:32
     - Node of the record (its TDEST)
   * - 47:40
     - Server, equal to TDEST
   * - 61:48
     - Handle of the record
   * - 62
     - LRS, the record had more than ``ROI_LIMIT`` RoI words
   * - 63
     - Zero
   * - 127:64
     - ROB bitmap, bit 64 + i for ROB P + i

9.6 Order
---------

Requests leave in the order of their records, and the requests of one event
leave together, in ascending order of P. The first request of an event is
presented no earlier than the cycle after the last beat of its record was
accepted on the record stream. Requests are not ordered against the record
stream beyond that: a request can leave before the record has reached its
node, and the record stream can run several records ahead of the requests.
A record whose first beat the builder takes from its input queue while
``REQ_CTRL.ENABLE`` is 0 sends no request (section 9.8).

9.7 Flow control and throughput
-------------------------------

The builder takes record beats into a queue of 128 beats. Beats that hold no
RoI word are not queued, except the first and last beat of each record. It
maps two RoI words per cycle, so a beat with three or four RoI words takes
two cycles, and it sends one request per cycle while ``req_tready_i`` is
high. Two merge vectors alternate between records, so the requests of one
event are sent while the RoI words of the next are mapped.

The builder stops the record stream only while its queue is full. Then
``rec_tvalid_o`` is held low and the record builder sees no TREADY. The queue
fills only when a beat is accepted, so ``rec_tvalid_o`` falls only in the
cycle after an accepted beat and never while a beat is presented. With 16
links at 1 MHz, 8 to 48 data words per fragment and every data word an RoI
word, an event takes about 224 cycles of mapping and one cycle per request,
about 170 at 18 ROBs per RoI and a well-formed table with 12 ROBs per span.
Both stay below the 480 cycles between events, and the queue absorbs events
that arrive close together.

For a record whose beats hold at most two RoI words each, with the builder
idle and ``req_tready_i`` high, the first request of the record is presented
at most 24 cycles after its last beat was accepted. Beats with more RoI words
can leave mapping behind the record stream, and the requests follow later.

A request stream held off by ``req_tready_i`` fills the request queue, stops
the merging, fills the input queue and then holds the record stream.

The last request of a record is accepted within a drain bound that follows
from the pipeline. The mapping takes the queued beats of the records in
order, and a record starts its mapping only when its merge vector is free,
that is once the walk of the record two ahead of it has ended. The walk takes
the records in order. It visits one word of 64 ROBs per cycle, from the
lowest, among the words that hold a requested ROB or lie just below one, and
the requests leave at one per cycle behind it. Records are numbered in
the order of the record stream, and a beat or request counts in the cycle in
which it is accepted. The terms of the bound for record r are listed below.

.. list-table:: Terms of the drain bound
   :header-rows: 1
   :widths: 14 86

   * - Term
     - Meaning
   * - L(r)
     - Cycle in which the last beat of record r is accepted
   * - m(b)
     - Mapping cycles of a queued beat b: 2 when it holds three or four RoI
       words, otherwise 1. RoI words past ``ROI_LIMIT`` still count
   * - M(r)
     - Sum of m(b) over the queued beats of record r
   * - A(r)
     - Mapping lag of record r: the largest value, over its queued beats b,
       of the sum of m over b and the queued beats after it, less the number
       of beats of the record that follow b on the record stream
   * - N(r)
     - Number of requests of record r (section 9.4)
   * - v(i)
     - Number of visited words below the word that holds P of request i. A
       word of 64 ROBs (ROB 64u to 64u + 63) is visited when it or the word
       above it holds a requested ROB
   * - W(r)
     - Walk cycles: the largest value of ``v(i) + N(r) - i`` over the
       requests i = 0 to N(r) - 1 of record r in ascending order of P, and 0
       when the record requests no ROB

T(r) bounds the last mapping cycle of record r, and X(r) the cycle in which
its last request is accepted:

* ``T(r) = max(L(r) + A(r), T(r-1) + M(r), X(r-2) + M(r))``
* ``X(r) = max(T(r) + 17 + W(r), X(r-1) + 10 + W(r))``

The constants are pipeline depths. A request from the first visited word is
accepted 11 cycles after its walk starts, and 18 cycles after the last
mapping cycle when the walk starts at once. A walk that waits for the
previous one starts no later than the cycle in which the previous record's
last request is accepted. A record whose first beat is accepted after X of every earlier record
finds the builder idle, and the terms of the earlier records are left out.
Its drain is then at most ``A(r) + 17 + W(r)`` cycles from its last beat.
The bound holds under the conditions below.

* ``req_tready_i`` is high from the first beat of the first record that
  found the builder idle.
* ``REQ_CTRL.ENABLE`` is 1 and ``ROB_SPACE``, ``ROI_LIMIT`` and
  ``LINK_SEL[k]`` are not written while the records are in the builder.
* No ``TABLE_DATA`` access, clear pass or pending server table write takes a
  table port or holds the walk (section 9.8), and no flush is under way.

9.8 Table access under traffic
------------------------------

Software reads and writes both tables through ``TABLE_ADDR`` and
``TABLE_DATA`` (section 13.1). A table access takes the table port ahead of
the lookups, so it completes within the wait states of section 13.2 whatever
the record and request streams do. The tables can be written while records
flow, with the outcomes below.

* A write to the RoI map replaces the entry in both copies in one cycle. An
  RoI word looked up before that cycle uses the old entry, and one looked up
  after it the new entry, so one record can see both. The order of a map
  write against the lookups of a record in flight is free.
* A write to the server table completes at once and goes to a pending
  version of the table. Each entry holds the value of the version in use
  beside its newest value. Events are split into requests with the version
  in use, and a ``TABLE_DATA`` read returns the newest value. When no event
  is being split, every pending write becomes part of the version in use in
  one cycle. From the first pending write until two cycles after that switch
  the builder starts splitting no new event.
* Every event therefore uses one version of the server table, and events use
  versions in the order of their records. An event whose record ends (its
  last beat is accepted) after a server table write completes uses that
  write. An event whose first request was presented before the write started
  uses the version before it. Between the two the order is free.
* A request stream held off by ``req_tready_i`` delays the switch, and with
  it the next event, but never the APB transfer.
* A register write (``ROB_SPACE``, ``ROI_LIMIT``, ``LINK_SEL[k]``) takes
  effect for the RoI words mapped after it, and its order against a record in
  flight is free. ``REQ_CTRL.ENABLE`` is sampled when the builder takes the
  first beat of a record from its input queue, so a change applies from a
  record boundary. With the builder idle that happens within four cycles of
  the beat being accepted, and later when the queue holds beats of earlier
  records or both merge vectors are in use.

9.9 Reset and flush
-------------------

The reset pin sets the registers of section 13.1 to their reset values and
starts a clear pass that writes zero into every entry of both tables. The
pass takes 4,096 cycles, during which ``REQ_STATUS.CLEARING`` reads 1,
accesses to ``TABLE_DATA`` wait with PREADY low, and RoI words wait in the
queue. After the pass every map entry requests no ROB and every ROB belongs
to server 0. A table entry always holds the value of the clear pass or of the
last write to it, so no request ever depends on memory that was not written.

A flush leaves the registers and both tables as they are. While the flush
quiesces the block, no new request is presented, and requests that are not
yet presented are discarded instead of waiting for ``req_tready_i``, so the
record in progress can finish. A request already presented stays presented
until ``req_tready_i`` accepts it, and the flush waits for it as it waits for
a record in progress. The datapath reset then empties the input queue, the
merge vectors and the request queue. While the datapath is in reset the
builder takes no record beat.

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
undamaged fragment. While the chip is held (section 16.3), XOFF is asserted
on every link and BUSY is asserted.

10.3 Page reserve
-----------------

When the free pages fall to the reserve (``RESERVE_PAGES``, links times four
at reset), a new page is granted only to a fragment whose L1ID lies within the
oldest ``RESERVE_EVENTS`` open events. A page is granted when the free pages
exceed ``RESERVE_PAGES``, or when ``(L1ID - oldest open L1ID) mod 2^32`` is
below ``RESERVE_EVENTS``, or when no event is open. With several chips the
distance is ``RESERVE_EVENTS`` times N L1IDs and a fragment of another chip
never takes a reserve page (section 16.7). A fragment refused a page
keeps the pages it has, discards the rest of its words and is placed with
DOFL. Like an oversize fragment it loses its status words (status count,
data-first flag and status bits read as zero). A
fragment that got no page at all is placed with zero stored words and DOFL.
Pages are never overwritten.

11 Reset and flush
==================

The reset pin resets the whole block, registers included, and may cut packets
short on every output. ``rst_ni`` is asserted asynchronously and may rise at
any time. The registers leave the pin reset two cycles after ``rst_ni``
rises, and the datapath (``STATUS`` bit 1 reads 0) five cycles after it.
A rise of ``rst_ni`` close to a rising edge of ``clk_i`` can delay both by
one cycle, but the datapath always leaves the pin reset three cycles after
the registers.

A flush resets the datapath only, so registers and counters survive it. A
flush returns ``NODE_STAT`` of every node to its reset value (alive, no miss,
nothing outstanding). Writing 1 to ``CTRL.FLUSH`` starts a flush, which runs
as below.

1. XOFF is raised on every link, the decision input holds TREADY low, and no
   new record, notice or decision beat is started.
2. Every packet already started on an output runs to TLAST. Decisions queued
   but not yet presented are discarded. On the monitor stream no new copy is
   presented, a copy whose first beat has been presented runs to TLAST, and
   copies still queued are discarded by the datapath reset. Decisions held in
   the decision input stage (at most two) are checked, counted and logged
   before the datapath reset, and a forwarded one is discarded with the
   decisions queued (section 8.2).
3. The datapath is reset for four cycles and leaves reset.
4. ``STATUS.FLUSH_DONE`` is set, ``CTRL.FLUSH`` reads zero again and
   ``EPOCH`` is incremented.

When the chip register gives a chip count above 1, the datapath leaves the
pin reset and every flush held (section 16.3). XOFF then stays asserted on
every link, link words are discarded and BUSY stays asserted until software
writes ``CTRL.RUN``. The chip count and index in effect are taken in the last
cycle of the datapath reset.

A ``CTRL.FLUSH`` write during a flush is ignored, and starting a flush clears
``FLUSH_DONE``. Setting ``FLUSH_DONE`` wins over a write-one-to-clear in the
same cycle, and an ``EPOCH`` write in the cycle the flush ends wins over the
increment. XOFF and the other quiesce conditions hold until the datapath
reset ends.

The link receivers and the assembler keep running until the datapath reset.
Words that a link sends within its skid margin after XOFF are received, and a
fragment that the assembler decides before the reset is counted in the link
counters like any other, even when its end word arrived after the
``CTRL.FLUSH`` write. Its event is then discarded by the reset and leaves no
record. A fragment not yet decided when the datapath reset starts is lost
and is counted nowhere.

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
   * - A held fragment of a link that falls due and the next fragment of
       that link
     - The order is free. Either order is judged by the rules of section 5.3
       (section 4.5)
   * - A decision and the sweep or a retry on one entry
     - Applied in pipeline order. If the decision is first and forwarded,
       the sweep finds the entry free and a queue entry of it is dropped. A
       discarded decision leaves the entry queued and its retry goes on. The
       sweep's marks never change a decision's outcome. If a retry reassigns
       first the decision is stale, and if it forces first the decision is a
       duplicate
   * - A decision on one entry and a sweep read of the other entry of its
       pair
     - Applied in pipeline order. Each sees the entry as left by the
       operations ahead of it
   * - Both entries of a pair overdue in one sweep read
     - Both are marked in that read and queued, the even one first. With
       room in the queue for one, the odd one is left due (section 8.3)
   * - A decision and an allocation of one entry
     - The allocation is first only if the entry was free, so the decision
       is a duplicate or stale
   * - An APB write to a table during lookups
     - Lookups before the write see the old value, lookups after it the new
   * - An APB write to the RoI map and the lookups of a record in flight
     - The order is free. Each RoI word uses the old or the new entry
       (section 9.8)
   * - An APB write to the server table while an event is split into
       requests
     - The write completes, and the event keeps the version it started
       with. The write applies from the next event (section 9.8)
   * - An APB read of a table and a lookup in the same cycle
     - The read goes first and the lookup waits one cycle
   * - A weight or credit change, a revival or a death during dispatch
     - Takes effect at the node's next read by the scan from the cycle
       listed in section 7.5, and an enable, credit or health change also at
       the grant
   * - A mask change during a fragment
     - Section 5.5
   * - A link enable change and a completion test on one slot
     - The test uses the mask of the cycle in which the sweep visits the slot
   * - A revival and a miss of one node in one cycle
     - The revival wins
   * - A record pick and a later death, disable or credit change of its
       node, before the record's first beat
     - The record goes to the node of the pick (section 7)
   * - A reassignment and a record pick
     - Never in one cycle. The reassignment takes the cycle and the record is
       granted in the next one, from the same choice (section 7.3). A
       pending reassignment holds up no record
   * - A decision, a retry and the sweep wanting one table cycle
     - The sweep goes first while its lag is 512 or more. Otherwise the retry
       and the decision take such cycles in turn (section 8.3)
   * - A reassignment and a change of the new node's enable or credit limit
     - A change made before the cycle in which the node is charged keeps the
       node from being chosen. A later change takes no credit back
   * - A flush and decisions held in the decision input stage
     - Each held decision is checked, counted and logged before the datapath
       reset. A forwarded one is not presented (section 8.2)
   * - ``CTRL.FLUSH`` and ``CTRL.RUN`` set in one write
     - The flush starts and the RUN is ignored (section 16.3)
   * - A ``CHIP`` write and the end of a datapath reset
     - A write completed before the last cycle of the reset is in effect when
       the datapath leaves it. A write completed in that cycle or later takes
       effect at the next reset or flush (section 16.3)
   * - A fragment placed at L + 1 or E whose L1ID another chip owns and
       the slot rules of this chip
     - The fragment is dropped as foreign before the slot rules and touches
       no slot (section 16.5)

13 Registers
============

Registers are 32 bits wide on a 16-bit byte address. Writes honour PSTRB.
Reserved bits read zero and ignore writes. An access to an unmapped address,
or with ``paddr[1:0]`` not zero, completes with PSLVERR, and a write to a
read-only register is ignored. Writes complete in the first access cycle.
Reads hold PREADY low for one cycle (one wait state), except in the request
builder window and the per-node counters. The bound of every access is given
in section 13.2. A transfer that starts while the registers are still in
the pin reset is held with PREADY low until they leave it (section 11) and
is then performed.
Counters are 32 bits and wrap. The per-node counters are cleared by a flush
and every other counter survives it. ``NODE_CFG[n]``, ``NODE_STAT[n]`` and
the per-node counters exist for n below the node count (256 at full size, 16
in the reduced builds). For any higher n their addresses are unmapped, so a
read or write there completes with PSLVERR. ``SRC_ID[k]`` and the link
counters exist for the configured links only, and their other addresses are
unmapped. The register map is listed below.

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
     - 0x4C52_4210
     - 31:8 BLOCK (0x4C5242, "LRB" in ASCII), 7:4 MAJOR (1), 3:0 MINOR
       (0)
   * - 0x0004
     - ``BUILD``
     - RO
     - per build
     - 4:0 links, 12:8 log2 slots, 20:16 log2 pages, 24 RoIB-R
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - 0 FLUSH (self-clearing), 1 MODE (0 reassign, 1 force-accept), 2 RUN
       (write-one, reads 0, section 13.3)
   * - 0x000C
     - ``STATUS``
     - RO, bit 0 W1C
     - 0
     - 0 FLUSH_DONE, 1 datapath in reset, 2 BUSY (reads 0x4 after a pin
       reset of a single chip, as BUSY is high while no node is enabled),
       3 HELD (section 13.3)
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
     - 9:0 words. Values above 245 act as 245, and 0 turns off the link's
       own XOFF (section 4.1)
   * - 0x0030
     - ``TIMEOUT``
     - RW
     - 72,000
     - 16:0 cycles. A value of bits 16:0 above 130,048 is stored as
       130,048, and bits 31:17 take no part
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
     - 11:0 OVERDUE, 15:12 MAX_REASSIGN (values above 7 read back as
       written and act as 7, so the
       three-bit generation never returns to an old value on one node),
       23:16 DEAD_MISSES
   * - 0x0048
     - ``NODE_REVIVE``
     - WO
     -
     - 7:0 node to revive. A write without PSTRB[0], or naming a node
       beyond the node count, is ignored
   * - 0x004C
     - ``CHIP``
     - RW, bits 27:16 RO
     - the straps
     - 4:0 COUNT, 11:8 INDEX (written value), 20:16 COUNT_EFF, 27:24
       INDEX_EFF (value in effect), section 13.3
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
       10 ``WINDOW``, 11 ``FIFO_OVF``, 12 ``FOREIGN``
   * - 0x2000 + 4c
     - block counters
     - RO
     - 0
     - c = 0 ``RECORDS``, 1 ``TOUT_RECORDS``, 2 ``NOTICES``, 3 ``DEC_IN``,
       4 ``DEC_FORWARDED``, 5 ``DEC_FORCED``, 6 ``DEC_REASSIGNED``,
       7 ``DEC_UNKNOWN``, 8 ``DEC_STALE``, 9 ``DEC_DUPLICATE``,
       10 ``DEC_WRONG_NODE``, 11 ``MON_COPIES``, 12 ``MON_SKIPS``
   * - 0x2800
     - ``LOG_STATUS``
     - RO
     - 0
     - 8:0 entries in the error log (section 14)
   * - 0x2804
     - ``LOG_LOST``
     - RO
     - 0
     - error log entries lost
   * - 0x2808
     - ``TIME``
     - RO
     - 0
     - cycles since the pin reset
   * - 0x2810
     - ``LOG_L1ID``
     - RO
     - 0
     - L1ID of the oldest entry
   * - 0x2814
     - ``LOG_TIME``
     - RO
     - 0
     - time of the oldest entry
   * - 0x2818
     - ``LOG_INFO``
     - RO
     - 0
     - 7:0 code, 11:8 link, 31:16 detail of the oldest entry
   * - 0x281C
     - ``LOG_POP``
     - WO
     -
     - any write removes the oldest entry
   * - 0x3000 to 0x3FFF
     - request builder window
     - per register
     - per register
     - registers of the request builder
   * - 0x4000 + 64n + 4c
     - per-node counters
     - RO
     - 0 after the pass
     - c = 0 ``RECORDS``, 1 ``FORWARDED``, 2 ``DISC_UNKNOWN``,
       3 ``DISC_STALE``, 4 ``DISC_DUPLICATE``, 5 ``DISC_WRONG_NODE``,
       6 ``REASSIGNED``, 7 ``FORCED``, 8 ``MISSES`` (section 15)

The MAJOR and MINOR fields of ``ID`` give the release of the block as
major.minor (1.0 for this release), and they change with every release.

A register marked datapath completes with PSLVERR while the datapath is in
reset. A link counter counts fragments (``FRAGS``, ``IDTE``, ``DOFL``,
``DUP``, ``LATE``, ``EVMM``, ``BCMM``, ``MISSING``, ``WINDOW``) or words
(``GARBAGE``, ``FIFO_OVF``). ``FRAGS`` counts fragments placed in a slot, so
duplicates and late fragments are counted only in ``DUP`` and ``LATE``.
``IDTE`` and ``DOFL`` count placed fragments whose error summary carries the
bit, whether the block found the fault or the fragment's first status word
reported it. ``EVMM`` counts in the same way. ``BCMM`` counts present
fragments whose BCID differs from the event BCID (section 6.3). A BCMM bit in
the first status word alone is not counted. ``SHORT`` counts dropped short fragments.
``MISSING`` counts records that closed with the link in the missing bitmap.
``FOREIGN`` counts placements on the link that were dropped because another
chip owns their L1ID, one per placement, and stays zero while N is 1.

Addresses 0x3000 to 0x3FFF belong to the request builder, whose registers are
listed in their own subsection (section 13.1). An access there is passed to the request
builder and holds PREADY low until the request builder answers it.

13.1 Request builder window
---------------------------

The registers of the request builder sit in the window 0x3000 to 0x3FFF. An
access to the window completes when the builder answers it, one or more
cycles after the access starts. A register access is answered in the next
cycle. A ``TABLE_DATA`` access is answered when the table access is done,
which takes a few cycles, and after the end of the clear pass when it
starts during the pass (section 13.2). Window registers are not datapath
registers, so they can be accessed while the datapath is in reset. In RoIB-D every access to the window completes with
PSLVERR. The registers are listed below.

.. list-table:: Request builder registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x3000
     - ``REQ_CTRL``
     - RW
     - 0
     - 0 ENABLE, records are mapped into requests
   * - 0x3004
     - ``REQ_STATUS``
     - RO, bit 0 W1C
     - 0x2 during the clear pass, then 0
     - 0 SPAN_ERR (section 9.4), 1 CLEARING
   * - 0x3008
     - ``ROB_SPACE``
     - RW
     - 2,048
     - 11:0 ROB space R (0 and values above 2,048 act as 2,048)
   * - 0x300C
     - ``ROI_LIMIT``
     - RW
     - 2,047
     - 10:0 RoI words mapped per record
   * - 0x3010
     - ``TABLE_ADDR``
     - RW
     - 0
     - 11:0 INDEX, 16 TABLE (0 RoI map, 1 server table)
   * - 0x3014
     - ``TABLE_DATA``
     - RW
     - 0
     - RoI map entry: 10:0 FIRST, 22:16 COUNT. Server table entry: 7:0
       SERVER
   * - 0x3100 + 4k
     - ``LINK_SEL[k]``
     - RW
     - 0x0399_0000
     - 11:0 BASE, 16:12 POS_LSB, 20:17 POS_W, 25:21 TYPE_LSB, 29:26 TYPE_W
       (section 9.2)

A ``TABLE_DATA`` write updates the strobed bytes of ``TABLE_DATA``, writes the
entry at INDEX of the selected table from it and then increments INDEX. A
``TABLE_DATA`` read returns the entry at INDEX, loads it into ``TABLE_DATA``
and then increments INDEX. INDEX counts modulo 4,096, and the server table
uses bits 10:0 of it. Bits that an entry does not hold are not stored and
read zero. ``LINK_SEL[k]`` exists for the configured links only. An access
to any other offset of the window, or with ``paddr[1:0]`` not zero,
completes with PSLVERR.

13.2 Wait states
----------------

Wait states are the access cycles of a transfer in which PREADY is low,
counted from its first access cycle. Every bound below holds whatever the
link inputs and the record, request, monitor and decision streams do. No
register access waits on a stream. A flush started by ``CTRL.FLUSH`` waits
for the packets on the outputs, but its write completes at once, and the end
of the flush is seen in ``STATUS.FLUSH_DONE``. The bounds are listed below,
with n the node count (256 at full size).

.. list-table:: Wait states per access
   :header-rows: 1
   :widths: 40 14 46

   * - Access
     - Wait states
     - Worst case
   * - Write of any register outside the request builder window, including
       ``CTRL`` (also with FLUSH), ``EPOCH``, ``NODE_CFG``, ``NODE_REVIVE``,
       ``LOG_POP`` and the per-node counters
     - 0
     - Every write
   * - Read of any register outside the request builder window and the
       per-node counters, including the datapath registers, ``NODE_CFG``,
       ``NODE_STAT``, the link and block counters and the error log
       registers
     - 1
     - Every read. A datapath register read while the datapath is in reset
       completes with PSLVERR after the same wait state
   * - Per-node counter read, clearing pass ended
     - 4 to n + 4
     - In every cycle of the wait, the counter group of the read receives an
       update for a node that has a held update in that group (section 15.2)
   * - Per-node counter read set up before the clearing pass has ended
     - Ends at most 3n + 8 cycles after the first active cycle of the
       datapath
     - The read waits for the pass, then as above
   * - Window register other than ``TABLE_DATA``, and any access to an
       unmapped window offset
     - 2
     - Every access. In RoIB-D every window access completes with PSLVERR
       after 2 wait states
   * - ``TABLE_DATA`` write, RoI map
     - 3
     - Every write
   * - ``TABLE_DATA`` read, RoI map or server table
     - 4
     - Every read
   * - ``TABLE_DATA`` write, server table
     - 6
     - Every write. The write reads the entry and both neighbours before it
       writes, so the span starts can be updated
   * - ``TABLE_DATA`` access set up during the table clear pass
     - At most 4,100
     - Set up in the first cycle after the registers leave reset. The access
       waits for the end of the 4,096-cycle pass (section 9.9)

A transfer set up while the registers are in reset waits in addition until
they leave it (section 13). The table accesses take the table port ahead of
the lookups of the request builder, which then wait (section 12).

13.3 Chip register, HELD and RUN
--------------------------------

Up to 16 chips can share the links, each building the events whose 32-bit
L1ID modulo the chip count N equals its chip index k. The ``CHIP`` register
holds N and k twice: as written by software, and as used by the datapath
(the value in effect). Two strap inputs, ``chip_count_i`` and
``chip_index_i``, give the written value until the first legal write, so a
pin reset returns a chip to its strapped share. On a single chip the straps
are tied to N = 1 and k = 0, and the block then behaves as if the register
did not exist.

A write to ``CHIP`` is legal when it strobes bytes 0 and 1 (PSTRB[0] and
PSTRB[1]), COUNT is 1 to 16 and INDEX is below COUNT. A legal write replaces
COUNT and INDEX. Any other write completes with PSLVERR and changes nothing.
The strobes of bytes 2 and 3, the reserved bits and the value in effect play
no part in the check. The value in effect is loaded from the written value in
every cycle of a datapath reset (the pin reset or a flush), so it is the value
written when that reset ends, and it does not change while the datapath runs.
When the written value is an illegal strap setting (COUNT 0 or above 16, or
INDEX not below COUNT), the value in effect is N = 1, k = 0.

A change of N or k is made through a barrier, because the flushes of several
chips end at different times. HELD (``STATUS`` bit 3) is loaded as the
datapath leaves a reset and is set when any of the following holds:

* the written COUNT is above 1, or the written value is illegal straps;
* the value in effect has COUNT above 1;
* after a flush, the value in effect before the flush had COUNT above 1.

While HELD is set, every link has XOFF asserted, every link word is
discarded before the link receiver (which then hunts for a start marker from
the first word after RUN), and BUSY is asserted, also in ``STATUS`` bit 2.
The rest of the block runs as usual. A write of 1 to ``CTRL.RUN`` (with
PSTRB[0]) clears HELD. RUN is ignored in the following cases:

* the same write also sets ``CTRL.FLUSH``;
* ``CTRL.FLUSH`` reads 1, that is from a flush write until the flush is done;
* the written value is still illegal straps.

A legal write followed by RUN without a flush clears HELD, and the datapath
keeps the value in effect from before the write. Software must therefore
flush between a ``CHIP`` write and RUN. The sequence for a system of N chips
is listed below.

1. Write ``CHIP`` on every chip.
2. Write ``CTRL.FLUSH`` on every chip.
3. Wait until every chip reads ``STATUS.FLUSH_DONE`` as 1.
4. Write ``CTRL.RUN`` on every chip.

The XOFF outputs of the chips are OR-ed per link outside the block, so no
link moves until the last chip runs, and every chip starts from the same
word. With N = 1 before and after a flush, HELD stays clear and the flush
releases the links by itself.

14 Error log
============

14.1 Entries
------------

The error log is a FIFO of 256 entries in which the block records every error
it detects. Software reads the oldest entry in ``LOG_L1ID``, ``LOG_TIME`` and
``LOG_INFO`` and removes it by writing ``LOG_POP``, with any data and strobes.
The next entry can be read in the next APB transfer. ``LOG_STATUS`` gives the
number of entries. While the log is empty the three entry registers read zero
and a write to ``LOG_POP`` is ignored.

The fields of an entry are listed below.

.. list-table:: Error log entry
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - ``LOG_L1ID``
     - 31:0
     - L1ID, as listed for each code in section 14.2
   * - ``LOG_TIME``
     - 31:0
     - Value of ``TIME`` in the cycle in which the unit reported the error
   * - ``LOG_INFO``
     - 7:0
     - Code, never zero
   * - ``LOG_INFO``
     - 11:8
     - Link
   * - ``LOG_INFO``
     - 15:12
     - Zero
   * - ``LOG_INFO``
     - 31:16
     - Detail

``TIME`` is zero in the first cycle after the registers leave reset
(section 13), increases by one every cycle and wraps at 2\ :sup:`32`. A
flush does not change it.

14.2 Codes
----------

Every error gets its own code. The codes are listed below. Fields not named
in the table are zero.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 8 18 40 16 18

   * - Code
     - Name
     - Error
     - Link, L1ID
     - Detail
   * - 0x01
     - ``GARBAGE``
     - First word of a run of words discarded while the link hunts for a
       start word. A run lasts until the next start word, idle cycles
       included
     - k, last header
     -
   * - 0x02
     - ``SHORT``
     - Fragment dropped with fewer than five stored words
     - k, last header
     -
   * - 0x03
     - ``FIFO_FULL``
     - First word of a fragment dropped because the link FIFO was full
     - k, last header
     -
   * - 0x10
     - ``MARKER``
     - Word 0 differs from ``HDR_MARKER``
     - k, fragment
     -
   * - 0x11
     - ``HDR_SIZE``
     - Word 1 differs from ``HDR_SIZE``
     - k, fragment
     -
   * - 0x12
     - ``VERSION``
     - Word 2 differs from ``FMT_VERSION``
     - k, fragment
     -
   * - 0x13
     - ``SRC_ID``
     - Word 3 differs from ``SRC_ID[k]``
     - k, fragment
     -
   * - 0x14
     - ``COUNT``
     - Trailer counts disagree with the stored words
     - k, fragment
     -
   * - 0x15
     - ``TRUNCATED``
     - Start word before the end word
     - k, fragment
     -
   * - 0x16
     - ``GARBAGE_BEFORE``
     - Garbage was discarded before the fragment
     - k, fragment
     -
   * - 0x17
     - ``OVERSIZE``
     - More than 63 words
     - k, fragment
     -
   * - 0x18
     - ``FIFO_OVF``
     - The fragment lost words to a full link FIFO
     - k, fragment
     -
   * - 0x19
     - ``DOFL``
     - Fragment refused a page (section 10.3) and placed with DOFL, with
       neither ``OVERSIZE`` nor ``FIFO_OVF``
     - k, fragment
     -
   * - 0x1A
     - ``EVMM``
     - Fragment placed with EVMM, found by the block or in its own first
       status word
     - k, fragment
     -
   * - 0x1B
     - ``DUPLICATE``
     - Fragment dropped as a duplicate
     - k, fragment
     -
   * - 0x1C
     - ``LATE``
     - Fragment dropped as late
     - k, fragment
     -
   * - 0x1D
     - ``WINDOW``
     - Fragment dropped outside the window (section 5.3)
     - k, fragment
     -
   * - 0x1E
     - ``DOFL_STATUS``
     - Fragment placed with DOFL in its own first status word, with neither
       ``OVERSIZE`` nor ``FIFO_OVF``
     - k, fragment
     -
   * - 0x20
     - ``TOUT``
     - Record closed by its timeout
     - lowest missing link, record
     - 15:0 missing links
   * - 0x21
     - ``BCMM``
     - Record with at least one link whose BCID differs from the event BCID
       (section 6.3)
     - lowest BCMM link, record
     - 15:0 BCMM links
   * - 0x30
     - ``DEC_UNKNOWN``
     - Decision discarded, unknown handle
     - 0, decision word
     - 7:0 node of the decision word
   * - 0x31
     - ``DEC_STALE``
     - Decision discarded, stale
     - 0, decision word
     - 7:0 node of the decision word
   * - 0x32
     - ``DEC_DUPLICATE``
     - Decision discarded, duplicate
     - 0, decision word
     - 7:0 node of the decision word
   * - 0x33
     - ``DEC_WRONG_NODE``
     - Decision discarded, wrong node
     - 0, decision word
     - 7:0 node of the decision word
   * - 0x34
     - ``FORCED``
     - Forced accept by the sweep (section 8.3)
     - 0, entry
     - 7:0 node of the entry
   * - 0x35
     - ``REASSIGNED``
     - Event reassigned by the sweep
     - 0, entry
     - 7:0 old node, 15:8 new node
   * - 0x38
     - ``NODE_DEAD``
     - Node declared dead
     - 0, zero
     - 7:0 node

The last header of link k is the L1ID word of the most recent fragment on
that link that stored its L1ID word, and is zero after a reset or a flush.
The fragment L1ID is the fragment's own L1ID as received, also for a fragment
placed elsewhere with EVMM. The entries with link k of codes 0x10 to 0x1E are
written for every fragment that leaves the slot pipeline, whether it is
placed or dropped. With several chips, a fragment placed at an L1ID that
another chip owns writes none of them (section 16.5). ``DOFL``,
``DOFL_STATUS`` and ``EVMM`` entries are written only for placed fragments. A fragment refused a page has lost its
status words (section 10.3), so it never gives both ``DOFL`` and
``DOFL_STATUS``. Each code is written once per fragment or record, so a
fragment with a wrong marker and a wrong version gives one ``MARKER`` and one
``VERSION`` entry.

14.3 Order and loss
-------------------

The units report to the log through twenty sources: links 0 to 15 are sources
0 to 15, the assembler is source 16, the record builder 17, the decision
table 18 and the dispatcher 19. Codes 0x01 to 0x03 come from the source of
their link, 0x10 to 0x1E from the assembler, 0x20 and 0x21 from the record
builder, 0x30 to 0x35 from the decision table and 0x38 from the dispatcher.
Each source reports at most once per cycle,
and one report can carry several codes. A report is taken into the holding
stage of its source in the cycle after the unit presents it, and its entries
are written in increasing code order, with one time, in consecutive writes.

The log is written at most once per cycle. A report takes part in the choice
of the next write from the second cycle after the unit presents it, and one
entry is written in every cycle in which any holding stage has entries left,
so no cycle passes between the last entry of one report and the first of the
next. When several sources hold entries, they are served in turn. After the last entry of a report from source s, the
next report served is that of the first source above s, wrapping from 19 to
0, that holds one. After pin reset the turn starts at source 0. With every
holding stage empty, the entries of a report are counted in ``LOG_STATUS``
from the fourth cycle after the unit presents it, one entry per cycle.
Because sources are served in turn, the log is in time order within each
source but not across sources. Every entry that is not lost is counted in
``LOG_STATUS`` no later than the 85th cycle after its report.

A source holds one report. A report that arrives while the holding stage of
its source still has entries left after that cycle is lost whole, and
``LOG_LOST`` increases by its number of entries. A report is kept if the last
entry of the previous one is written in the cycle it arrives. When the log
holds 256 entries at the start of a cycle, the entry due to be written in
that cycle is lost and counted in ``LOG_LOST`` instead, even if a pop removes
an entry in the same cycle. The log therefore keeps its oldest entries. ``LOG_LOST``
shows a loss from the third cycle after the cycle in which the entry was due
to be held or written. The log never stalls a unit.

14.4 Reset and flush
--------------------

The pin reset empties the log, clears ``LOG_LOST`` and ``TIME`` and drops the
held reports. A flush changes none of them, so the errors that led to a flush
can still be read after it. A decision that a flush finds in the decision
input stage is reported like any other (section 8.2). While the datapath is in
reset its units report nothing. Reads of the log registers and writes to ``LOG_POP`` in the first
cycle after either reset work as at any other time.

15 Per-node counters
====================

15.1 Counters
-------------

Every node n below the node count has the nine counters listed below, at
``0x4000 + 64n + 4c``. They are 32 bits wide and wrap. A counter counts every
event reported to it, including events to one node in consecutive cycles and
events to several counters of one node in one cycle. A decision that names a
node at or above the node count is not counted.

.. list-table:: Per-node counters
   :header-rows: 1

   * - c
     - Name
     - Events counted for node n
   * - 0
     - ``RECORDS``
     - Records dispatched to n. Reassignment notices are not counted
   * - 1
     - ``FORWARDED``
     - Decisions from n forwarded
   * - 2
     - ``DISC_UNKNOWN``
     - Decisions naming n discarded as unknown handle
   * - 3
     - ``DISC_STALE``
     - Decisions naming n discarded as stale
   * - 4
     - ``DISC_DUPLICATE``
     - Decisions naming n discarded as duplicate
   * - 5
     - ``DISC_WRONG_NODE``
     - Decisions naming n whose entry belongs to another node
   * - 6
     - ``REASSIGNED``
     - Events reassigned away from n
   * - 7
     - ``FORCED``
     - Events of n force-accepted by the sweep
   * - 8
     - ``MISSES``
     - Misses charged to n, one per reassignment or forced accept away from n

The counters are kept in three groups, ``RECORDS``, ``MISSES`` and the other
seven, each in its own RAM with its own read-modify-write pipeline.

15.2 Clearing and reads
-----------------------

The counter RAM is not cleared by a reset. After the pin reset, and after the
datapath reset of every flush, a pass writes zero to the counters of every
node, one node per cycle in each group. The pass starts in the first cycle in
which the datapath is active. With no event reported it takes one cycle per
node (256 cycles at full size). Events reported during the pass are counted.
After a flush the counters hold only events reported after its datapath
reset.

Each group reads and writes its RAM once per cycle. The pass and a waiting
read take that cycle from a counter update, which is then held inside the
group until a later update of its node takes it along, and which every read
includes. An update keeps its cycle only when one of its counters already
holds such an update, and it then takes the held updates of its node along.
Under any event traffic the pass therefore ends within 2n + 4 cycles of the
datapath becoming active, n being the node count.

APB reads of the per-node counters hold PREADY low until the pass has ended
in every group. A read then takes at least four wait states, and at most
n + 4 under any event traffic (260 at full size). A read waits one cycle for
each update that keeps its slot, and every such update empties one node, so
the longest wait needs a held update on every node of the group read and one
update per cycle for those nodes while the read waits. The pass holds the
first update of every node reported while it runs, so it leaves exactly that
state when every node is reported once during the pass.

A read that starts before the pass has ended, such as one in the first cycle
after either reset, ends at most 3n + 8 cycles after the first cycle in which
the datapath is active. This adds the longest pass to the longest read and
is not tight. The pass is longest when every node is reported twice in a row
while it runs, and it then leaves no held update behind for the read.
A read returns the counter with every event reported up to the cycle of its
setup phase, and may include events reported while it waits. Writes to the
per-node counters complete in their first access cycle and are ignored.

16 Several chips
================

16.1 System
-----------

Up to sixteen chips can run side by side on the same links, and each builds,
dispatches and decides its own share of the events. Every chip receives every
word of every link. Each chip drives its own ``link_xoff_o``, and the link
layer stops link k while the XOFF of any chip for link k is asserted, so the
XOFFs of the chips are OR-ed per link outside the block. The ``busy_o`` levels
of the chips are OR-ed outside the block in the same way. Each chip has its
own nodes, decision input and output, monitor stream, request stream and APB
port, and nothing passes between chips.

The chip count N (1 to 16) and the chip index j (0 to N - 1) set the share of
a chip. With N = 1, the default of the straps, every rule of sections 1 to 15
reads as written there, and the chip is never held.

16.2 Ownership
--------------

An event belongs to chip j when its 32-bit L1ID modulo N equals j, and only
that chip builds a record for it. On that chip the event's slot is the
quotient ``floor(L1ID / N)`` modulo the slot count, so consecutive events of
one chip take consecutive slots. Some examples at 256 slots are listed below.

.. list-table:: Owner and slot of an L1ID at 256 slots
   :header-rows: 1

   * - N
     - L1ID
     - Owner (L1ID mod N)
     - Quotient
     - Slot
   * - 2
     - 20,000
     - 0
     - 10,000
     - 16
   * - 3
     - 0x0100_0000 (first event after the first ECR)
     - 1
     - 0x0055_5555
     - 85
   * - 3
     - 0x0100_0001
     - 2
     - 0x0055_5555
     - 85
   * - 3
     - 0x0100_0003
     - 1
     - 0x0055_5556
     - 86
   * - 5
     - 0x0100_0000
     - 1
     - 0x0033_3333
     - 51
   * - 16
     - 0x0100_0000
     - 0
     - 0x0010_0000
     - 0
   * - 3
     - 0xFFFF_FFFF
     - 0
     - 0x5555_5555
     - 85
   * - 3
     - 0x0000_0000 (after the wrap)
     - 0
     - 0
     - 0

The remainder and quotient are taken on the full 32 bits, so the owner of an
event after an ECR follows the extended L1ID and not the event count of the
run. Each link receiver computes them while the rest of the header arrives
and passes the owner and the slot on with the fragment. Every fragment is
stored in pages and committed whoever owns it, so every chip sees every
fragment of every link.

16.3 Straps, value in effect and the barrier
--------------------------------------------

The straps ``chip_count_i`` and ``chip_index_i`` give the reset value of the
written fields of the ``CHIP`` register (0x004C), whose fields are described
in section 13. The written fields read the straps until the first legal
write. A write whose COUNT is outside 1 to 16, or whose INDEX is not below
COUNT, completes with PSLVERR and changes nothing.

The datapath uses a value in effect, which is copied from the written value
in every cycle in which the datapath is in reset, that is during the pin
reset and the reset of every flush. It is therefore the written value of the
last cycle of that reset, and it stays fixed while the datapath runs. A
``CHIP`` write completed in the last cycle of the reset or later takes
effect at the next reset or flush. Both values can be read back. Straps
that are illegal (COUNT of 0 or above 16, or INDEX not below COUNT) give a
value in effect of N = 1 and j = 0.

As the datapath leaves a reset or a flush, ``STATUS.HELD`` (bit 3) is set
when the written COUNT is above 1 or illegal, or the value in effect has a
COUNT above 1, and cleared otherwise. The datapath leaves the pin reset only
after the registers (section 11), so HELD is set after every pin reset with
such straps, whatever the phase of the rise of ``rst_ni``. While HELD is set:

* XOFF is asserted on every link,
* every link word is discarded ahead of the receivers without being counted,
  so each receiver takes its first word after the RUN and starts by hunting
  for a start word (section 4.3),
* BUSY is asserted.

A write of 1 to ``CTRL.RUN`` (bit 2, reads 0) clears HELD. RUN is ignored in
a write that also sets ``CTRL.FLUSH``, from a FLUSH write until the datapath
reset of that flush ends, and while the written value still holds illegal
straps. A RUN while HELD is clear has no effect. The receivers take words
from the cycle after the access cycle of the RUN write, and a chip's XOFF
falls no earlier than its receivers take words, so every word that a link
sends after the OR of the XOFFs falls reaches every chip.

The hold makes the barrier that a change of the split needs. Flushes of
several chips end at different times, because each chip waits for the
packets on its own outputs. A chip that ran on with a new split while
another still ran the old one would build some L1IDs twice and others not
at all, so a flush alone is no barrier across chips. A held chip stops every
link through the OR of the XOFFs until the last chip of the system has been
given RUN, and every chip then starts from the same word of each link. A pin
reset of one chip restores its share from the straps rather than N = 1, so
the chip never builds events of the other chips, and it holds the links
until it is given RUN.

16.4 Bring-up and change of the split
-------------------------------------

The system is started, and its split is changed, by the steps below. Every
chip of the system takes part in each step.

1. Write ``CHIP`` on every chip with the new N and the chip's own index.
2. Write ``CTRL.FLUSH`` on every chip.
3. Wait until every chip reads ``STATUS.FLUSH_DONE``.
4. Write ``CTRL.RUN`` to every chip.

After a pin reset of every chip with the straps set to the shares, every chip
leaves reset held with its share in effect, and step 4 alone starts the
system. The links stop within their skid margins after the first chip's
flush raises XOFF and move again after the last RUN. Between two barriers the
invariants of sections 5 and 8 hold for the whole system: every L1ID that
opens a slot on its owner leaves as exactly one record, from that chip, and
no other chip builds it. An event still open when its chip's flush starts is
discarded as section 11 states. Its fragments that are sent after the last
RUN open it again under the new split, and it can then leave a record with
TOUT.

After a pin reset of one chip alone, software writes ``CTRL.RUN`` to that
chip only. The events that the chip had open leave no record. Until the RUN
its XOFF holds every link, and the other chips close their open events by
timeout as usual. The reset chip starts hunting from the first word after
its RUN, so a fragment that the stop cut in two is discarded on that chip as
garbage and marks the link's next fragment IDTE there (section 4.3). Its assembler takes the reference G by the vote
(section 5.3).

16.5 Placement and foreign fragments
------------------------------------

The sequence rules of section 5.3 run over every fragment of every link,
whoever owns it, because a damaged L1ID is found by its link's sequence
whichever chip owns it. They place each fragment at its own L1ID, at L + 1
or at E, the first L1ID after an ECR from L, or drop it. A drop made by these rules (``WINDOW``, a duplicate of L,
a stale candidate) comes before the owner is looked at, so it is made,
counted and logged on every chip. The owner and slot of a placement are taken
as below.

* A placement at the fragment's own L1ID takes the owner and slot that the
  receiver computed.
* A placement at L + 1 takes them from the remainder and slot kept with L
  for that link, stepped once. The remainder steps by one, and when it
  reaches N it returns to 0 and the slot steps by one modulo the slot count.
  The owner is set when the new remainder equals j. At the 2^32 wrap
  (L = 0xFFFF_FFFF, L + 1 = 0) the remainder and the quotient restart at 0.
* A placement at E takes them from the link's next fragment (E + 1),
  stepped back once (section 16.6).

A placement at an L1ID that another chip owns is a foreign fragment. It is
dropped at once: its pages are freed and it is counted in the link's
``FOREIGN`` counter (link counter c = 12). It never waits, never opens or
touches a slot and takes no part in the slot rules. It moves the link's L,
with its remainder and slot, and the reference G as any placement does, so
every chip follows the sequence of every link. It is counted in no other
link counter and writes no error log entry, including the receive-check
codes 0x10 to 0x1E. A placement of this chip follows the slot rules of
section 5.1 at its slot index.

16.6 Rules for N chips
----------------------

Every rule of slots, sequence, completion and timeout holds for N chips with
the distance listed below. Tags and every comparison (older, newer, late,
duplicate, the sweep's order) use 32-bit serial arithmetic on L1IDs as in
section 5.2, so a tag is always an L1ID and is always compared with an L1ID.
Only the slot index is a quotient. The sequence rules keep the slot count in
L1IDs, because their windows measure link skew and damage, not the slot
table. A wider window would let a damaged first L1ID win the vote and push
the link's undamaged fragments behind L.

.. list-table:: Distances for N chips
   :header-rows: 1
   :widths: 30 30 40

   * - Rule
     - Distance for N chips
     - Reason
   * - Slot of an event (section 5.1)
     - Quotient by N modulo the slot count
     - Consecutive events of one chip take consecutive slots
   * - Slot tags, older, newer, late and duplicate (sections 5.1, 5.2)
     - 32-bit serial arithmetic on L1IDs
     - One number space. A timed-out event's tag then still equals its own
       L1ID, so its late fragment is dropped and never reopens the slot
   * - Wait at or beyond the oldest open L1ID (section 5.1)
     - Slot count times N L1IDs
     - The table holds a slot count of this chip's events, which span the
       slot count times N L1IDs
   * - Late behind the oldest open L1ID (section 5.1)
     - Older than the oldest open L1ID and at least the slot count times N
       behind the newest L1ID placed by this chip
     - Measured on the scale of the table's reach. Foreign fragments do not
       move the newest placed L1ID
   * - Restart of the newest placed L1ID when no slot is open (section 5.1)
     - Next fragment placed by this chip
     - Foreign fragments touch no slot
   * - Oldest open L1ID
     - Steps N L1IDs for each slot that the oldest-open pointer passes
     - The next slot holds the event N L1IDs later. It is the L1ID of the
       oldest open event of this chip, also across the wrap (section 16.8)
   * - Released slot judged against the window or the voted L1ID V
       (section 5.1)
     - Window of section 5.3. Free when the tag is the slot count or more
       from V
     - Placements lie inside the window, so a tag nearer V than the slot
       count can only be an event emitted near V
   * - Sequence window around G, fresh link, hold ahead of L + 1, damage
       outside the window (section 5.3)
     - Slot count in L1IDs
     - Measures link skew and damage
   * - Vote distance (section 5.3)
     - Slot count in L1IDs
     - Links that resume at neighbouring events vote for one another
   * - Release of a held fragment at three quarters of the timeout
       (section 5.3)
     - An open slot of this chip that holds the L1ID (or L + 1)
     - Only the owner has the slot. On any other chip the held fragment is
       resolved by the link's next fragment or by the hold time-out, or
       dropped after ``TIMEOUT`` cycles when it is held behind L
   * - Lapse of a candidate, hold time-out, drop of a fragment held behind L
       (section 5.3)
     - ``TIMEOUT`` cycles, and ``2 x TIMEOUT`` for a hold time-out after G
       was newer than L or moved
     - Unchanged. G moves on every chip alike, so every chip applies the
       hold time-out to the same held fragments at the same time. Where no
       other link holds the L1ID, the owner drops the fragment unless an
       open slot of its own holds that L1ID, and every other chip drops it
       when the L1ID is newer than G. Both place it at its own L1ID without
       EVMM otherwise. They differ only where an open slot holds an L1ID
       that G has not reached, or G has passed an L1ID that no link has
       placed
   * - Owner and slot of a placement at E, the first L1ID after an ECR
       (section 5.3)
     - Those of the link's next fragment (E + 1) stepped back once. The
       remainder steps back by one, and below 0 it returns to N - 1 and the
       slot steps back by one modulo the slot count
     - E + 1 is at least 1, so the step back never crosses the 2^32 wrap
       and gives the receiver's own remainder and quotient of E
   * - Completion (section 5.4)
     - Present bitmap against the expected and enabled masks
     - Unchanged. Foreign fragments never set a present bit
   * - Timeout, sweep order and closure bound (section 5.4)
     - ``TIMEOUT`` cycles. Each round starts at the oldest open slot of this
       chip and closes the slots overdue at its reference time in L1ID
       order. A slot opened at t0 is closed by ``t0 + TIMEOUT + 2 x slots +
       5``
     - Consecutive slots hold this chip's events in L1ID order, and a round
       still takes the slot count in cycles. Across the 2^32 wrap with N
       not a power of two (section 16.8) the visit order is the slot order,
       so events on both sides of the wrap that are overdue together close
       in slot order
   * - Page reserve (section 10.3)
     - ``RESERVE_EVENTS`` times N L1IDs from the oldest open L1ID, for
       fragments of this chip only
     - Counted in this chip's events (section 16.7)

16.7 Page reserve
-----------------

When the free pages fall to ``RESERVE_PAGES``, a new page is granted to a
fragment of this chip when ``(L1ID - oldest open L1ID) mod 2^32`` is below
``RESERVE_EVENTS`` times N, or when no event of this chip is open. The oldest
``RESERVE_EVENTS`` events of the chip can therefore always finish. A
fragment of another chip is granted a page only while the free pages exceed
``RESERVE_PAGES``, never a reserve page, and a refused one is committed with
DOFL and then dropped as foreign like any other. The L1ID and owner of the
test are those of the fragment as received, before the sequence rules.

16.8 Wrap of the L1ID
---------------------

At the 2^32 wrap, when N is not a power of two, the quotient restarts at 0,
so an event just after the wrap can map to the slot of an event just before
it. At N = 3 and 256 slots, for example, L1ID 0xFFFF_FF00 (chip 0, quotient
0x5555_5500) and L1ID 0 (chip 0, quotient 0) both take slot 0, only 256
L1IDs apart instead of 768. While the older event holds the slot, open or
queued, a fragment of the newer one finds a tag older than its L1ID and waits
until the older event leaves, as for any slot still in use. No fragment is
placed in a slot whose tag is a different L1ID. When N is a power of two the
slots run on across the wrap without a jump.

The step from the last event of a chip before the wrap to its first after it
is shorter than N. The reach, late and reserve rules use the L1ID of the
oldest open event of the chip, in serial arithmetic, on both sides of the
wrap.

16.9 What does not change
-------------------------

The record, dispatch, decision and request paths see only this chip's events
and are as sections 6 to 9 describe. Records, notices, decisions, monitor
copies and requests carry only L1IDs that this chip owns, and the block and
per-node counters count only them. The link counters ``FRAGS``, ``IDTE``,
``DOFL``, ``LATE``, ``EVMM``, ``BCMM`` and ``MISSING``, and ``DUP`` for a
link already present in its slot, count only the fragments and records of
this chip. ``GARBAGE``, ``SHORT`` and ``FIFO_OVF`` count at the receivers,
and ``WINDOW`` and ``DUP`` for an L1ID equal to L count in the sequence
rules, so every chip counts them alike (section 16.5).

The latency of section 6.6 (at most 48 cycles), the throughput target at one
million events per second on the links, with XOFF taken as the OR over the
chips, and the robustness target hold for every N. Page bandwidth and the
assembler's commit rate are as for one chip, because every fragment is still
stored and committed. A foreign fragment holds its pages only from its first
beat to its decision, and the extra frees fit the free path's spare rate.
