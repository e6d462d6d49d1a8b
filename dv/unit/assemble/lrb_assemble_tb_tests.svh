// ============================================================================
// lrb_assemble_tb_tests.svh
// Scenarios of the assembler testbench
// ============================================================================

// ==========================================================================
// Common tasks
// ==========================================================================

function automatic logic [31:0] l1id_of(int ecr, int n);
  return {8'(ecr), 24'(n)};
endfunction

function automatic void send_desc(int link, logic [31:0] l1id, desc_t d, longint not_before = 0);
  frag_t f;
  f.l1id       = l1id;
  f.desc       = d;
  f.not_before = not_before;
  link_q[link].push_back(f);
endfunction

function automatic void send_event(logic [31:0] l1id, logic [Links-1:0] mask,
                                   longint not_before = 0);
  for (int k = 0; k < Links; k++) begin
    if (mask[k]) send(k, l1id, not_before);
  end
endfunction

// Outcome of the last decision for one link and L1ID
function automatic int result_of(int link, logic [31:0] l1id);
  for (int i = outcomes.size() - 1; i >= 0; i--) begin
    if (outcomes[i].link == link && outcomes[i].l1id == l1id) return int'(outcomes[i].result);
  end
  return -1;
endfunction

function automatic int closes_of(logic [31:0] l1id);
  int n;
  n = 0;
  foreach (closes[i]) begin
    if (closes[i].close.l1id == l1id) n++;
  end
  return n;
endfunction

// After a reset the reference is set by the first event that most links
// agree on. One event from every link sets it to the L1ID given, and every
// link then takes its next fragment in the window as in sequence, as the
// slot rule tests expect.
task automatic prime(logic [31:0] l1id);
  send_event(l1id, link_en, cycle + 1);
  drain(4000, 1'b0);
  fresh('1);
  outcomes.delete();
  closes.delete();
endtask

task automatic restart(logic [31:0] l1id);
  reset_dut();
  prime(l1id);
endtask

// Disables the links for two cycles, so that each takes its next fragment
// in the window as in sequence
task automatic fresh(logic [Links-1:0] mask);
  logic [Links-1:0] saved;
  saved = link_en;
  @(negedge clk);
  link_en = saved & ~mask;
  wait_cycles(2);
  link_en = saved;
  wait_cycles(2);
endtask

// First placement of a fragment by its own L1ID: the L1ID it was placed at
// and its EVMM bit, or -1 when it was not placed
function automatic void placed_as(int link, logic [31:0] own, output longint at, output bit evmm);
  at   = -1;
  evmm = 1'b0;
  foreach (outcomes[i]) begin
    if (outcomes[i].link == link && outcomes[i].own == own &&
        outcomes[i].result inside {R_OPEN, R_JOIN} && at < 0) begin
      at   = longint'(outcomes[i].l1id);
      evmm = outcomes[i].evmm;
    end
  end
endfunction

function automatic void expect_placed(int link, logic [31:0] own, logic [31:0] at, bit evmm,
                                      string what);
  longint got_at;
  bit     got_evmm;
  placed_as(link, own, got_at, got_evmm);
  check(got_at == longint'(at) && got_evmm == evmm, $sformatf(
        "%s: link %0d fragment %08h placed at %0h EVMM %b, expected %08h EVMM %b",
        what,
        link,
        own,
        got_at,
        got_evmm,
        at,
        evmm
        ));
endfunction

function automatic int seq_count(string what);
  return n_seq.exists(what) ? n_seq[what] : 0;
endfunction

// Records of a range of events: complete ones, and ones with an EVMM
// fragment
function automatic void record_range(logic [31:0] lo, int n, output int complete,
                                     output int with_evmm);
  complete  = 0;
  with_evmm = 0;
  foreach (closes[i]) begin
    logic [31:0] d;
    d = closes[i].close.l1id - lo;
    if (d < 32'(n)) begin
      complete += int'(!closes[i].close.tout &&
                       closes[i].close.present == MAX_LINKS'({Links{1'b1}}));
    end
  end
  foreach (outcomes[i]) begin
    logic [31:0] d;
    d = outcomes[i].l1id - lo;
    if (d < 32'(n) && outcomes[i].evmm) with_evmm++;
  end
endfunction

task automatic wait_decided(int link);
  longint start;
  start = cycle;
  while (link_q[link].size() != 0 || m_busy[link] || (offering && offer_link == link)) begin
    @(negedge clk);
    if (cycle - start > 2000) begin
      check(1'b0, $sformatf("link %0d not decided", link));
      return;
    end
  end
endtask

task automatic wait_closed(logic [31:0] l1id, int limit);
  longint start;
  start = cycle;
  while (!m_closed_at.exists(l1id) && cycle - start < limit) @(negedge clk);
endtask

task automatic wait_parked(int link);
  longint start;
  start = cycle;
  while (!m_parked[link]) begin
    @(negedge clk);
    if (cycle - start > 2000) begin
      check(1'b0, $sformatf("link %0d never waited", link));
      return;
    end
  end
endtask

task automatic random_traffic(int events, int gap, int skew, int p_miss, int p_dup, int p_late,
                              logic [31:0] base, int ecr_at = -1);
  longint start;
  start = cycle + 2;
  for (int k = 0; k < Links; k++) begin
    longint t;
    logic [31:0] id;
    t = start + $urandom_range(0, skew);
    for (int e = 0; e < events; e++) begin
      t += $urandom_range(1, gap);
      id = (ecr_at >= 0 && e >= ecr_at) ? {base[31:24] + 8'd1, 24'(e - ecr_at)} : base + e;
      if ($urandom_range(0, 99) < p_miss) continue;
      if ($urandom_range(0, 99) < p_corrupt) begin
        // One flipped bit, low or high
        id = id ^
            (32'(1) << ($urandom_range(0, 1) ? $urandom_range(0, 7) : $urandom_range(20, 31)));
      end
      send(k, id, t);
      if ($urandom_range(0, 99) < p_dup) send(k, id, t + 1);
      if (e > 4 && $urandom_range(0, 99) < p_late) send(k, id - $urandom_range(1, 4), t + 2);
    end
  end
endtask

// ==========================================================================
// Scenarios
// ==========================================================================

// --------------------------------------------------------------------------
// Sequence rules, one at a time on link 1 of an otherwise clean stream
// --------------------------------------------------------------------------

// Ten events on every link, with link 1's fragment of event 4 replaced
function automatic void stream_with(logic [31:0] base, logic [31:0] fourth, bit drop_fifth = 0);
  for (int e = 0; e < 10; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k == 1 && e == 4) send(k, fourth, cycle + 30 * e + k);
      else if (!(k == 1 && e == 5 && drop_fifth)) send(k, base + e, cycle + 30 * e + k);
    end
  end
endfunction

// A lost fragment: the next one is held and placed as a skip
task automatic t_seq_skip();
  logic [31:0] base;
  base = 32'h1100_0100;
  stream_with(base, base + 5, 1'b1);
  drain(20000, 1'b0);
  expect_placed(1, base + 5, base + 5, 1'b0, "skip");
  expect_placed(1, base + 6, base + 6, 1'b0, "after the skip");
  check(seq_count("hold") == 1 && seq_count("skip") == 1, "skip not taken as a skip");
  check(closes_of(base + 4) == 0 && closes_of(base + 5) == 1, "events around the skip");
endtask

// Damaged low bits: the next fragment is L + 2, so the held one is placed
// at L + 1 with EVMM
task automatic t_seq_damaged();
  logic [31:0] base;
  base = 32'h1200_0100;
  stream_with(base, base + 4 + 8);
  drain(20000, 1'b0);
  expect_placed(1, base + 12, base + 4, 1'b1, "damaged");
  expect_placed(1, base + 5, base + 5, 1'b0, "after the damaged one");
  check(seq_count("damaged") == 1, "damage not found");
  for (int e = 0; e < 10; e++) begin
    check(closes_of(base + e) == 1, $sformatf("event %0d not complete", e));
  end
endtask

// Any other next L1ID places the held fragment at its own L1ID with EVMM
task automatic t_seq_other();
  logic [31:0] base;
  base = 32'h1300_0100;
  // Link 1 sends base + 7 in place of base + 4 and loses base + 5
  stream_with(base, base + 7, 1'b1);
  drain(20000, 1'b0);
  expect_placed(1, base + 7, base + 7, 1'b1, "other");
  check(seq_count("other") == 1, "other next L1ID not taken");
  // Base + 6 is now behind the link's last L1ID, which the held fragment set
  // and marked, so the slot rules place it
  expect_placed(1, base + 6, base + 6, 1'b0, "next after other");
  check(seq_count("behind marked") == 1, "fragment behind a marked L not placed by the slot rules");
  // The link's own base + 7 then finds its place taken
  check(result_of(1, base + 7) == int'(R_DUP), "second fragment of base + 7 not a duplicate");
  check(closes_of(base + 4) == 0 && closes_of(base + 5) == 0 && closes_of(base + 7) == 1,
        "events around the held fragment");
endtask

// Outside the window: placed at L + 1 with EVMM once the next fragment
// shows no other link following it
task automatic t_seq_outside();
  logic [31:0] base;
  base = 32'h1400_0100;
  stream_with(base, base ^ 32'h0040_0000 + 4);
  drain(20000, 1'b0);
  expect_placed(1, base ^ 32'h0040_0000 + 4, base + 4, 1'b1, "outside");
  check(seq_count("unvote") == 1, "outside fragment not judged by the next one");
  for (int e = 0; e < 10; e++) begin
    check(closes_of(base + e) == 1, $sformatf("event %0d not complete", e));
  end
endtask

// Outside the window with L + 1 outside too: dropped and counted
task automatic t_seq_drop();
  logic [31:0] base;
  base = 32'h1500_0100;
  timeout = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  // Link 1 delivers event 0 and falls silent for two slot counts
  for (int e = 0; e < 2 * Slots + 4; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k != 1 || e == 0) send(k, base + e, cycle + 4 * e + k);
    end
  end
  drain(40000);
  // Its return starts with a fragment outside the window, followed by one
  // that does not follow it
  send(1, 32'h7700_0000, cycle + 2);
  send(1, base + 2 * Slots + 6, cycle + 40);
  for (int k = 0; k < Links; k++) begin
    if (k != 1) send(k, base + 2 * Slots + 4, cycle + 30);
    if (k != 1) send(k, base + 2 * Slots + 5, cycle + 31);
    send(k, base + 2 * Slots + 6, cycle + 45);
  end
  drain(40000);
  check(seq_count("window drop") == 1, "outside fragment not dropped");
  placed_as_none(1, 32'h7700_0000);
  check(closes_of(base + 2 * Slots + 6) == 1, "event after the drop not complete");
endtask

function automatic void placed_as_none(int link, logic [31:0] own);
  longint at;
  bit     evmm;
  placed_as(link, own, at, evmm);
  check(at < 0, $sformatf("fragment %08h of link %0d placed at %0h", own, link, at));
endfunction

// 100 kHz events with the reset timeout. A lost fragment makes link 1 hold
// its next one while the link then pauses; the held fragment joins its
// event at three quarters of the timeout instead of holding it open. A
// damaged one later is placed by the next fragment and never opens the
// event of its damaged L1ID.
task automatic t_seq_aged();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1600_0200;
  timeout = RST_TIMEOUT;
  use_sweep = 1'b1;
  for (int e = 0; e < 6; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k == 1 && e == 2) continue;
      if (k == 1 && e == 3) send(k, base + e, cycle + 4800 * e);
      else if (k == 1 && e > 3) send(k, base + e, cycle + 4800 * e + 80000);
      else send(k, base + e, cycle + 4800 * e + 7 * k);
    end
  end
  drain(300000, 1'b0);
  expect_placed(1, base + 3, base + 3, 1'b0, "aged release");
  check(seq_count("aged release") == 1, "held fragment not released at three quarters");
  record_range(base + 3, 1, complete, with_evmm);
  check(complete == 1, "event of the held fragment timed out");
  record_range(base + 2, 1, complete, with_evmm);
  check(complete == 0 && closes_of(base + 2) == 1, "event of the lost fragment not timed out");

  // A damaged L1ID inside the window at the same rate
  base = base + 16;
  for (int e = 0; e < 8; e++) begin
    for (int k = 0; k < Links; k++) begin
      send(k, (k == 1 && e == 2) ? base + 6 : base + e, cycle + 4800 * e + 7 * k);
    end
  end
  drain(300000, 1'b0);
  expect_placed(1, base + 6, base + 2, 1'b1, "damaged at 100 kHz");
  record_range(base, 8, complete, with_evmm);
  check(complete == 8 && with_evmm == 1, $sformatf(
        "%0d of 8 events complete, %0d with EVMM", complete, with_evmm));
endtask

// Two ECRs with no trigger between them: every link jumps from 0x05000064
// to 0x07000000, and the reference is taken again by the vote
task automatic t_seq_two_ecr();
  int complete;
  int with_evmm;
  int acquired;
  for (int e = 0; e <= 8'h64; e++) send_event(32'h0500_0000 + e, '1, cycle + 2 * e);
  drain(40000, 1'b0);
  check(u_assemble.u_seq.ref_q == 32'h0500_0064, "reference before the ECRs");
  acquired = seq_count("acquired");
  for (int e = 0; e < 3 * Slots / 2; e++) begin
    for (int k = 0; k < Links; k++) send(k, 32'h0700_0000 + e, cycle + (Links + 4) * e + k);
  end
  drain(40000, 1'b0);
  check(seq_count("acquired") == acquired + 1, "reference not taken by the vote");
  record_range(32'h0700_0000, 3 * Slots / 2, complete, with_evmm);
  check(
      complete == 3 * Slots / 2 && with_evmm == 0, $sformatf(
      "after the ECRs %0d of %0d events complete, %0d with EVMM", complete, 3 * Slots / 2, with_evmm
      ));
endtask

// The first fragment after reset of link 0 has a damaged high bit, and sets
// the reference. The other links take it back by the vote.
task automatic t_seq_reset_damage();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1800_0040;
  timeout = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  send(0, base ^ 32'h2000_0000, cycle + 2);
  for (int e = 0; e < 2 * Slots; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k != 0 || e != 0) send(k, base + e, cycle + 20 + (Links + 4) * e + k);
    end
  end
  drain(40000);
  check(seq_count("acquired") == 1, "reference not taken back");
  record_range(base + 1, 2 * Slots - 1, complete, with_evmm);
  check(complete == 2 * Slots - 1 && with_evmm == 0, $sformatf(
        "%0d of %0d events complete, %0d with EVMM", complete, 2 * Slots - 1, with_evmm));
  check(closes_of(base) == 1, "first event not closed");
endtask

// The first fragment after an ECR is lost on link 2
task automatic t_seq_lost_ecr();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  timeout   = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  for (int e = 0; e < 20; e++) send_event(32'h1900_0030 + e, '1, cycle + 4 * e);
  base = 32'h1A00_0000;
  for (int e = 0; e < 20; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k != 2 || e != 0) send(k, base + e, cycle + 100 + 4 * e + k);
    end
  end
  drain(40000);
  expect_placed(2, base + 1, base + 1, 1'b0, "after the lost ECR");
  record_range(base + 1, 19, complete, with_evmm);
  check(complete == 19 && with_evmm == 0, $sformatf(
        "%0d of 19 events complete, %0d with EVMM", complete, with_evmm));
  record_range(base, 1, complete, with_evmm);
  check(complete == 0 && closes_of(base) == 1, "event of the lost fragment");
endtask

// Link 3 is silent for more than the slot count of events
task automatic t_seq_silent();
  logic [31:0] base;
  int          events;
  int          complete;
  int          with_evmm;
  base = 32'h1B00_0010;
  events = 3 * Slots;
  timeout = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  for (int e = 0; e < events; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k != Links - 1 || e < 4 || e >= Slots + 20) send(k, base + e, cycle + 8 * e + k);
    end
  end
  drain(100000);
  record_range(base + Slots + 20, events - Slots - 20, complete, with_evmm);
  check(complete == events - Slots - 20 && with_evmm == 0, $sformatf(
        "%0d of %0d events complete after the silence, %0d with EVMM",
        complete,
        events - Slots - 20,
        with_evmm
        ));
endtask

// Random traffic with low and high L1ID bits corrupted
task automatic t_seq_random(int events);
  timeout = STAMP_W'(Slots + 30 + $urandom_range(0, 40));
  use_sweep = 1'b1;
  p_offer = $urandom_range(50, 100);
  p_close_ready = $urandom_range(40, 100);
  release_delay = $urandom_range(0, 8);
  p_corrupt = 3;
  random_traffic(events, 2 + Slots / 8, Slots / 2, 3, 2, 3, 32'h1C00_0000, events / 2);
  drain(200000);
  check(seq_count("damaged") + seq_count("other") + seq_count("unvote") > 0,
        "no corrupted L1ID judged");
endtask

// Backward damage: link 1's fragment of event 4 carries an L1ID behind its
// last one. It is held, and placed at L + 1 with EVMM once the link's next
// fragment is not L + 1. Then the same with event 5 lost as well.
task automatic t_seq_backward();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1D00_0100;
  stream_with(base, base - 7);
  drain(20000, 1'b0);
  expect_placed(1, base - 7, base + 4, 1'b1, "backward");
  expect_placed(1, base + 5, base + 5, 1'b0, "after the backward one");
  check(seq_count("behind hold") == 1 && seq_count("back") == 1, "backward damage not held");
  record_range(base, 10, complete, with_evmm);
  check(complete == 10 && with_evmm == 1, $sformatf(
        "%0d of 10 events complete, %0d with EVMM", complete, with_evmm));

  base = base + 32'h100;
  fresh('1);
  stream_with(base, base - 2, 1'b1);
  drain(20000, 1'b0);
  expect_placed(1, base - 2, base + 4, 1'b1, "backward before a lost fragment");
  expect_placed(1, base + 6, base + 6, 1'b0, "after the lost fragment");
  check(closes_of(base + 4) == 1 && closes_of(base + 5) == 0 && closes_of(base + 6) == 1,
        "events around the backward fragment");
endtask

// An extra fragment behind L, followed by L + 1, has no event of its link to
// go to. It is dropped and counted, and every undamaged fragment is placed.
task automatic t_seq_back_extra();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1E00_0100;
  for (int e = 0; e < 10; e++) begin
    for (int k = 0; k < Links; k++) begin
      send(k, base + e, cycle + 30 * e + k);
      if (k == 1 && e == 4) send(k, base - 9, cycle + 30 * e + k + 1);
    end
  end
  drain(20000, 1'b0);
  placed_as_none(1, base - 9);
  check(seq_count("back extra") == 1 && seq_count("drop") == 1, "extra fragment not dropped");
  record_range(base, 10, complete, with_evmm);
  check(complete == 10 && with_evmm == 0, $sformatf(
        "%0d of 10 events complete, %0d with EVMM", complete, with_evmm));
endtask

// 100 kHz events with the reset timeout. Link 1's fragment of event 2 is
// damaged backward and the link then pauses. The held fragment is placed at
// L + 1 with EVMM when that event reaches three quarters of its timeout, so
// the event closes complete.
task automatic t_seq_back_aged();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1F00_0200;
  timeout = RST_TIMEOUT;
  use_sweep = 1'b1;
  for (int e = 0; e < 6; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k == 1 && e == 2) send(k, base - 5, cycle + 4800 * e);
      else if (k == 1 && e > 2) send(k, base + e, cycle + 4800 * e + 80000);
      else send(k, base + e, cycle + 4800 * e + 7 * k);
    end
  end
  drain(300000, 1'b0);
  expect_placed(1, base - 5, base + 2, 1'b1, "aged backward release");
  check(seq_count("aged back release") == 1, "held fragment not released at three quarters");
  record_range(base + 2, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 1, "event of the held fragment not complete with EVMM");
  // The link returns after the later events timed out, in sequence
  check(n_result[R_LATE] == 3 && seq_count("behind hold") == 1, $sformatf(
        "%0d late after the pause", n_result[R_LATE]));
endtask

// The first fragments after reset reach the vote 40,000 cycles apart, more
// than a slot count of 480-cycle units at the reduced size and less than the
// reset timeout. The vote is not cut short. Then a lone candidate lapses
// after the timeout and is placed at its own L1ID.
task automatic t_vote_lapse();
  logic   [31:0] base;
  longint        sent;
  longint        at;
  bit            evmm;
  int            complete;
  int            with_evmm;
  base = 32'h2000_0010;
  timeout = RST_TIMEOUT;
  use_sweep = 1'b1;
  for (int e = 0; e < 4; e++) begin
    for (int k = 0; k < Links; k++) send(k, base + e, cycle + 2 + 4 * e + ((k == 0) ? 0 : 40000));
  end
  drain(200000);
  check(seq_count("acquired") == 1 && seq_count("lapse") == 0, $sformatf(
        "vote acquired %0d, lapsed %0d", seq_count("acquired"), seq_count("lapse")));
  record_range(base, 4, complete, with_evmm);
  check(complete == 4 && with_evmm == 0, $sformatf(
        "%0d of 4 events complete, %0d with EVMM", complete, with_evmm));

  timeout = STAMP_W'(8 * Slots + 100);
  reset_dut();
  base = 32'h2100_0020;
  sent = cycle;
  send(0, base, cycle + 1);
  wait_cycles(int'(timeout) + 200);
  check(seq_count("lapse") == 1, "lone candidate did not lapse");
  placed_as(0, base, at, evmm);
  foreach (outcomes[i]) begin
    if (outcomes[i].link == 0 && outcomes[i].own == base) at = outcomes[i].at;
  end
  check(at >= sent + longint'(timeout) && at <= sent + longint'(timeout) + 40, $sformatf(
        "lone candidate placed %0d cycles after it was sent, timeout %0d", at - sent, timeout));
  for (int k = 1; k < Links; k++) send(k, base, cycle + 1);
  drain(20000);
  check(closes_of(base) == 1, "event of the lapsed candidate not closed");
endtask

// A fragment behind L that is the last on its link: nothing resolves it and
// no open slot holds L + 1, so it is dropped once the timeout has passed
// since it was held. It opens no event and L stays.
task automatic t_seq_back_timeout();
  logic [31:0] base;
  base = 32'h2300_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int e = 0; e < 10; e++) send_event(base + e, '1, cycle + 8 * e);
  drain(20000);
  outcomes.delete();

  send(2, base + 3, cycle + 1);
  wait_cycles(int'(timeout) - 40);
  check(seq_count("behind hold") == 1 && seq_count("back drop") == 0,
        "fragment behind L not held, or dropped before the timeout");
  wait_cycles(140);
  check(seq_count("back drop") == 1 && seq_count("aged back release") == 0,
        "fragment behind L not dropped after the timeout");
  drain(20000);
  placed_as_none(2, base + 3);
  check(closes_of(base + 10) == 0, "held fragment opened an event");

  send(2, base + 10, cycle + 1);
  drain(20000, 1'b0);
  expect_placed(2, base + 10, base + 10, 1'b0, "after the drop");
endtask

// Stale copy behind L at a low rate
task automatic t_seq_back_lowrate();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h2300_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int e = 0; e < 10; e++) send_event(base + e, '1, cycle + 8 * e);
  drain(20000);

  send(2, base + 3, cycle + 1);
  wait_cycles(3 * int'(timeout) + 500);
  for (int k = 0; k < Links; k++) send(k, base + 10, cycle + 1 + k);
  drain(20000, 1'b0);

  record_range(base + 10, 1, complete, with_evmm);
  check(closes_of(base + 10) == 1, $sformatf(
        "event %08h left as %0d records", base + 10, closes_of(base + 10)));
  check(complete == 1, $sformatf("event %08h not complete", base + 10));
  check(n_result[R_LATE] == 0, $sformatf("%0d fragments late", n_result[R_LATE]));
endtask

// Stale copy outside the window at a low rate
task automatic t_seq_outside_lowrate();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h2300_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int e = 0; e < 10; e++) send_event(base + e, '1, cycle + 8 * e);
  drain(20000);

  send(2, base - 32'h400, cycle + 1);
  wait_cycles(3 * int'(timeout) + 500);
  for (int k = 0; k < Links; k++) send(k, base + 10, cycle + 1 + k);
  drain(20000, 1'b0);

  record_range(base + 10, 1, complete, with_evmm);
  check(closes_of(base + 10) == 1, $sformatf(
        "event %08h left as %0d records", base + 10, closes_of(base + 10)));
  check(complete == 1, $sformatf("event %08h not complete", base + 10));
  check(n_result[R_LATE] == 0, $sformatf("%0d fragments late", n_result[R_LATE]));
endtask

// Stale copy outside the window followed by L + 1
task automatic t_seq_outside_stale();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1E00_0100;
  for (int e = 0; e < 10; e++) begin
    for (int k = 0; k < Links; k++) begin
      send(k, base + e, cycle + 30 * e + k);
      if (k == 1 && e == 4) send(k, base - 32'h400, cycle + 30 * e + k + 1);
    end
  end
  drain(20000, 1'b0);

  for (int e = 5; e < 10; e++) expect_placed(1, base + e, base + e, 1'b0, "after the stale copy");
  record_range(base, 10, complete, with_evmm);
  check(complete == 10 && with_evmm == 0, $sformatf(
        "%0d of 10 events complete, %0d with EVMM", complete, with_evmm));
endtask

// Link replays its last two fragments
task automatic t_seq_replay_two();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h1E00_0100;
  for (int e = 0; e < 20; e++) begin
    for (int k = 0; k < Links; k++) begin
      send(k, base + e, cycle + 30 * e + k);
      if (k == 1 && e == 4) begin
        send(k, base + 3, cycle + 30 * e + k + 1);
        send(k, base + 4, cycle + 30 * e + k + 2);
      end
    end
  end
  drain(40000, 1'b0);

  for (int e = 5; e < 20; e++) expect_placed(1, base + e, base + e, 1'b0, "after the replay");
  record_range(base, 20, complete, with_evmm);
  check(complete == 20 && with_evmm == 0, $sformatf(
        "%0d of 20 events complete, %0d with EVMM", complete, with_evmm));
endtask

// Links return 256 ECRs later, 16 events behind L
task automatic t_seq_pause256();
  int own_place;
  int shifted;
  for (int n = 0; n < 16; n++) send_event(l1id_of(8'h05, n), '1, cycle + 1 + 20 * n);
  drain(20000, 1'b0);
  outcomes.delete();

  for (int n = 0; n < 60; n++) send_event(l1id_of(8'h05, n), '1, cycle + 1 + 20 * n);
  drain(40000, 1'b0);

  own_place = 0;
  shifted   = 0;
  foreach (outcomes[i]) begin
    if (outcomes[i].link == 0 && outcomes[i].own >= l1id_of(8'h05, 16)) begin
      own_place += int'(outcomes[i].own == outcomes[i].l1id &&
                        outcomes[i].result inside {R_OPEN, R_JOIN});
      shifted += int'(outcomes[i].own != outcomes[i].l1id);
    end
  end
  check(own_place == 44 && shifted == 0, $sformatf(
        "%0d of 44 fragments past the old L1IDs placed at their own, %0d elsewhere",
        own_place,
        shifted
        ));
endtask

// First fragments after reset on sixteen different L1IDs, one event apart.
// They lie within a slot count of one another, so the ninth of them wins the
// vote and no link waits for a lapse.
task automatic t_vote_five();
  logic [31:0] base;
  int          placed;
  int          complete;
  int          with_evmm;
  base = 32'h3000_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int e = 0; e < 40; e++) begin
    for (int k = 0; k < Links; k++) send(k, base + k + e, cycle + 1 + 20 * e + k);
  end
  drain(200000, 1'b0);

  placed = 0;
  foreach (outcomes[i]) placed += int'(outcomes[i].result inside {R_OPEN, R_JOIN});
  check(placed == 40 * Links, $sformatf("%0d of %0d undamaged fragments placed", placed, 40 * Links
        ));
  record_range(base, 40 + Links, complete, with_evmm);
  check(with_evmm == 0, $sformatf("%0d fragments placed with EVMM", with_evmm));
  check(seq_count("window drop") == 0 && seq_count("acquired") == 1 && seq_count("lapse") == 0,
        $sformatf(
        "%0d votes won, %0d candidates lapsed, %0d dropped into WINDOW",
        seq_count(
            "acquired"
        ),
        seq_count(
            "lapse"
        ),
        seq_count(
            "window drop"
        )
        ));
endtask

// First fragments after a reset one event apart per link, with the first
// to arrive damaged far away. The others vote for one another within the
// slot count and win before anything lapses, so only the damaged fragment is
// dropped and no event opens at its L1ID.
task automatic t_vote_staggered();
  logic [31:0] base;
  logic [31:0] bad;
  int          complete;
  int          with_evmm;
  base = 32'h0100_0000;
  bad = (base + 3) ^ 32'h0010_0000;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int k = 0; k < Links; k++) begin
    for (int e = 0; e < 30; e++) begin
      send(k, (k == 3 % Links && e == 0) ? bad : base + k + e,
           cycle + ((k == 3 % Links) ? 1 : 5 * k + 6) + 60 * e);
    end
  end
  drain(200000);
  check(seq_count("acquired") == 1 && seq_count("lapse") == 0 && seq_count("window drop") == 1,
        $sformatf(
        "%0d votes won, %0d lapsed, %0d dropped into WINDOW",
        seq_count(
            "acquired"
        ),
        seq_count(
            "lapse"
        ),
        seq_count(
            "window drop"
        )
        ));
  placed_as_none(3 % Links, bad);
  check(closes_of(bad) == 0, "an event opened at the damaged L1ID");
  // Events from the last link's first L1ID on are on every link
  record_range(base + Links - 1, 31 - Links, complete, with_evmm);
  check(complete == 31 - Links && with_evmm == 0, $sformatf(
        "%0d of %0d events complete, %0d with EVMM", complete, 31 - Links, with_evmm));
endtask

// Half the links deliver an L1ID outside the window and then its next one,
// which waits, while the other half is silent. Disabling the silent links
// makes the held candidates a majority, which the waiting fragments count
// at once, so no event is lost.
task automatic t_vote_masked();
  logic [     31:0] base;
  logic [     31:0] far;
  logic [Links-1:0] all;
  logic [Links-1:0] live;
  int               half;
  int               won;
  all = '1;
  half = Links / 2;
  live = all >> (Links - half);
  base = 32'h0500_0060;
  far = 32'h0700_0000;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  prime(base);
  for (int e = 1; e < 5; e++) send_event(base + e, all, cycle + 10 * e);
  drain(20000);
  won = seq_count("acquired");
  for (int e = 0; e < 3; e++) send_event(far + e, live, cycle + 1 + 10 * e);
  wait_cycles(100);
  check(seq_count("acquired") == won, "vote won by half the links");
  set_link_en(live);
  wait_cycles(200);
  check(seq_count("recount win") == 1 && seq_count("lapse") == 0, $sformatf(
        "%0d votes won by a waiting link's count, %0d lapsed",
        seq_count(
            "recount win"
        ),
        seq_count(
            "lapse"
        )
        ));
  drain(40000);
  for (int k = 0; k < half; k++) expect_placed(k, far, far, 1'b0, "held candidate");
  check(closes_of(far) == 1 && closes_of(far + 2) == 1 && seq_count("window drop") == 0,
        "events after the mask change not closed");
  set_link_en(all);
endtask

// A copy of a held candidate is a duplicate and the candidate stays. It
// never moves the original to L + 1, so no event opens there.
task automatic t_vote_candidate_copy();
  logic [31:0] base;
  logic [31:0] far;
  base = 32'h0500_0080;
  far = 32'h0700_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  prime(base);
  for (int e = 1; e < 4; e++) send_event(base + e, '1, cycle + 10 * e);
  drain(20000);
  send(0, far, cycle + 1);
  send(0, far, cycle + 10);
  for (int k = 1; k < Links; k++) send(k, far, cycle + 200 + 10 * k);
  for (int e = 1; e < 3; e++) send_event(far + e, '1, cycle + 400 + 10 * e);
  drain(40000);
  check(seq_count("candidate copy") == 1 && n_result[R_DUP] == 1, $sformatf(
        "%0d copies of a candidate, %0d duplicates", seq_count("candidate copy"), n_result[R_DUP]));
  check(closes_of(base + 4) == 0, "the candidate's copy opened L + 1");
  expect_placed(0, far, far, 1'b0, "candidate with a copy");
  check(closes_of(far) == 1 && closes_of(far + 2) == 1, "events of the vote not closed");
endtask

// A disabled link's fragment that would be a candidate while G is unset is
// dropped into WINDOW and takes no part in the vote
task automatic t_vote_disabled_first();
  logic [     31:0] base;
  logic [     31:0] bad;
  logic [Links-1:0] all;
  int               complete;
  int               with_evmm;
  all = '1;
  base = 32'h0600_0200;
  bad = base ^ 32'h0080_0000;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  set_link_en(all & ~(Links)'(2));
  wait_cycles(4);
  send(1, bad, cycle + 1);
  wait_cycles(40);
  check(seq_count("window drop") == 1 && seq_count("vote") == 0, "disabled link's fragment voted");
  for (int e = 0; e < 4; e++) send_event(base + e, all & ~(Links)'(2), cycle + 10 + 10 * e);
  drain(40000);
  check(seq_count("acquired") == 1 && closes_of(bad) == 0, "vote not won by the enabled links");
  set_link_en(all);
endtask

// The next fragment of a candidate is the first after an ECR. It waits for
// the vote like candidate plus one, instead of moving the candidate to
// L + 1, and the slower links then win the vote.
task automatic t_vote_ecr_next();
  logic [31:0] base;
  logic [31:0] far;
  int          fast;
  int          won;
  base = 32'h0500_0040;
  far = 32'h0700_0123;
  fast = Links / 2;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  prime(base);
  for (int e = 1; e < 4; e++) send_event(base + e, '1, cycle + 10 * e);
  drain(20000);
  won = seq_count("acquired");
  for (int k = 0; k < Links; k++) begin
    send(k, far, cycle + ((k < fast) ? 1 + 4 * k : 300 + 4 * k));
    send(k, 32'h0800_0000, cycle + ((k < fast) ? 20 + 4 * k : 320 + 4 * k));
  end
  drain(40000);
  check(
      seq_count("acquired") == won + 1 && seq_count("unvote") == 0, $sformatf(
      "%0d votes won, %0d candidates judged again", seq_count("acquired") - won, seq_count("unvote")
      ));
  check(closes_of(base + 4) == 0, "a candidate was moved to L + 1");
  check(closes_of(far) == 1 && closes_of(32'h0800_0000) == 1, "events of the vote not closed");
endtask

// A vote for the real first event is won while damaged candidates are still
// held, one of them a vote of two links, and before the last links have sent
// their first fragment. The damaged candidates are judged again without a
// vote and dropped, and every later event is complete.
task automatic t_vote_forming();
  logic [31:0] base;
  int          damaged;
  int          voters;
  int          complete;
  int          with_evmm;
  base    = 32'h3200_0300;
  damaged = (Links >= 8) ? Links / 4 + 1 : 1;
  voters  = Links / 2 + 1;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int k = 0; k < damaged; k++) begin
    send(k, (k < 2) ? base + 32'h0040_0000 : base + 32'h0010_0000 * (k + 1), cycle + 1 + 2 * k);
  end
  for (int k = damaged; k < Links; k++) begin
    send(k, base, cycle + ((k < damaged + voters) ? 20 + 4 * k : 400 + k));
  end
  for (int e = 1; e < 10; e++) send_event(base + e, '1, cycle + 500 + 20 * e);
  drain(200000);
  check(seq_count("acquired") == 1 && seq_count("lapse") == 0, $sformatf(
        "%0d votes won, %0d lapsed", seq_count("acquired"), seq_count("lapse")));
  check(seq_count("window drop") == damaged, $sformatf(
        "%0d damaged candidates dropped, %0d held", seq_count("window drop"), damaged));
  for (int k = damaged; k < Links; k++) begin
    expect_placed(k, base, base, 1'b0, "first event");
  end
  record_range(base + 1, 9, complete, with_evmm);
  check(complete == 9 && with_evmm == 0, $sformatf(
        "%0d of 9 events complete, %0d with EVMM", complete, with_evmm));
endtask

// A second link enters a candidate for the same L1ID at every cycle around
// the moment the first one lapses. Each lapses on its own, and every
// fragment is placed.
task automatic t_vote_join_lapse();
  logic   [31:0] base;
  longint        at;
  base    = 32'h3300_0100;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int d = -8; d <= 8; d++) begin
    reset_dut();
    base = base + 32'h0000_1000;
    at   = cycle + 10;
    send(0, base, at);
    send(1, base, at + longint'(timeout) + d);
    wait_cycles(int'(timeout) + 60);
    for (int k = 2; k < Links; k++) send(k, base, cycle + 1);
    for (int e = 1; e < 4; e++) send_event(base + e, '1, cycle + 20 * e);
    drain(40000);
    check(closes_of(base) == 1 && closes_of(base + 3) == 1, $sformatf(
          "join %0d cycles from the lapse: events not closed", d));
    expect_placed(0, base, base, 1'b0, "lapsed candidate");
    expect_placed(1, base, base, 1'b0, "joined candidate");
  end
  check(seq_count("lapse") >= 17, $sformatf("%0d lapses", seq_count("lapse")));

  // The joining link completes a majority. In the cycle of the lapse the
  // vote is still won.
  if (Links >= 4) begin
    for (int d = -8; d <= 8; d++) begin
      reset_dut();
      base = base + 32'h0000_1000;
      at   = cycle + 10;
      send(0, base, at);
      send(1, base, at + 1);
      send(2, base, at + longint'(timeout) + d);
      wait_cycles(int'(timeout) + 60);
      for (int k = 3; k < Links; k++) send(k, base, cycle + 1);
      for (int e = 1; e < 4; e++) send_event(base + e, '1, cycle + 20 * e);
      drain(40000);
      for (int k = 0; k < 3; k++) expect_placed(k, base, base, 1'b0, "majority at the lapse");
      check(closes_of(base + 3) == 1, $sformatf("majority %0d cycles from the lapse", d));
    end
    check(seq_count("acquired at lapse") == 1, $sformatf(
          "%0d votes won in the cycle of their lapse", seq_count("acquired at lapse")));
  end
endtask

// The link's own next fragment meets the lapse of its candidate at every
// cycle around it: a copy of the candidate while G is unset, and an
// unrelated next fragment while G is set. The decision of that cycle is made
// with the candidate still held, and the lapse follows it.
task automatic t_vote_lapse_meet();
  logic   [31:0] base;
  logic   [31:0] far;
  longint        at;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  base = 32'h3700_0100;
  for (int d = -6; d <= 6; d++) begin
    reset_dut();
    base = base + 32'h0000_1000;
    at   = cycle + 10;
    send(0, base, at);
    send(0, base, at + longint'(timeout) + d);
    wait_cycles(int'(timeout) + 60);
    for (int k = 1; k < Links; k++) send(k, base, cycle + 1);
    drain(40000);
    check(closes_of(base) == 1, $sformatf("copy %0d cycles from the lapse: event not closed", d));
  end
  for (int d = -6; d <= 6; d++) begin
    reset_dut();
    base = base + 32'h0000_1000;
    far  = base + 32'h0010_0000;
    prime(base);
    for (int e = 1; e < 4; e++) send_event(base + e, '1, cycle + 10 * e);
    drain(20000);
    at = cycle + 10;
    send(0, far, at);
    send(0, base + 4, at + longint'(timeout) + d);
    for (int k = 1; k < Links; k++) send(k, base + 4, at + longint'(timeout) + 40);
    drain(40000);
    check(closes_of(base + 4) == 1 && closes_of(far) == 0, $sformatf(
          "next fragment %0d cycles from the lapse: events wrong", d));
  end
  check(seq_count("candidate copy") > 0 && seq_count("unvote") > 0, "no decision met a lapse");
endtask

// A reset in the middle of a vote discards its candidates, and the first
// fragments after it vote afresh
task automatic t_vote_reset_mid();
  logic [31:0] base;
  int          complete;
  int          with_evmm;
  base = 32'h3400_0200;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;
  for (int k = 0; k < Links / 2; k++) send(k, base, cycle + 1 + 3 * k);
  for (int k = Links / 2; k < Links; k++) send(k, base + 32'h0001_0000 + k, cycle + 2 + 3 * k);
  wait_cycles(3 * Links + 40);
  check(seq_count("vote") == Links && seq_count("acquired") == 0, "candidates not held");
  reset_dut();
  base = base + 32'h0010_0000;
  for (int e = 0; e < 8; e++) send_event(base + e, '1, cycle + 1 + 12 * e);
  drain(40000);
  check(seq_count("acquired") == 1 && seq_count("lapse") == 0, $sformatf(
        "%0d votes won after the reset, %0d lapsed", seq_count("acquired"), seq_count("lapse")));
  record_range(base, 8, complete, with_evmm);
  check(complete == 8 && with_evmm == 0, $sformatf(
        "%0d of 8 events complete after the reset, %0d with EVMM", complete, with_evmm));
endtask

// Enable changes during a vote. A disabled link keeps its candidate without
// counting and is judged at the won L1ID with the winners, where it joins or,
// once the enabled links have completed the event, is late. A majority reached only by
// disabling links is won by the next candidate. A vote whose majority comes
// only from a change of the enables lapses.
task automatic t_vote_enable();
  logic [     31:0] base;
  logic [Links-1:0] all;
  int               half;
  all = '1;
  half = Links / 2;
  timeout = STAMP_W'(8 * Slots + 100);
  use_sweep = 1'b1;

  // Half the links vote, the last of them is disabled, and one more link
  // enables the majority of the others
  base = 32'h3500_0100;
  for (int k = 0; k < half; k++) send(k, base, cycle + 1 + 3 * k);
  wait_cycles(3 * half + 40);
  set_link_en(all & ~((Links)'(1) << (half - 1)) & ~((Links)'(1) << (Links - 1)));
  wait_cycles(4);
  check(seq_count("acquired") == 0, "vote won by a change of the enables alone");
  send(half, base, cycle + 1);
  wait_cycles(40);
  check(seq_count("acquired") == (Links > 2 ? 1 : 0), $sformatf(
        "%0d votes won after the next candidate", seq_count("acquired")));
  set_link_en(all);
  for (int k = half + 1; k < Links; k++) send(k, base, cycle + 1);
  for (int e = 1; e < 4; e++) send_event(base + e, all, cycle + 20 * e);
  drain(40000);
  check(result_of(half - 1, base) inside {R_JOIN, R_LATE} && seq_count("window drop") == 0,
        $sformatf("disabled voter judged as %0d", result_of(half - 1, base)));
  check(closes_of(base + 3) == 1, "events after the vote not closed");

  // Half the links vote and the other half is disabled: no entry follows,
  // so the vote lapses and its fragments are placed
  reset_dut();
  base = 32'h3600_0100;
  for (int k = 0; k < half; k++) send(k, base, cycle + 1 + 3 * k);
  wait_cycles(3 * half + 40);
  set_link_en(all >> (Links - half));
  wait_cycles(int'(timeout) + 100);
  check(seq_count("acquired") == (Links > 2 ? 1 : 0), "vote won without a new candidate");
  for (int k = 0; k < half; k++) expect_placed(k, base, base, 1'b0, "lapsed vote");
  set_link_en(all);
  drain(40000);
endtask

// First fragments drawn from a few L1IDs near and far, with enable changes
// and resets in between, against the model
task automatic t_vote_random(int rounds);
  logic [31:0] base;
  logic [31:0] pick[4];
  logic [Links-1:0] all;
  all = '1;
  timeout = STAMP_W'(4 * Slots + $urandom_range(0, 200));
  use_sweep = 1'b1;
  p_offer = $urandom_range(60, 100);
  for (int r = 0; r < rounds; r++) begin
    reset_dut();
    base = $urandom;
    pick[0] = base;
    pick[1] = base + 1;
    pick[2] = base + 32'h0000_8000;
    pick[3] = $urandom;
    for (int k = 0; k < Links; k++) begin
      logic [31:0] first;
      first = pick[$urandom_range(0, 3)];
      if ($urandom_range(0, 3) != 0) first = pick[0];
      send(k, first, cycle + 1 + $urandom_range(0, 60));
      for (int e = 1; e < 6; e++) send(k, base + e, cycle + 80 + 16 * e + $urandom_range(0, 8));
    end
    if ($urandom_range(0, 2) == 0) begin
      wait_cycles($urandom_range(10, 70));
      set_link_en(all & ~((Links)'(1) << $urandom_range(0, Links - 1)));
      wait_cycles($urandom_range(2, 40));
      set_link_en(all);
    end
    drain(200000);
  end
  check(seq_count("vote") > 0, "no candidate entered");
endtask

// Runs at ECR 0x05, 0x85, 0x4D and 0x4C with nothing between them, so each
// run starts 128, 200 and 255 ECRs after the last. Released tags of the run
// before lie in the next-ECR part of the window after the last pause, and the
// vote frees them.
task automatic t_idle_gap_runs();
  int ecrs[4] = '{8'h05, 8'h85, 8'h4D, 8'h4C};
  foreach (ecrs[r]) begin
    for (int n = 0; n < Slots; n++) begin
      for (int k = 0; k < Links; k++) send(k, l1id_of(ecrs[r], n), cycle + 2 * n + 30 * k);
    end
    drain(40000);
    check(count_results(R_OPEN, l1id_of(ecrs[r], 0), l1id_of(ecrs[r], Slots - 1)) == Slots,
          $sformatf(
          "%0d of %0d events of ECR 0x%02h opened",
          count_results(
              R_OPEN, l1id_of(ecrs[r], 0), l1id_of(ecrs[r], Slots - 1)
          ),
          Slots,
          ecrs[r]
          ));
  end
  check(n_result[R_LATE] == 0, $sformatf("%0d fragments late", n_result[R_LATE]));
endtask

// A link enabled again is fresh, so its L is stale. A damaged fragment from
// outside the window is dropped instead of taking L + 1 from the undamaged
// fragment that follows.
task automatic t_seq_fresh_outside();
  logic [31:0] base;
  logic [31:0] bad;
  int          complete;
  int          with_evmm;
  base = 32'h2400_0100;
  bad  = (base + 10) ^ 32'h0080_0000;
  for (int e = 0; e < 10; e++) send_event(base + e, '1, cycle + 8 * e);
  drain(20000, 1'b0);
  fresh((Links)'(1) << (Links - 1));
  send(Links - 1, bad, cycle + 1);
  for (int e = 10; e < 12; e++) send_event(base + e, '1, cycle + 40 + 8 * e);
  drain(20000, 1'b0);
  placed_as_none(Links - 1, bad);
  check(seq_count("unvote") == 1 && seq_count("window drop") == 1,
        "damaged fragment of a fresh link not dropped");
  expect_placed(Links - 1, base + 10, base + 10, 1'b0, "after the drop on a fresh link");
  record_range(base + 10, 2, complete, with_evmm);
  check(complete == 2 && with_evmm == 0 && n_result[R_DUP] == 0, $sformatf(
        "%0d of 2 events complete, %0d with EVMM, %0d duplicates",
        complete,
        with_evmm,
        n_result[R_DUP]
        ));
endtask

// No fragment at all between ECR 5 and ECR 0x91, on every link. The links
// take the reference back by the vote and every event of ECR 0x91 opens.
task automatic t_idle_gap_all();
  for (int n = 0; n < Slots; n++) send_event(l1id_of(8'h05, n), '1, cycle + n);
  drain(20000);
  for (int n = 0; n < Slots; n++) begin
    for (int k = 0; k < Links; k++) send(k, l1id_of(8'h91, n), cycle + 2 * n + 40 * k);
  end
  drain(40000);
  check(seq_count("acquired") == 2, $sformatf("%0d votes acquired", seq_count("acquired")));
  check(count_results(R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)) == Slots, $sformatf(
        "%0d of %0d events of ECR 0x91 opened after an idle gap",
        count_results(
            R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)
        ),
        Slots
        ));
  check(n_result[R_LATE] == 0, $sformatf("%0d fragments late", n_result[R_LATE]));
endtask

// A copy of a link's last L1ID is a duplicate in every slot state, here
// after its event timed out. The missing link's fragment for that event, one
// past its L, is late.
task automatic t_dup_closed();
  logic [31:0] id;
  id = 32'h2200_0040;
  timeout = STAMP_W'(2 * Slots + 40);
  use_sweep = 1'b1;
  prime(id - 1);
  for (int k = 0; k < Links - 1; k++) send(k, id, cycle + 1 + k);
  wait_closed(id, 4 * Slots + 200);
  wait_cycles(40);
  check(closes_of(id) == 1, "event did not time out");
  send(0, id, cycle + 1);
  send(Links - 1, id, cycle + 1);
  drain(20000);
  check(result_of(0, id) == int'(R_DUP), "copy after the timeout is not a duplicate");
  check(result_of(Links - 1, id) == int'(R_LATE), "fragment after the timeout is not late");
  check(n_result[R_DUP] == 1 && n_result[R_LATE] == 1, $sformatf(
        "%0d duplicates, %0d late", n_result[R_DUP], n_result[R_LATE]));
endtask

// The last link places two events ahead of G by damage, without moving G,
// and both time out alone. A majority of the links then votes for an L1ID
// outside the window whose own window holds those events. A copy of the
// first event on the last link, decided one, two or three cycles after the
// deciding vote or long after it, is late, and the event leaves as one
// record.
task automatic t_vote_keep();
  logic   [31:0] base;
  logic   [31:0] near;
  logic   [31:0] vote;
  longint        at;
  int            odd;
  int            votes;
  int            marked;
  int            reached;
  base = 32'h2600_0100;
  near = base + 10 + Slots / 2 + 10;
  vote = base + 10 + Slots + 6;
  odd = Links - 1;
  timeout = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  pick_oldest = 1'b1;
  for (int gap = 0; gap <= 3; gap++) begin
    if (gap > 0) reset_dut();
    prime(base);
    for (int e = 1; e <= 10; e++) send_event(base + e, '1, cycle + 8 * e);
    drain(20000, 1'b0);

    // Each held fragment is resolved by one that is neither its successor
    // nor L + 2, so it is placed at its own L1ID with EVMM. The copy of the
    // second one is a duplicate and leaves the link with nothing held.
    send(odd, near, cycle + 1);
    send(odd, near + 5, cycle + 20);
    send(odd, near + 5, cycle + 40);
    wait_closed(near + 5, 6 * Slots + 400);
    drain(20000, 1'b0);
    check(closes_of(near) == 1 && closes_of(near + 5) == 1 && u_assemble.u_seq.ref_q == base + 10,
          $sformatf(
          "events %08h and %08h closed %0d and %0d times, reference %08h",
          near,
          near + 5,
          closes_of(
              near
          ),
          closes_of(
              near + 5
          ),
          u_assemble.u_seq.ref_q
          ));

    votes  = seq_count("acquired");
    marked = seq_count("behind marked");
    at     = cycle + 20;
    for (int k = 0; k <= Links / 2; k++) send(k, vote, at + 4 * k);
    if (gap == 0) begin
      drain(20000, 1'b0);
      send(odd, near, cycle + 1);
    end else begin
      send(odd, near, at + 4 * (Links / 2) + gap);
    end
    reached = 0;
    while (!links_idle() || !model_quiet()) begin
      @(negedge clk);
      reached += int'(u_assemble.clear_q && u_assemble.is_commit &&
                      (u_assemble.d_q.link == odd) &&
                      (u_assemble.d_state_q == lrb_assemble_pkg::SLOT_RELEASED));
      if (cycle - at > 20000) break;
    end
    drain(20000);
    check(seq_count("acquired") == votes + 1, $sformatf(
          "%0d votes acquired", seq_count("acquired") - votes));
    check(seq_count("behind marked") == marked + 1,
          "copy not judged by the slot rules at its own L1ID");
    if (gap == 1) check(reached == 1, "copy not decided in the cycle after the vote");
    check(result_of(odd, near) == int'(R_LATE), $sformatf(
          "copy of the emitted event %08h, %0d cycles after the vote, is %0d, not late",
          near,
          gap,
          result_of(
              odd, near
          )
          ));
    check(closes_of(near) == 1, $sformatf("event %08h left as %0d records", near, closes_of(near)));
  end
endtask

// A run at ECR 0x4D leaves every slot released, and a majority of the links
// then takes the reference at 0x4C000000, 255 ECRs later. The last link lost
// that event, and its next fragment is decided one, two or three cycles after
// the deciding vote. Its slot holds a tag of ECR 0x4D, in the next-ECR part
// of the new window, and the vote frees it.
task automatic t_vote_cycle();
  logic   [31:0] vote;
  longint        at;
  int            odd;
  int            reached;
  vote = l1id_of(8'h4C, 0);
  odd = Links - 1;
  timeout = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;
  pick_oldest = 1'b1;
  for (int gap = 1; gap <= 3; gap++) begin
    if (gap > 1) reset_dut();
    for (int n = 0; n < Slots; n++) begin
      for (int k = 0; k < Links; k++) send(k, l1id_of(8'h4D, n), cycle + 2 * n + 4 * k);
    end
    drain(40000);

    // Commits are taken in not-before order, one per cycle
    at = cycle + 20;
    for (int k = 0; k <= Links / 2; k++) send(k, vote, at + 4 * k);
    send(odd, vote + 1, at + 4 * (Links / 2) + gap);
    reached = 0;
    while (!links_idle() || !model_quiet()) begin
      @(negedge clk);
      reached += int'(u_assemble.clear_q && u_assemble.is_commit &&
                      (u_assemble.d_q.link == odd) &&
                      (u_assemble.d_state_q == lrb_assemble_pkg::SLOT_RELEASED));
      if (cycle - at > 20000) break;
    end
    drain(20000);
    check(seq_count("acquired") == 2 * gap, $sformatf(
          "%0d votes acquired by run %0d", seq_count("acquired"), gap));
    if (gap == 1) check(reached == 1, "no commit decided in the cycle after the vote");
    check(result_of(odd, vote + 1) == int'(R_OPEN), $sformatf(
          "fragment %0d cycles after the vote is %0d, not opened", gap, result_of(odd, vote + 1)));
    check(n_result[R_LATE] == 0, $sformatf("%0d fragments late", n_result[R_LATE]));
  end
endtask

// Complete events from every link in random order
task automatic t_basic();
  logic [31:0] base;
  int          events;
  base   = 32'h0100_0000;
  events = 3 * Slots;
  for (int e = 0; e < events; e++) begin
    send_event(base + e, '1, cycle + 2 * e);
  end
  drain();
  check(
      n_result[R_OPEN] == events && n_result[R_JOIN] == events * (Links - 1) &&
          n_result[R_LATE] == 0 && n_result[R_DUP] == 0,
      $sformatf("basic outcomes open %0d join %0d", n_result[R_OPEN], n_result[R_JOIN]));
  check(closes.size() == events, $sformatf("%0d records for %0d events", closes.size(), events));
  foreach (closes[i]) begin
    check(closes[i].close.present == MAX_LINKS'({Links{1'b1}}) && !closes[i].close.tout,
          "basic record not complete");
  end
endtask

// A commit and a close request meeting one slot at every offset
task automatic t_close_meet();
  logic   [31:0] id;
  longint        c0;
  int            variant;
  id = 32'h0200_0010;
  prime(id - 1);
  for (int v = 0; v < 3; v++) begin
    for (int off = -3; off <= 3; off++) begin
      variant = v;
      // Links 0 and 1 open the event; the last link either joins or completes
      send(0, id, cycle + 1);
      if (variant != 0) send(1, id, cycle + 1);
      if (variant != 0) send(2, id, cycle + 1);
      drain(2000, 1'b0);
      c0 = cycle + 10;
      send(Links - 1, id, c0);
      plan_close(c0 + off, slot_of(id), variant != 2);
      wait_cycles(20);
      drain(2000, 1'b0);
      if (off <= 0) begin
        check(result_of(Links - 1, id) == int'(R_LATE), $sformatf(
              "variant %0d offset %0d: commit after the close is not late", variant, off));
      end else begin
        check(result_of(Links - 1, id) == int'(R_JOIN), $sformatf(
              "variant %0d offset %0d: commit before the close did not join", variant, off));
      end
      check(closes_of(id) == 1, $sformatf(
            "variant %0d offset %0d: %0d records", variant, off, closes_of(id)));
      // A second commit for the closed event is late, or a duplicate if it
      // repeats the link's last L1ID
      send(1, id, cycle + 1);
      drain(2000, 1'b0);
      check(result_of(1, id) == int'((variant == 0) ? R_LATE : R_DUP), $sformatf(
            "variant %0d: commit after the record is neither late nor a duplicate", variant));
      id = id + 1;
    end
  end
endtask

// Back-to-back decisions on one slot through every forwarding distance
task automatic t_forward();
  logic [31:0] id;
  id = 32'h0300_0004;
  prime(id - 1);
  for (int gap = 0; gap < 4; gap++) begin
    for (int k = 0; k < Links; k++) send(k, id, cycle + 2 + k * (gap + 1));
    drain(2000, 1'b0);
    check(closes_of(id) == 1 && result_of(0, id) == int'(R_OPEN), $sformatf(
          "gap %0d: event not built", gap));
    id = id + 1;
  end

  // Every link waits on a queued slot and all retry when it is released.
  // The event after it brings the reference close enough to take the
  // waiting L1ID in the window.
  hold_records = 1'b1;
  for (int k = 0; k < Links; k++) send(k, id, cycle + 2);
  for (int k = 0; k < Links; k++) send(k, id + 1, cycle + 3);
  wait_cycles(30);
  fresh('1);
  for (int k = 0; k < Links; k++) send(k, id + 32'(Slots), cycle + 2 + k);
  for (int k = 0; k < Links; k++) wait_parked(k);
  check(closes_of(id + 32'(Slots)) == 0, "event opened over a queued slot");
  hold_records = 1'b0;
  drain(2000, 1'b0);
  check(closes_of(id + 32'(Slots)) == 1 && result_of(0, id + 32'(Slots)) >= 0,
        "waiting event not built after the release");
  for (int k = 0; k < Links; k++) begin
    check(result_of(k, id + 32'(Slots)) inside {int'(R_OPEN), int'(R_JOIN)}, $sformatf(
          "link %0d not placed after the release", k));
  end

  // A late fragment right behind the opening of its slot by a newer event,
  // equal to the tag before, on two links. Links 1 and 2 skipped that tag,
  // so their fragments are in sequence. A fragment between the two tags
  // cannot reach the slot rules, because the window holds only one of them.
  for (int d = 1; d <= 4; d++) begin
    logic [31:0] t0;
    t0 = id + 32'(8 * d);
    reset_dut();
    prime(t0 - 4);
    send(1, t0 - 1, cycle + 2);
    send(2, t0 - 1, cycle + 2);
    send(0, t0, cycle + 3);
    send(3, t0, cycle + 3);
    send(0, t0 + 1, cycle + 4);
    send(3, t0 + 1, cycle + 4);
    drain(2000, 1'b0);
    for (int e = -1; e <= 1; e++) plan_close(cycle + 2 + e, slot_of(t0 + e));
    drain(2000, 1'b0);
    fresh(1);
    send(0, t0 + 32'(Slots), cycle + 4);
    send(1, t0, cycle + 4 + d);
    send(2, t0, cycle + 5 + d);
    drain(2000, 1'b0);
    check(result_of(0, t0 + 32'(Slots)) == int'(R_OPEN) && result_of(1, t0
          ) == int'(R_LATE) && result_of(2, t0) == int'(R_LATE), $sformatf(
          "distance %0d: fragment behind a newer opening not late", d));
    plan_close(cycle + 2, slot_of(t0));
    drain(2000, 1'b0);
  end
  id = id + 32'(8 * 5);

  // An opening behind the oldest, right behind a placement that makes it far
  // from the newest L1ID, directly or with a placement of an older L1ID
  // between the two
  for (int d = 1; d <= 4; d++) begin
    // Link 2 is one event behind, so its next fragment is in sequence
    restart(id - 8);
    send(2, id - 3, cycle + 2);
    drain(2000, 1'b0);
    plan_close(cycle + 2, slot_of(id - 3));
    drain(2000, 1'b0);
    send(0, id, cycle + 2);
    drain(2000, 1'b0);
    send(1, id + 32'(Slots) - 1, cycle + 4);
    if (d > 1) send(3, id + 1, cycle + 5);
    send(2, id - 2, cycle + 4 + d);
    drain(2000, 1'b0);
    check(result_of(2, id - 2) == int'(R_LATE), $sformatf(
          "distance %0d: opening far behind the newest L1ID not late", d));
    plan_close(cycle + 2, slot_of(id));
    if (d > 1) plan_close(cycle + 3, slot_of(id + 1));
    plan_close(cycle + 4, slot_of(id + 32'(Slots) - 1));
    drain(2000, 1'b0);
    id = id + 32'(Slots) + 3;
  end

  // A close request right behind the opening of its slot
  restart(id - 1);
  for (int d = 1; d <= 4; d++) begin
    send(0, id, cycle + 2);
    plan_close(cycle + 2 + d, slot_of(id));
    drain(2000, 1'b0);
    check(closes_of(id) == 1, $sformatf("distance %0d: no record after the opening", d));
    id = id + 1;
  end

  // A close request right behind each of the four joins
  id = id + 2 * Slots + 1;
  restart(id - 1);
  for (int d = 0; d < 4; d++) begin
    send(0, id, cycle + 2);
    drain(2000, 1'b0);
    send(1, id, cycle + 4);
    plan_close(cycle + 4 + d, slot_of(id));
    drain(2000, 1'b0);
    check(closes_of(id) == 1, $sformatf("distance %0d: %0d records", d, closes_of(id)));
    id = id + 1;
  end
endtask

// Minimum fragments back to back on every link while slots time out
task automatic t_min_frag();
  int events;
  int tout_closes;
  events = (Slots > 64) ? 300 : 4 * Slots;
  timeout = STAMP_W'(Slots + 40);
  use_sweep = 1'b1;
  release_delay = 3;
  pick_oldest = 1'b1;
  for (int k = 0; k < Links - 1; k++) begin
    for (int e = 0; e < events; e++) begin
      send(k, 32'h0400_0000 + e, cycle + 7 * e + (k % 7));
    end
  end
  // Every third event is complete
  for (int e = 0; e < events; e += 3) begin
    send(Links - 1, 32'h0400_0000 + e, cycle + 7 * e);
  end
  // The commit port is busy in every cycle that no close request takes
  while (!links_idle()) begin
    int waiting;
    @(negedge clk);
    waiting = 0;
    for (int k = 0; k < Links; k++) waiting += int'(link_q[k].size() > 1);
    if (waiting >= 5 && !tclose_valid && !release_valid && !u_assemble.retry_valid &&
        !u_assemble.held_valid) begin
      check(commit_valid && commit_ready, "commit port idle under full load");
    end
  end
  drain(200000);
  tout_closes = 0;
  foreach (closes[i]) tout_closes += int'(closes[i].close.tout);
  check(closes.size() == events, $sformatf("%0d records for %0d events", closes.size(), events));
  check(tout_closes == events - (events + 2) / 3, $sformatf("%0d records on time", tout_closes));
endtask

// L1IDs across the 32-bit wrap
task automatic t_wrap();
  logic [31:0] base;
  timeout = STAMP_W'(2 * Slots + 50);
  use_sweep = 1'b1;
  base = 32'hFFFF_FFFF - 32'(Slots / 2);
  random_traffic(Slots, 4, 6, 10, 5, 5, base);
  drain(100000);
  check(count_results(R_OPEN, base, base + 32'(Slots)) > Slots / 2, "too few events opened");
  check(count_results(R_OPEN, 32'h0000_0000, 32'h0000_0000 + 32'(Slots)) > 0,
        "no event opened past the wrap");
  // Late fragments for events before the wrap, each on a fresh link so that
  // it reaches the slot rules
  for (int e = 1; e <= 4; e++) begin
    fresh(1);
    send(0, 32'hFFFF_FFFF - 32'(e), cycle + 2);
    drain(10000);
  end
  for (int e = 1; e <= 4; e++) begin
    check(result_of(0, 32'hFFFF_FFFF - 32'(e)) == int'(R_LATE),
          "fragment before the wrap not late");
  end
endtask

// Released tags left behind for more than 128 ECRs
task automatic t_ecr128();
  logic [Links-1:0] two;
  two = (Links)'(3);
  set_link_en(two);
  for (int n = 0; n < Slots; n++) send_event(l1id_of(8'h05, n), two, cycle + n);
  drain(20000);
  for (int ecr = 8'h06; ecr < 8'h91; ecr++) begin
    for (int n = 0; n < 10; n++) send_event(l1id_of(ecr, n), two);
  end
  drain(100000);
  for (int n = 0; n < Slots; n++) send_event(l1id_of(8'h91, n), two, cycle + n);
  drain(20000);
  check(count_results(R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)) == Slots, $sformatf(
        "%0d of %0d events of ECR 0x91 opened",
        count_results(
            R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)
        ),
        Slots
        ));
  check(count_results(R_LATE, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)) == 0,
        "fragments of ECR 0x91 taken as late");
endtask

// Duplicates by the present bit, and after the close
task automatic t_dup();
  logic  [31:0] id;
  desc_t        d;
  id = 32'h0500_0020;
  prime(id - 1);
  send(0, id, cycle + 1);
  send(0, id, cycle + 3);
  d = random_desc();
  d.pages = '0;
  d.words = '0;
  send_desc(0, id, d, cycle + 5);
  send(1, id, cycle + 7);
  send(1, id, cycle + 8);
  drain(2000, 1'b0);
  check(n_result[R_DUP] == 3, $sformatf("%0d duplicates", n_result[R_DUP]));
  for (int k = 2; k < Links; k++) send(k, id, cycle + 1);
  send(2, id, cycle + 20);
  drain(2000);
  check(result_of(2, id) == int'(R_DUP), "copy after the record is not a duplicate");
  // A copy while the slot is queued and after the release
  hold_records = 1'b1;
  id = id + 1;
  send_event(id, '1, cycle + 1);
  wait_cycles(30);
  send(0, id, cycle + 1);
  wait_decided(0);
  check(result_of(0, id) == int'(R_DUP), "copy for a queued slot is not a duplicate");
  hold_records = 1'b0;
  drain(2000);
  send(1, id, cycle + 1);
  drain(2000);
  check(result_of(1, id) == int'(R_DUP), "copy for a released slot is not a duplicate");
  // A copy after the slot has been taken by a newer event
  for (int k = 1; k < Links; k++) send(k, id + 32'(Slots), cycle + 1);
  drain(2000, 1'b0);
  check(count_results(R_OPEN, id + 32'(Slots), id + 32'(Slots)) == 1, "newer event did not open");
  send(0, id, cycle + 1);
  drain(2000, 1'b0);
  check(result_of(0, id) == int'(R_DUP), "copy behind a newer tag is not a duplicate");
  check(n_result[R_LATE] == 0, $sformatf("%0d copies counted as late", n_result[R_LATE]));
endtask

// Fragments for events that just timed out
task automatic t_late();
  logic [31:0] id;
  timeout = STAMP_W'(Slots + 20);
  use_sweep = 1'b1;
  id = 32'h0600_0000;
  for (int e = 0; e < 12; e++) begin
    for (int k = 0; k < Links - 1; k++) send(k, id + e, cycle + 3 * e);
  end
  // The last link follows each close within a few cycles
  for (int e = 0; e < 12; e++) begin
    longint start;
    start = cycle;
    while (closes_of(id + e) == 0 && cycle - start < 5000) @(negedge clk);
    check(closes_of(id + e) == 1, "event did not time out");
    send(Links - 1, id + e, cycle + (e % 4));
  end
  drain(20000);
  for (int e = 0; e < 12; e++) begin
    check(result_of(Links - 1, id + e) == int'(R_LATE), $sformatf(
          "fragment after the timeout of %08h not late", id + e));
    check(count_results(R_OPEN, id + e, id + e) == 1, "late fragment opened a slot");
  end
  // Behind a newer tag in the same slot
  send_event(id + 32'(Slots), '1, cycle + 1);
  drain(5000);
  send(0, id, cycle + 1);
  drain(5000);
  check(result_of(0, id) == int'(R_LATE), "fragment behind a newer tag not late");
endtask

// Waits on a slot and on the window while other links keep moving
task automatic t_wait();
  logic [31:0] id;
  int          placed_before;
  bit          blocked;
  id = 32'h0700_0008;
  prime(id - 1);
  // Links 0 and 1 open the event, link 0 then sends one a slot count ahead
  send(0, id, cycle + 1);
  send(1, id, cycle + 2);
  send(1, id + 1, cycle + 3);
  drain(2000, 1'b0);
  fresh(1);
  send(0, id + 32'(Slots), cycle + 1);
  wait_parked(0);
  placed_before = n_result[R_OPEN] + n_result[R_JOIN];
  for (int e = 1; e <= 5; e++) begin
    for (int k = 1; k < Links; k++) if (k > 1 || e > 1) send(k, id + e, cycle + e);
  end
  blocked = 1'b1;
  while (!links_idle()) begin
    @(negedge clk);
    blocked &= commit_block[0];
  end
  wait_cycles(10);
  check(blocked && m_parked[0], "waiting link unblocked early");
  check(n_result[R_OPEN] + n_result[R_JOIN] == placed_before + 5 * (Links - 1) - 1,
        "other links stopped behind the waiting one");
  // Behind their own L the other links' fragments would be damage
  fresh((Links)'('1) << 2);
  for (int k = 2; k < Links; k++) send(k, id, cycle + 1);
  drain(2000, 1'b0);
  check(result_of(0, id + 32'(Slots)) == int'(R_OPEN), "waiting fragment not placed after release");

  // Window: events id+1 to id+5 and id+Slots are open, so the oldest is
  // id+1 and a free slot a slot count past it waits
  fresh(4);
  send(2, id + 32'(Slots) + 10, cycle + 1);
  wait_parked(2);
  wait_cycles(20);
  check(m_parked[2], "fragment past the window placed");
  for (int e = 1; e <= 5; e++) plan_close(cycle + 2 + 3 * e, slot_of(id + e));
  drain(5000, 1'b0);
  check(result_of(2, id + 32'(Slots) + 10) == int'(R_OPEN), "window wait not retried");
endtask

// A window wait decided while the oldest slot closes is retried at once
task automatic t_wait_move();
  logic [31:0] id;
  id = 32'h0710_0000;
  for (int off = -3; off <= 4; off++) begin
    longint c0;
    restart(id - 1);
    send(0, id, cycle + 1);
    send(1, id + 2, cycle + 1);
    drain(2000, 1'b0);
    c0 = cycle + 6;
    send(2, id + 32'(Slots) + 1, c0);
    plan_close(c0 + off, slot_of(id));
    wait_cycles(60);
    check(result_of(2, id + 32'(Slots) + 1) == int'(R_OPEN), $sformatf(
          "offset %0d: window wait not retried after the oldest moved", off));
    plan_close(cycle + 2, slot_of(id + 2));
    plan_close(cycle + 3, slot_of(id + 32'(Slots) + 1));
    drain(2000, 1'b0);
    id = id + 32'(2 * Slots) + 5;
  end
endtask

// Released tags freed by the background pass
// Every slot released in ECR 5, then no fragment at all until ECR 0x91. The
// specification expects every event of ECR 0x91 to open.
task automatic t_idle_gap();
  logic [Links-1:0] one;
  one = (Links)'(1);
  set_link_en(one);
  for (int n = 0; n < Slots; n++) send(0, l1id_of(8'h05, n), cycle + n);
  drain(20000);
  for (int n = 0; n < Slots; n++) send(0, l1id_of(8'h91, n), cycle + n);
  drain(20000);
  check(count_results(R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)) == Slots, $sformatf(
        "%0d of %0d events of ECR 0x91 opened after an idle gap",
        count_results(
            R_OPEN, l1id_of(8'h91, 0), l1id_of(8'h91, Slots - 1)
        ),
        Slots
        ));
endtask

// A released tag outside the window is free, whichever way the serial
// compare sees it. The reference moves on by ECR steps or by the vote of the
// only enabled link, 64 or 140 ECRs, and the fragments that open may follow
// the last step at once. A released tag inside the window still makes its
// own L1ID late.
task automatic t_stale();
  logic [Links-1:0] one;
  one = (Links)'(1);
  for (int round = 0; round < 8; round++) begin
    int          base;
    int          jump;
    bit          by_vote;
    logic [31:0] first;
    logic [31:0] second;
    base    = round[0] ? 8'hA0 : 8'h05;
    jump    = round[1] ? 8'h8C : 8'h40;
    by_vote = round[2];
    reset_dut();
    set_link_en(one);
    for (int n = 0; n < Slots; n++) send(0, l1id_of(base, n), cycle + n);
    drain(20000);
    if (!by_vote) begin
      for (int ecr = 1; ecr <= jump; ecr++) send(0, l1id_of(base + ecr, 0), cycle + 1);
      if (round[0]) drain(20000);
    end
    first  = l1id_of(base + jump, 1);
    second = l1id_of(base + jump, 2);
    send(0, first, cycle + 1);
    send(0, second, cycle + 2);
    drain(20000);
    check(result_of(0, first) == int'(R_OPEN) && result_of(0, second) == int'(R_OPEN), $sformatf(
          "round %0d: old tags %0d ECRs back kept %08h or %08h from opening",
          round,
          jump,
          first,
          second
          ));
    fresh(1);
    send(0, first, cycle + 1);
    drain(20000);
    check(result_of(0, first) == int'(R_LATE), $sformatf(
          "round %0d: copy of %08h on a fresh link not late", round, first));
  end
endtask

// Exact time of a close on time, and a round start that must not move back
task automatic t_timeout_exact();
  logic   [31:0] id;
  int            sl;
  longint        opened;
  longint        v1;
  longint        v2;
  longint        visit;
  use_sweep = 1'b1;
  id = 32'h0E00_0000 + 32'(Slots / 2);
  for (int pass = 0; pass < 2; pass++) begin
    restart(id - 4);
    sl = slot_of(id);
    send(0, id, cycle + 1);
    drain(2000, 1'b0);
    opened = m_open_at[sl];
    // Rounds start at the only open slot, once per slot count of cycles
    while (int'(u_timeout.visit_q) != sl) @(negedge clk);
    wait_cycles(1);
    while (int'(u_timeout.visit_q) != sl) @(negedge clk);
    v1 = cycle;
    wait_cycles(1);
    while (int'(u_timeout.visit_q) != sl) @(negedge clk);
    v2 = cycle;
    check(v2 - v1 == Slots, "rounds do not start at the oldest slot");
    visit = v2 + 2 * Slots;
    if (pass == 0) begin
      // Overdue exactly at the start of that round
      timeout = STAMP_W'(visit - opened);
      wait_closed(id, 4 * Slots);
      check(m_closed_at.exists(id) && m_closed_at[id] == visit + 7, $sformatf(
            "close on time at %0d, expected %0d",
            m_closed_at.exists(
                id
            ) ? m_closed_at[id] : -1,
            visit + 7
            ));
    end else begin
      // One cycle short at that round's start, while an older event opens:
      // the next round starts at the older event, three slots earlier
      timeout = STAMP_W'(visit + 1 - opened);
      send(1, id - 3, visit + 1);
      wait_closed(id, 4 * Slots);
      check(m_closed_at.exists(id) && m_closed_at[id] == visit + Slots + 10, $sformatf(
            "close on time at %0d, expected %0d",
            m_closed_at.exists(
                id
            ) ? m_closed_at[id] : -1,
            visit + Slots + 10
            ));
    end
    timeout = MAX_TIMEOUT;
    plan_close(cycle + 2, slot_of(id - 3));
    drain(2000, 1'b0);
    id = id + 32'(2 * Slots);
  end
endtask

// Link mask changes closing slots
task automatic t_mask();
  logic [31:0] id;
  logic [Links-1:0] all;
  all = '1;
  timeout = STAMP_W'(60000);
  use_sweep = 1'b1;
  id = 32'h0800_0000;
  for (int e = 0; e < 8; e++) begin
    for (int k = 0; k < Links - 1; k++) send(k, id + e, cycle + e);
  end
  drain(2000, 1'b0);
  check(n_complete == 0 && closes.size() == 0, "event closed with a link missing");
  set_link_en(all >> 1);
  drain(4 * Slots + 100);
  check(n_complete == 8, $sformatf("%0d events closed by the mask change", n_complete));
  foreach (closes[i]) check(closes[i].close.missing == '0, "masked link reported missing");
  // Events opened with the last link masked complete without it
  for (int e = 8; e < 16; e++) begin
    for (int k = 0; k < Links - 1; k++) send(k, id + e, cycle + e);
  end
  drain(2000);
  check(closes.size() == 16, "events without the masked link not complete");
  // Masking a present link leaves events open that miss another link
  set_link_en(all);
  for (int e = 16; e < 20; e++) begin
    for (int k = 0; k < Links - 1; k++) send(k, id + e, cycle + e);
  end
  drain(2000, 1'b0);
  set_link_en(all & ~(Links)'(2));
  wait_cycles(4 * Slots + 100);
  check(closes.size() == 16, "events closed with an enabled link missing");
  set_link_en(all & ~((Links)'(1) << (Links - 1)));
  drain(4 * Slots + 100);
  check(closes.size() == 20, "events not closed when the missing link was masked");
  set_link_en(all);
  for (int e = 20; e < 24; e++) send_event(id + e, '1, cycle + e);
  drain(2000);
  check(closes.size() == 24, "events after the mask changes not built");
endtask

// Releases in any order, each letting its own waiting commit go
task automatic t_release_order();
  logic   [31:0] id;
  longint        released_at[int];
  id = 32'h0900_0000;
  hold_records = 1'b1;
  max_popped = 64;
  for (int e = 0; e <= Links; e++) send_event(id + e, '1, cycle + e);
  wait_cycles(60);
  fresh('1);
  for (int k = 0; k < Links; k++) send(k, id + 32'(Slots) + k, cycle + 1);
  for (int k = 0; k < Links; k++) wait_parked(k);
  release_random = 1'b1;
  release_delay  = 20;
  hold_records   = 1'b0;
  while (!model_quiet()) begin
    @(negedge clk);
    if (release_valid && release_ready) released_at[int'(release_slot)] = cycle;
  end
  drain(2000, 1'b0);
  for (int k = 0; k < Links; k++) begin
    int s;
    s = slot_of(id + k);
    check(result_of(k, id + 32'(Slots) + k) == int'(R_OPEN), "waiting commit not placed");
    foreach (outcomes[i]) begin
      if (outcomes[i].l1id == id + 32'(Slots) + k && outcomes[i].result == R_OPEN) begin
        check(released_at.exists(s) && outcomes[i].at > released_at[s], $sformatf(
              "slot %0d reopened before its release", s));
      end
    end
  end
endtask

// Overdue slots close in L1ID order
task automatic t_timeout_order();
  logic [31:0] id;
  timeout = STAMP_W'(3 * Slots);
  use_sweep = 1'b1;
  id = 32'h0A00_0000 + 32'(Slots - Slots / 4);
  for (int e = 0; e < Slots / 2; e++) begin
    for (int k = 0; k < Links - 1; k++) send(k, id + e, cycle + 3 * e);
  end
  drain(20000);
  check(closes.size() == Slots / 2, "not every event closed");
  for (int i = 1; i < closes.size(); i++) begin
    check(closes[i].close.tout && closes[i].close.l1id == closes[i-1].close.l1id + 1, $sformatf(
          "record %08h after %08h", closes[i].close.l1id, closes[i-1].close.l1id));
  end
endtask

// Every slot overdue at once closes in L1ID order from the oldest
task automatic t_timeout_burst();
  logic   [31:0] id;
  int            order [$];
  longint        start;
  use_sweep = 1'b1;
  // L1IDs in the upper half of the serial space, across the slot wrap,
  // opened in scrambled order
  id = 32'hF000_0000 + 32'(Slots - Slots / 4);
  prime(id - 1);
  for (int e = 0; e < Slots / 2; e++) order.push_back(e);
  order.shuffle();
  // Each link sends a run of consecutive L1IDs, so that every fragment is
  // in sequence, and the runs interleave in scrambled order after the first
  // fragment of the oldest run
  begin
    int run;
    int next[Links];
    run = (Slots / 2 + Links - 1) / Links;
    foreach (order[i]) begin
      int k;
      k = (i == 0) ? 0 : order[i] % Links;
      while (next[k] >= run || k * run + next[k] >= Slots / 2) k = (k + 1) % Links;
      send(k, id + 32'(k * run + next[k]), cycle + 2 * i);
      next[k]++;
    end
  end
  drain(4000, 1'b0);
  wait_cycles(Slots + 8);
  // Lower the timeout just as a round starts at the oldest slot
  start = cycle;
  while (!(int'(u_timeout.visit_q) == slot_of(
      id
  ) && u_timeout.round_pos_q == '0) && cycle - start < 4 * Slots)
    @(negedge clk);
  check(cycle - start < 4 * Slots, "no round started at the oldest slot");
  wait_cycles(1);
  timeout = STAMP_W'(Slots);
  start   = cycle;
  while (closes.size() < Slots / 2 && cycle - start < 8 * Slots) @(negedge clk);
  check(closes.size() == Slots / 2, $sformatf("%0d of %0d events closed", closes.size(), Slots / 2
        ));
  for (int i = 0; i < closes.size(); i++) begin
    check(closes[i].close.tout && closes[i].close.l1id == id + 32'(i), $sformatf(
          "record %0d is %08h, expected %08h", i, closes[i].close.l1id, id + 32'(i)));
  end
  drain(4000);
endtask

// Drops held while the page store takes no free, and never lost: a burst
// from every link, then drops spaced out so that the last one meets an
// empty pipeline
task automatic t_free_full();
  logic  [31:0] id;
  int           late_start;
  desc_t        d;
  id = 32'h0F00_0000;
  send_event(id, '1, cycle + 1);
  drain(2000);
  for (int spacing = 0; spacing <= 8; spacing += 8) begin
    p_free_ready = 0;
    late_start   = n_result[R_LATE] + n_result[R_DUP];
    for (int i = 0; i < FreeQueue + 2 * Links; i++) begin
      d = random_desc();
      d.pages = FRAG_PAGES_W'($urandom_range(1, 7));
      send_desc(i % Links, id, d, cycle + 1 + spacing * i);
    end
    wait_cycles(spacing * FreeQueue + 200);
    check(n_result[R_LATE] + n_result[R_DUP] - late_start == FreeQueue, $sformatf(
          "%0d drops taken with the free queue full, expected %0d",
          n_result[R_LATE] + n_result[R_DUP] - late_start,
          FreeQueue
          ));
    check(commit_valid && !commit_ready, "commit taken with no room for its free");
    p_free_ready = 100;
    drain(4000);
    check(n_result[R_LATE] + n_result[R_DUP] - late_start == FreeQueue + 2 * Links, "drops lost");
  end
endtask

// Reset in mid-traffic, with a commit in the first cycle after it
task automatic t_reset();
  timeout = STAMP_W'(Slots + 80);
  use_sweep = 1'b1;
  p_close_ready = 60;
  p_free_ready = 60;
  release_delay = 6;
  random_traffic(3 * Slots, 4, 5, 10, 5, 5, 32'h0B00_0000);
  wait_cycles(6 * Slots);
  check(!model_empty(), "no traffic at the reset");
  offer_in_reset = 1'b1;
  reset_dut(3);
  offer_in_reset = 1'b0;
  check(slots_used == '0 && slot_open == '0 && !close_valid && !free_valid,
        "state left after the reset");
  send_event(32'h0C00_0000, '1, 0);
  wait_cycles(1);
  check(commit_valid, "no commit offered in the first cycle after the reset");
  random_traffic(3 * Slots, 4, 5, 10, 5, 5, 32'h0C00_0001);
  drain(100000);
endtask

task automatic t_random(int events);
  logic [Links-1:0] all;
  all = '1;
  timeout = STAMP_W'(Slots + 30 + $urandom_range(0, 40));
  use_sweep = 1'b1;
  p_offer = $urandom_range(50, 100);
  p_close_ready = $urandom_range(20, 100);
  p_free_ready = $urandom_range(20, 100);
  release_delay = $urandom_range(0, 12);
  release_random = $urandom_range(0, 1);
  max_popped = $urandom_range(1, 6);
  random_traffic(events, 2 + Slots / 8, 3 * Slots / 2 + 2, 8, 4, 6, $urandom_range(0, 1
                 ) ? 32'h0D00_0000 : (32'hFFFF_FFFF - 32'(events / 2)), events / 2);
  while (!links_idle()) begin
    @(negedge clk);
    if ($urandom_range(0, 999) == 0) link_en = all & ~((Links)'(1) << $urandom_range(0, Links - 1));
    if ($urandom_range(0, 299) == 0) link_en = all;
  end
  link_en = all;
  drain(100000);
endtask

// --------------------------------------------------------------------------
// Edges of the window and of the next ECR block
// --------------------------------------------------------------------------

// A fresh link is judged against the window of G = base. An L1ID a slot
// count away from G is outside it and waits for the vote, which it cannot
// win alone, so it lapses and is dropped. An L1ID one closer is inside and is
// placed at once. Each pair runs after its own reset, because a placement
// inside the window moves G.
task automatic t_seq_window_edge();
  logic [31:0] base;
  int          last;
  int          drops;
  base      = 32'h2500_0100;
  last      = Links - 1;
  timeout   = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;

  // Outside above G, inside below it
  restart(base);
  drops = seq_count("window drop");
  send(last, base + 32'(Slots), cycle + 1);
  send(0, base - 32'(Slots) + 1, cycle + 1);
  wait_cycles(int'(timeout) + 100);
  drain(20000);
  placed_as_none(last, base + 32'(Slots));
  check(seq_count("window drop") == drops + 1, "L1ID a slot count above G not dropped");
  expect_placed(0, base - 32'(Slots) + 1, base - 32'(Slots) + 1, 1'b0, "inside edge below G");
  check(closes_of(base - 32'(Slots) + 1) == 1, "event at the edge below G not closed");

  // Outside below G, inside above it
  restart(base);
  drops = seq_count("window drop");
  send(last, base - 32'(Slots), cycle + 1);
  send(0, base + 32'(Slots) - 1, cycle + 20);
  wait_cycles(int'(timeout) + 100);
  drain(20000);
  placed_as_none(last, base - 32'(Slots));
  check(seq_count("window drop") == drops + 1, "L1ID a slot count below G not dropped");
  expect_placed(0, base + 32'(Slots) - 1, base + 32'(Slots) - 1, 1'b0, "inside edge above G");
  check(u_assemble.u_seq.ref_q == base + 32'(Slots) - 1, "G not moved by the inside edge");
endtask

// Only the first slot count of L1IDs after the next ECR lies in the window.
// Fresh links send the first L1ID past them and one deep in the next block,
// which both lapse and are dropped. After a reset the last L1ID inside them
// is placed at once.
task automatic t_seq_window_ecr();
  logic [31:0] base;
  logic [31:0] next;
  int          last;
  int          drops;
  base      = 32'h2600_0100;
  next      = 32'h2700_0000;
  last      = Links - 1;
  timeout   = STAMP_W'(4 * Slots);
  use_sweep = 1'b1;

  restart(base);
  drops = seq_count("window drop");
  send(last, next + 32'(Slots), cycle + 1);
  send(1, next + 32'h0000_8000, cycle + 1);
  wait_cycles(int'(timeout) + 100);
  drain(20000);
  placed_as_none(last, next + 32'(Slots));
  placed_as_none(1, next + 32'h0000_8000);
  check(seq_count("window drop") == drops + 2,
        "L1IDs of the next ECR block past its start not dropped");

  restart(base);
  send(last, next + 32'(Slots) - 1, cycle + 1);
  drain(20000);
  expect_placed(last, next + 32'(Slots) - 1, next + 32'(Slots) - 1, 1'b0,
                "last start L1ID after the ECR");
  check(u_assemble.u_seq.ref_q == next + 32'(Slots) - 1, "G not moved to the next ECR block");
endtask

// --------------------------------------------------------------------------
// Slot still queued
// --------------------------------------------------------------------------

// Every slot is closed complete and queued while the record builder takes
// none. An event a slot count after the oldest of them finds its slot queued
// with the older tag, so every link waits, and the event opens only once the
// record builder releases that slot.
task automatic t_queued_wait();
  logic [31:0] base;
  logic [31:0] id;
  base = 32'h2800_0100;
  id   = base + 32'(Slots) + 1;
  prime(base);
  hold_records = 1'b1;
  for (int e = 1; e <= Slots; e++) send_event(base + e, '1, cycle + 2 * e);
  for (int k = 0; k < Links; k++) wait_decided(k);
  wait_cycles(20);
  check(closes.size() == 0 && close_valid, "queued events left the close queue");
  send_event(id, '1, cycle + 1);
  for (int k = 0; k < Links; k++) wait_parked(k);
  wait_cycles(100);
  for (int k = 0; k < Links; k++) begin
    check(m_parked[k] && result_of(k, id) == int'(R_WAIT), $sformatf(
          "link %0d did not wait on the queued slot", k));
  end
  hold_records = 1'b0;
  drain(20000);
  check(
      closes.size() == Slots + 1 && closes[Slots].close.l1id == id &&
        closes[Slots].close.present == MAX_LINKS'({Links{1'b1}}) && !closes[Slots].close.tout,
      "event behind the queued slot not complete after the others");
  for (int k = 0; k < Links; k++) begin
    check(result_of(k, id) inside {int'(R_OPEN), int'(R_JOIN)}, $sformatf(
          "link %0d not placed after the release", k));
  end
endtask

// --------------------------------------------------------------------------
// Several chips
// --------------------------------------------------------------------------

// Restarts the design as chip k of n
task automatic chip_restart(int n, int k, logic [31:0] l1id);
  chips      = n;
  chip_index = k;
  restart(l1id);
endtask

function automatic int foreign_of(int link, logic [31:0] l1id);
  int count;
  count = 0;
  foreach (outcomes[i]) begin
    if (outcomes[i].link == link && outcomes[i].l1id == l1id && outcomes[i].result == R_FOREIGN)
      count++;
  end
  return count;
endfunction

// Clean events on every link: only owned events leave, each once, and every
// other placement is dropped as foreign with its pages freed
task automatic t_chips_foreign(int n);
  logic [31:0] base;
  int          events;
  int          want_foreign;
  events = 4 * Slots;
  for (int k = 0; k < n; k++) begin
    base = 32'h2100_0040 + 32'(k * 8 * Slots);
    chip_restart(n, k, base - 1);
    n_foreign = 0;
    want_foreign = 0;
    for (int e = 0; e < events; e++) begin
      send_event(base + e, link_en, cycle + 4 * e + 1);
      if (!owned(base + e)) want_foreign += Links;
    end
    drain(40000, 1'b0);
    check(n_foreign == want_foreign, $sformatf(
          "chip %0d of %0d: %0d foreign drops, %0d expected", k, n, n_foreign, want_foreign));
    for (int e = 0; e < events; e++) begin
      check(closes_of(base + e) == int'(owned(base + e)), $sformatf(
            "chip %0d of %0d: event %08h left %0d times", k, n, base + e, closes_of(base + e)));
    end
    check(exp_free.size() == 0, "foreign pages not freed");
  end
endtask

// Placements at L + 1 take owner and slot by one increment of those of L,
// for every remainder of L and across the 2^32 wrap, both for a fragment
// outside the window and for a held one that the next fragment shows to be
// damaged
task automatic t_chips_step(int n);
  logic [31:0] base;
  logic [31:0] bases[$];
  chip_restart(n, 1, 32'h3000_0000);
  for (int j = 0; j < 2 * n; j++) bases.push_back(32'h3000_0010 + 32'(j * 21));
  // Event 4 of the last stream is the first after the wrap
  bases.push_back(32'hFFFF_FFFC);
  foreach (bases[i]) begin
    bit outside;
    base = bases[i];
    outside = (i % 2 == 0);
    if (i == bases.size() - 1) begin
      chip_restart(n, 0, base - 1);
    end else if (i != 0) begin
      restart(base - 1);
    end
    if (outside) stream_with(base, base + 4 + 32'h0010_0000);
    else stream_with(base, base + 4 + 8);
    drain(20000, 1'b0);
    if (owned(base + 4)) begin
      expect_placed(1, outside ? base + 4 + 32'h0010_0000 : base + 12, base + 4, 1'b1, $sformatf(
                    "L + 1 at %08h, N %0d", base + 4, n));
      check(closes_of(base + 4) == 1, $sformatf("event %08h not left once", base + 4));
    end else begin
      check(foreign_of(1, base + 4) == 1, $sformatf(
            "L + 1 at %08h of another chip not dropped as foreign, N %0d", base + 4, n));
      check(closes_of(base + 4) == 0, $sformatf("foreign event %08h left", base + 4));
    end
    for (int e = 0; e < 10; e++) begin
      check(closes_of(base + e) == int'(owned(base + e)), $sformatf(
            "event %08h left %0d times, N %0d", base + e, closes_of(base + e), n));
    end
  end
endtask

// The reach is slots x N: with the oldest event X held open, owned events
// up to X + slots x N - 1 open, and a held fragment at X + slots x N + N,
// whose slot is free, waits until X closes
task automatic t_chips_reach(int n);
  logic [31:0] x;
  logic [31:0] probe;
  int          reach;
  int          beyond_slots;
  int          want_beyond;
  bit          waited;
  reach = Slots * n;
  x = 32'h4000_0000 + 32'(n);
  chip_restart(n, int'(x % 32'(n)), x - 1);
  for (int e = 0; e < reach; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (!(k == 2 && e == 0)) send(k, x + e, cycle + 3 * e + k + 1);
    end
  end
  drain(40000, 1'b0);
  check(m_state[slot_of(x)] == MS_OPEN && m_tag[slot_of(x)] == x, "oldest event not open");
  beyond_slots = 0;
  want_beyond  = 0;
  for (int e = Slots; e < reach; e++) begin
    if (owned(x + e)) want_beyond++;
    if (owned(x + e) && closes_of(x + e) == 1) beyond_slots++;
  end
  check(
      want_beyond > 0 && beyond_slots == want_beyond, $sformatf(
      "%0d of %0d owned events past one slot count from the oldest left", beyond_slots, want_beyond
      ));

  // Held ahead, then shown to be a skip by the next fragment
  probe = x + 32'(reach + n);
  send(0, probe, cycle + 1);
  send(0, probe + 1, cycle + 2);
  waited = 1'b0;
  for (int c = 0; c < 400; c++) begin
    @(negedge clk);
    waited |= m_parked[0];
  end
  check(waited && m_parked[0], "fragment beyond the reach placed while the oldest is open");
  plan_close(cycle + 2, slot_of(x));
  drain(4000, 1'b0);
  check(result_of(0, probe) == int'(R_OPEN), "fragment beyond the reach not placed after close");
endtask

// N = 3: the quotient restarts at the wrap, so L1ID 0 takes the slot of an
// event from before the wrap and waits until that event leaves. The oldest
// pointer then steps from the last slot before the wrap to slot 0.
task automatic t_chips_wrap_wait();
  logic [31:0] old_id;
  logic [31:0] open_id;
  logic [31:0] first;
  bit          waited;
  chip_restart(3, 0, 32'hFFFF_FF80);
  set_link_en((Links)'(3));
  wait_cycles(4);
  old_id  = 32'hFFFF_FFFF;
  open_id = 32'hFFFF_FFFC;
  for (logic [31:0] id = 32'hFFFF_FF81; id != 32'h0; id++) begin
    if (owned(id) && slot_of(id) == slot_of(32'h0) && old_id == 32'hFFFF_FFFF) old_id = id;
  end
  check(old_id != 32'hFFFF_FFFF && older(old_id, 32'h0) && owned(open_id) && owned(32'h3),
        "no event before the wrap shares slot 0");
  first = 32'hFFFF_FF81;
  for (logic [31:0] id = first; id != 32'h4; id++) begin
    send(0, id, cycle + 2 * (id - first) + 1);
    if (id != old_id && id != open_id && id != 32'h3) send(1, id, cycle + 2 * (id - first) + 2);
  end
  waited = 1'b0;
  for (int c = 0; c < 2000; c++) begin
    @(negedge clk);
    waited |= m_parked[0] && (m_park[0].l1id == 32'h0);
  end
  check(waited && m_parked[0], "L1ID 0 placed while its slot holds an event from before the wrap");
  check(m_state[slot_of(32'h0)] == MS_OPEN && m_tag[slot_of(32'h0)] == old_id,
        "slot of L1ID 0 not held by the event before the wrap");
  plan_close(cycle + 2, slot_of(old_id));
  drain(4000, 1'b0);
  check(result_of(0, 32'h0) inside {int'(R_OPEN), int'(R_JOIN)} && closes_of(32'h0) == 1,
        "L1ID 0 not placed after the old event left");
  check(closes_of(old_id) == 1, "event before the wrap not left once");
  check(oldest_valid && oldest_l1id == open_id, $sformatf(
        "oldest %08h before the wrap, expected %08h", oldest_l1id, open_id));
  plan_close(cycle + 2, slot_of(open_id));
  wait_cycles(100);
  check(oldest_valid && oldest_l1id == 32'h3 && 32'(oldest_slot) == 32'(slot_of(32'h3)), $sformatf(
        "oldest %08h slot %0d after the wrap, expected 00000003 slot %0d",
        oldest_l1id,
        oldest_slot,
        slot_of(
            32'h3
        )
        ));
  plan_close(cycle + 2, slot_of(32'h3));
  drain(4000, 1'b0);
  set_link_en('1);
endtask

task automatic run_scenario(string name);
  case (name)
    "assemble_basic":               t_basic();
    "assemble_chips_foreign2":      t_chips_foreign(2);
    "assemble_chips_foreign3":      t_chips_foreign(3);
    "assemble_chips_step2":         t_chips_step(2);
    "assemble_chips_step3":         t_chips_step(3);
    "assemble_chips_reach2":        t_chips_reach(2);
    "assemble_chips_reach3":        t_chips_reach(3);
    "assemble_chips_wrap_wait":     t_chips_wrap_wait();
    "assemble_close_meet":          t_close_meet();
    "assemble_forward":             t_forward();
    "assemble_min_frag":            t_min_frag();
    "assemble_wrap":                t_wrap();
    "assemble_ecr128":              t_ecr128();
    "assemble_dup":                 t_dup();
    "assemble_late":                t_late();
    "assemble_wait":                t_wait();
    "assemble_mask":                t_mask();
    "assemble_release_order":       t_release_order();
    "assemble_timeout_order":       t_timeout_order();
    "assemble_timeout_exact":       t_timeout_exact();
    "assemble_timeout_burst":       t_timeout_burst();
    "assemble_sweep_filed":         t_sweep_filed();
    "assemble_sweep_running":       t_sweep_running();
    "assemble_sweep_behind":        t_sweep_behind();
    "assemble_sweep_bound":         t_sweep_bound();
    "assemble_free_full":           t_free_full();
    "assemble_wait_move":           t_wait_move();
    "assemble_stale":               t_stale();
    "assemble_idle_gap":            t_idle_gap();
    "assemble_idle_gap_all":        t_idle_gap_all();
    "assemble_idle_gap_runs":       t_idle_gap_runs();
    "assemble_seq_fresh_outside":   t_seq_fresh_outside();
    "assemble_seq_window_edge":     t_seq_window_edge();
    "assemble_seq_window_ecr":      t_seq_window_ecr();
    "assemble_queued_wait":         t_queued_wait();
    "assemble_seq_back_timeout":    t_seq_back_timeout();
    "assemble_seq_back_lowrate":    t_seq_back_lowrate();
    "assemble_seq_outside_lowrate": t_seq_outside_lowrate();
    "assemble_seq_outside_stale":   t_seq_outside_stale();
    "assemble_seq_replay_two":      t_seq_replay_two();
    "assemble_seq_pause256":        t_seq_pause256();
    "assemble_vote_five":           t_vote_five();
    "assemble_vote_forming":        t_vote_forming();
    "assemble_vote_staggered":      t_vote_staggered();
    "assemble_vote_masked":         t_vote_masked();
    "assemble_vote_candidate_copy": t_vote_candidate_copy();
    "assemble_vote_disabled_first": t_vote_disabled_first();
    "assemble_vote_ecr_next":       t_vote_ecr_next();
    "assemble_vote_join_lapse":     t_vote_join_lapse();
    "assemble_vote_reset_mid":      t_vote_reset_mid();
    "assemble_vote_lapse_meet":     t_vote_lapse_meet();
    "assemble_vote_enable":         t_vote_enable();
    "assemble_vote_random_reduced": t_vote_random(40);
    "assemble_vote_random_full":    t_vote_random(20);
    "assemble_dup_closed":          t_dup_closed();
    "assemble_vote_lapse":          t_vote_lapse();
    "assemble_vote_keep":           t_vote_keep();
    "assemble_vote_cycle":          t_vote_cycle();
    "assemble_seq_backward":        t_seq_backward();
    "assemble_seq_back_extra":      t_seq_back_extra();
    "assemble_seq_back_aged":       t_seq_back_aged();
    "assemble_seq_skip":            t_seq_skip();
    "assemble_seq_damaged":         t_seq_damaged();
    "assemble_seq_other":           t_seq_other();
    "assemble_seq_outside":         t_seq_outside();
    "assemble_seq_drop":            t_seq_drop();
    "assemble_seq_aged":            t_seq_aged();
    "assemble_seq_two_ecr":         t_seq_two_ecr();
    "assemble_seq_reset_damage":    t_seq_reset_damage();
    "assemble_seq_lost_ecr":        t_seq_lost_ecr();
    "assemble_seq_silent":          t_seq_silent();
    "assemble_seq_random_reduced":  t_seq_random(400);
    "assemble_seq_random_full":     t_seq_random(200);
    "assemble_seq_random_formal":   t_seq_random(400);
    "assemble_reset":               t_reset();
    "assemble_random_formal":       t_random(400);
    "assemble_random_reduced":      t_random(300);
    "assemble_random_full":         t_random(150);
    default:                        check(1'b0, {"unknown scenario ", name});
  endcase
endtask
