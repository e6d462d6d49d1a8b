// ============================================================================
// lrb_assemble_tb_late_tests.svh
// Hold time-out scenarios after G passed L
// ============================================================================

// Held fragment of a link and L1ID sent back, and the cycles since its hold
// decision, or -1
function automatic longint late_sent(int link, logic [31:0] l1id, output sent_log_t r);
  r = '{link: -1, l1id: '0, at: -1, after: -1, evmm: 1'b0, timed: 1'b0};
  foreach (sent[i]) begin
    if (sent[i].link == link && sent[i].l1id == l1id) begin
      r = sent[i];
      return r.after;
    end
  end
  return -1;
endfunction

// Sent back by its own hold time-out at the cycle count given after its hold
// decision, with the EVMM bit given
function automatic void late_expect_sent(int link, logic [31:0] l1id, longint after, bit evmm,
                                         string what);
  sent_log_t r;
  void'(late_sent(link, l1id, r));
  check(r.at >= 0 && r.timed && r.after == after && r.evmm == evmm, $sformatf(
        "%s: link %0d fragment %08h sent %0d cycles after its hold, own time-out %b, EVMM %b, expected %0d and EVMM %b",
        what,
        link,
        l1id,
        r.after,
        r.timed,
        r.evmm,
        after,
        evmm
        ));
endfunction

// L marked as set by damage, in the model and in the design
function automatic void late_expect_mark(int link, bit mark, string what);
  check(m_mark[link] == mark && u_assemble.u_seq.mark_q[link] == mark, $sformatf(
        "%s: L of link %0d marked %b, model %b, expected %b",
        what,
        link,
        u_assemble.u_seq.mark_q[link],
        m_mark[link],
        mark
        ));
endfunction

task automatic wait_until(longint at);
  while (cycle < at) @(negedge clk);
endtask

// Waits for the hold decision of a link and returns its cycle
task automatic late_wait_hold(int link, output longint at);
  longint start;
  start = cycle;
  at    = -1;
  while (m_hold_kind[link] != H_AHEAD) begin
    @(negedge clk);
    if (cycle - start > 4000) begin
      check(1'b0, $sformatf("link %0d never held a fragment ahead", link));
      return;
    end
  end
  at = m_hold_cycle[link];
endtask

// Events 0 to 4 on every link, 200 cycles apart
function automatic void late_preamble(logic [31:0] base, longint start);
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  sent.delete();
  for (int e = 0; e <= 4; e++) send_event(base + e, link_en, start + 200 * e);
endfunction

// Case a: event 5 on every link but link 0, then event 6 on link 0 alone.
// Link 0's 6 is held with G newer than its L, so it is sent at twice the
// time-out and placed with EVMM, and its L is marked. Its own 5, sent late,
// then meets the slot rules at once.
task automatic t_late_lost();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            complete;
  int            with_evmm;
  base  = 32'h2A00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send(0, base + 6, start + 1200);
  late_wait_hold(0, held);
  check(m_moved_at[0] == m_hold_at[0], "G not newer than L at the hold decision");

  // Still held after the first time-out
  wait_until(held + longint'(timeout) + 20);
  check(m_hold_kind[0] == H_AHEAD && sent.size() == 0,
        "held fragment sent at the first time-out although G was newer than L");
  wait_until(held + 2 * longint'(timeout) + 40);
  drain(20000, 1'b0);
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b1, "case a");
  expect_placed(0, base + 6, base + 6, 1'b1, "case a");
  check(result_of(0, base + 6) == int'(R_OPEN), "late fragment did not open its event");
  late_expect_mark(0, 1'b1, "case a");

  // The other links catch up, and link 0's own 5 comes last
  send_event(base + 6, link_en & ~(Links)'(1), cycle + 10);
  send(0, base + 5, cycle + 200);
  drain(20000);
  check(seq_count("behind marked") == 1 && seq_count("behind hold") == 0,
        "fragment behind the marked L held instead of meeting the slot rules");
  check(result_of(0, base + 5) == int'(R_LATE), "fragment behind the marked L not late");
  check(seq_count("late release") == 1 && seq_count("timeout release") == 0,
        "not one placement by the late hold time-out");
  check(closes_of(base + 5) == 1 && closes_of(base + 6) == 1, "events 5 and 6 not closed once");
  record_range(base + 6, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 1, "event 6 not complete with link 0's EVMM");
endtask

// A damaged L1ID ahead of L + 1, held after G passed L. The hold time-out
// places it at twice the time-out with EVMM and marks L, so the link's
// undamaged fragments behind it join their events at their own L1IDs.
task automatic t_late_mark();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            complete;
  int            with_evmm;
  base  = 32'h2B00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send(0, base + 20, start + 1200);
  late_wait_hold(0, held);
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 20, 2 * longint'(timeout) + 2, 1'b1, "damaged copy");
  late_expect_mark(0, 1'b1, "damaged copy");

  // Link 0 resumes with 6 and 7, behind its L, alongside the other links
  outcomes.delete();
  start = cycle + 10;
  for (int e = 6; e <= 7; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (link_en[k]) send(k, base + e, start + 200 * (e - 6) + k);
    end
  end
  drain(20000, 1'b0);
  expect_placed(0, base + 6, base + 6, 1'b0, "behind the marked L");
  expect_placed(0, base + 7, base + 7, 1'b0, "behind the marked L");
  record_range(base + 6, 2, complete, with_evmm);
  check(complete == 2 && with_evmm == 0, $sformatf(
        "%0d of 2 events after the damaged copy complete, %0d with EVMM", complete, with_evmm));
  check(seq_count("behind marked") == 2,
        "fragments behind the marked L not placed by the slot rules");
  drain(20000);
  check(closes_of(base + 20) == 1, "event of the damaged L1ID not closed once");
endtask

// Case b: event 6 on every link but link 1, then link 1 sends 5 and 7. The
// holds of 6 began with G at L, but link 1's 5 moves G. The first of them
// goes at twice the time-out with EVMM and takes the others along without
// EVMM. Link 1's 7 is held with G at its L and goes at the first time-out.
task automatic t_late_moved();
  logic      [31:0] base;
  longint           start;
  longint           held;
  longint           held_one;
  sent_log_t        first;
  sent_log_t        r;
  base  = 32'h2C00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  for (int k = 0; k < Links; k++) begin
    if (k != 1 && link_en[k]) send(k, base + 6, start + 1000 + k);
  end
  send(1, base + 5, start + 1300);
  send(1, base + 7, start + 1500);
  late_wait_hold(0, held);
  check(m_moved_at[0] < 0, "G newer than L at the hold decision of link 0");
  late_wait_hold(1, held_one);
  check(m_moved_at[0] >= 0 && m_moved_at[1] < 0, "link 1's 5 did not move G");
  wait_until(held + 2 * longint'(timeout) + 40);
  drain(20000);

  late_expect_sent(1, base + 7, longint'(timeout) + 2, 1'b0, "case b, link 1");
  expect_placed(1, base + 7, base + 7, 1'b0, "case b, link 1");
  late_expect_mark(1, 1'b0, "case b, link 1");

  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b1, "case b, link 0");
  expect_placed(0, base + 6, base + 6, 1'b1, "case b, link 0");
  late_expect_mark(0, 1'b1, "case b, link 0");
  void'(late_sent(0, base + 6, first));
  for (int k = 2; k < Links; k++) begin
    if (!link_en[k]) continue;
    void'(late_sent(k, base + 6, r));
    check(r.at > first.at && r.at - first.at <= Links && !r.evmm, $sformatf(
          "case b: link %0d sent %0d cycles after link 0, EVMM %b", k, r.at - first.at, r.evmm));
    expect_placed(k, base + 6, base + 6, 1'b0, "case b, taken along");
    late_expect_mark(k, 1'b0, "case b, taken along");
  end
  check(closes_of(base + 6) == 1, "event 6 not closed once");
endtask

// Links 0 and 1 lose event 5 while the others send it. Link 0's hold goes
// at twice the time-out with EVMM, and link 1's, held 50 cycles later, goes
// right after it without EVMM and with its L unmarked. The same late copy
// of 5 then meets the slot rules on link 0 and is held behind L on link 1.
task automatic t_late_joint();
  logic      [31:0] base;
  longint           start;
  longint           held;
  longint           held_one;
  sent_log_t        first;
  sent_log_t        r;
  base  = 32'h2D00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(3), start + 1000);
  send(0, base + 6, start + 1200);
  send(1, base + 6, start + 1250);
  late_wait_hold(0, held);
  late_wait_hold(1, held_one);
  check(held_one - held >= 40, "holds of links 0 and 1 not apart");
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b1, "joint, link 0");
  void'(late_sent(0, base + 6, first));
  void'(late_sent(1, base + 6, r));
  check(r.at > first.at && r.at - first.at <= 4 && !r.evmm && !r.timed, $sformatf(
        "joint: link 1 sent %0d cycles after link 0, own time-out %b, EVMM %b",
        r.at - first.at,
        r.timed,
        r.evmm
        ));
  drain(20000, 1'b0);
  expect_placed(0, base + 6, base + 6, 1'b1, "joint, link 0");
  expect_placed(1, base + 6, base + 6, 1'b0, "joint, link 1");
  late_expect_mark(0, 1'b1, "joint, link 0");
  late_expect_mark(1, 1'b0, "joint, link 1");
  check(seq_count("joint release") == 1, "link 1 not taken along");

  send(0, base + 5, cycle + 10);
  send(1, base + 5, cycle + 20);
  drain(20000, 1'b0);
  check(seq_count("behind marked") == 1 && seq_count("behind hold") == 1,
        "late copies of 5 not judged by the marks");
  check(m_hold_kind[1] == H_BACK, "copy behind the unmarked L of link 1 not held");
  drain(20000);
endtask

// Case a, with G moved twice during the late phase by the other links'
// events 6 and 7. The hold time-out does not restart, and link 0's 6 joins
// its event with EVMM at twice the time-out.
task automatic t_late_again();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            complete;
  int            with_evmm;
  base  = 32'h2E00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send(0, base + 6, start + 1200);
  late_wait_hold(0, held);
  // An open slot of 6 would release it at three quarters of its timeout,
  // so the slot opens late enough for that to fall after the hold time-out
  for (int k = 1; k < Links; k++) begin
    if (!link_en[k]) continue;
    send(k, base + 6, held + longint'(timeout) + 1000 + k);
    send(k, base + 7, held + longint'(timeout) + 1200 + k);
  end
  wait_until(held + longint'(timeout) + 1300);
  check(m_ref == base + 7 && m_hold_kind[0] == H_AHEAD, "G not moved while link 0 holds");
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b1, "G moved in the late phase");
  drain(20000, 1'b0);
  expect_placed(0, base + 6, base + 6, 1'b1, "G moved in the late phase");
  late_expect_mark(0, 1'b1, "G moved in the late phase");
  record_range(base + 6, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 1, "event 6 not complete with link 0's EVMM");
  drain(20000);
endtask

// Links 0 and 2 lose event 5 and hold 6 after G passed L. Link 0's next
// fragment, 7, comes 100 cycles before twice the time-out and resolves its
// hold as a skip, without EVMM. Link 2 sends nothing more and its hold goes
// at twice the time-out.
task automatic t_late_resolved();
  logic      [31:0] base;
  longint           start;
  longint           held;
  longint           held_two;
  sent_log_t        r;
  base  = 32'h2F00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(5), start + 1000);
  send(0, base + 6, start + 1200);
  send(2, base + 6, start + 1230);
  late_wait_hold(0, held);
  late_wait_hold(2, held_two);
  send(0, base + 7, held + 2 * longint'(timeout) - 100);
  wait_until(held_two + 2 * longint'(timeout) + 40);
  drain(20000, 1'b0);
  check(late_sent(0, base + 6, r) < 0, "link 0's hold sent although its next fragment came");
  check(seq_count("skip") == 1, "link 0's hold not resolved as a skip");
  expect_placed(0, base + 6, base + 6, 1'b0, "resolved before the late time-out");
  expect_placed(0, base + 7, base + 7, 1'b0, "next fragment of the resolved hold");
  late_expect_mark(0, 1'b0, "resolved before the late time-out");
  late_expect_sent(2, base + 6, 2 * longint'(timeout) + 2, 1'b1, "no next fragment");
  expect_placed(2, base + 6, base + 6, 1'b1, "no next fragment");
  late_expect_mark(2, 1'b1, "no next fragment");
  drain(20000);
endtask

// Link 0 holds 6 with G at its L. Link 1's 5 moves G at a decision a few
// cycles before the hold is sent at TIMEOUT + 2. A move decided in the last
// two cycles before that does not lengthen the hold, which goes at TIMEOUT +
// 2 without EVMM. A move three or more cycles earlier may, and one four or
// more cycles earlier puts it off to 2 x TIMEOUT + 2 with EVMM.
task automatic t_late_unmoved();
  logic   [31:0] base;
  longint        start;
  longint        held;
  longint        moved;
  longint        want;
  base = 32'h3000_0000;
  for (int lead = 0; lead <= 4; lead++) begin
    // Decision of the move at held + TIMEOUT + 1 - lead
    sent.delete();
    outcomes.delete();
    start = cycle + 10;
    late_preamble(base, start);
    send(0, base + 6, start + 1000);
    late_wait_hold(0, held);
    send(1, base + 5, held + longint'(timeout) - 2 - lead);
    for (int k = 2; k < Links; k++) begin
      if (link_en[k]) send(k, base + 5, held + longint'(timeout) + 100 + k);
    end
    wait_until(held + 2 * longint'(timeout) + 40);
    moved = -1;
    foreach (outcomes[i]) begin
      if (outcomes[i].link == 1 && outcomes[i].l1id == base + 5) moved = outcomes[i].at - 1;
    end
    check(moved == held + longint'(timeout) + 1 - lead, $sformatf(
          "move of G decided %0d cycles after the hold decision, wanted %0d",
          moved - held,
          longint'(timeout) + 1 - lead
          ));
    if (lead == 2) begin
      sent_log_t r;
      bit        late;
      late = late_sent(0, base + 6, r) > longint'(timeout) + 2;
      late_expect_sent(0, base + 6, late ? 2 * longint'(timeout) + 2 : longint'(timeout) + 2, late,
                       "move at TIMEOUT - 1");
      late_expect_mark(0, late, "move at TIMEOUT - 1");
    end else begin
      want = (lead < 2) ? longint'(timeout) + 2 : 2 * longint'(timeout) + 2;
      late_expect_sent(0, base + 6, want, lead > 2, $sformatf("move at TIMEOUT + 1 - %0d", lead));
      late_expect_mark(0, lead > 2, $sformatf("move at TIMEOUT + 1 - %0d", lead));
    end
    drain(20000);
    fresh('1);
    base = base + 32'h100;
  end
endtask

// Fifteen links hold different L1IDs in the late phase. A lower TIMEOUT
// makes every one of them due at once, and they are sent one a cycle in
// link order, each with EVMM.
task automatic t_late_spacing();
  logic      [31:0] base;
  longint           start;
  longint           held;
  int               n;
  sent_log_t        r;
  sent_log_t        prev;
  base  = 32'h3100_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send(Links - 1, base + 5, start + 1000);
  for (int k = 0; k < Links - 1; k++) send(k, base + 6 + k, start + 1100 + 4 * k);
  late_wait_hold(Links - 2, held);
  wait_until(held + longint'(timeout) + 100);
  for (int k = 0; k < Links - 1; k++) begin
    check(m_hold_kind[k] == H_AHEAD && m_moved_at[k] == m_hold_at[k] && sent.size() == 0, $sformatf(
          "link %0d not held with G newer than its L", k));
  end
  @(negedge clk);
  timeout = STAMP_W'(50);
  wait_cycles(2 * Links + 20);
  n = 0;
  for (int k = 0; k < Links - 1; k++) begin
    void'(late_sent(k, base + 6 + k, r));
    check(r.at >= 0 && r.timed && r.evmm, $sformatf(
          "link %0d not sent by its own time-out with EVMM", k));
    if (k > 0) begin
      check(r.at - prev.at == 1, $sformatf(
            "link %0d sent %0d cycles after link %0d", k, r.at - prev.at, k - 1));
    end
    prev = r;
    n++;
  end
  check(n == Links - 1, "not every held fragment sent");
  timeout = STAMP_W'(3000);
  drain(20000);
endtask

// Two links lose event 5 and hold 6 in adjacent cycles, after G passed
// their L. Both fall due at twice the time-out one cycle apart. The
// first goes with EVMM and marks its L, and the second, although its own
// time-out is due in that cycle, goes right after it as a joint release,
// without EVMM and with its L unmarked. Links 0 and 1 are held in both
// orders.
task automatic late_adjacent(logic [31:0] base, int first_link, int second_link);
  string                 what;
  longint                start;
  longint                held;
  longint                held_second;
  int                    late_before;
  int                    complete;
  int                    with_evmm;
  sent_log_t             first;
  sent_log_t             second;
  logic      [Links-1:0] lost;
  what        = $sformatf("adjacent, link %0d first", first_link);
  lost        = ((Links)'(1) << first_link) | ((Links)'(1) << second_link);
  late_before = seq_count("late release");
  start       = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~lost, start + 1000);
  send(first_link, base + 6, start + 1200);
  send(second_link, base + 6, start + 1201);
  late_wait_hold(first_link, held);
  late_wait_hold(second_link, held_second);
  check(held_second - held == 1, $sformatf(
        "%s: hold decisions %0d cycles apart, expected 1", what, held_second - held));
  check(
      m_moved_at[first_link] == m_hold_at[first_link] &&
            m_moved_at[second_link] == m_hold_at[second_link],
      $sformatf("%s: G not newer than L at both hold decisions", what));

  // Nothing goes at the first time-out
  wait_until(held + longint'(timeout) + 20);
  check(
      m_hold_kind[first_link] == H_AHEAD && m_hold_kind[second_link] == H_AHEAD && sent.size() == 0,
      $sformatf("%s: held fragment sent at the first time-out", what));

  // Release order and cycles
  wait_until(held_second + 2 * longint'(timeout) + 40);
  late_expect_sent(first_link, base + 6, 2 * longint'(timeout) + 2, 1'b1, what);
  void'(late_sent(first_link, base + 6, first));
  void'(late_sent(second_link, base + 6, second));
  check(
      sent.size() == 2 && second.at == first.at + 1 && !second.evmm && !second.timed &&
            second.after == 2 * longint'(timeout) + 2,
      $sformatf(
      "%s: second link sent %0d cycles after the first, %0d after its hold, own time-out %b, EVMM %b",
      what,
      second.at - first.at,
      second.after,
      second.timed,
      second.evmm
      ));
  check(seq_count("late release") - late_before == 1, $sformatf(
        "%s: not one placement by the late hold time-out", what));

  // Placement and marks
  drain(20000, 1'b0);
  expect_placed(first_link, base + 6, base + 6, 1'b1, what);
  expect_placed(second_link, base + 6, base + 6, 1'b0, what);
  check(result_of(first_link, base + 6) == int'(R_OPEN), $sformatf(
        "%s: first link did not open event 6", what));
  check(result_of(second_link, base + 6) == int'(R_JOIN), $sformatf(
        "%s: second link did not join event 6", what));
  late_expect_mark(first_link, 1'b1, what);
  late_expect_mark(second_link, 1'b0, what);

  // The other links complete event 6
  send_event(base + 6, link_en & ~lost, cycle + 10);
  drain(20000);
  check(closes_of(base + 5) == 1 && closes_of(base + 6) == 1, $sformatf(
        "%s: events 5 and 6 not closed once", what));
  record_range(base + 6, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 1, $sformatf(
        "%s: event 6 complete %0d, %0d fragments with EVMM", what, complete, with_evmm));
endtask

task automatic t_late_adjacent();
  late_adjacent(32'h3300_0000, 0, 1);
  fresh('1);
  late_adjacent(32'h3300_0100, 1, 0);
endtask

// Random events with lost and corrupted fragments, events lost on every
// link and pauses of up to three timeouts, so that holds run into both hold time-outs, the three-quarter
// release and the joint release
task automatic t_late_random(int events);
  logic   [31:0] base;
  logic   [31:0] id;
  longint        t;
  base          = 32'h3200_0000;
  timeout       = STAMP_W'(Slots + 30 + $urandom_range(0, 40));
  use_sweep     = 1'b1;
  p_offer       = $urandom_range(50, 100);
  p_close_ready = $urandom_range(40, 100);
  release_delay = $urandom_range(0, 8);
  t             = cycle + 2;
  for (int e = 0; e < events; e++) begin
    if ($urandom_range(0, 4) == 0) t += $urandom_range(int'(timeout) / 2, 3 * int'(timeout));
    else t += $urandom_range(1, 12);
    // Lost on every link
    if ($urandom_range(0, 99) < 4) continue;
    for (int k = 0; k < Links; k++) begin
      if ($urandom_range(0, 99) < 8) continue;
      id = base + e;
      if ($urandom_range(0, 99) < 3) id = id ^ (32'(1) << $urandom_range(0, 4));
      send(k, id, t + $urandom_range(0, 6));
    end
  end
  drain(400000);
  check(seq_count("late release") > 0 && seq_count("aged release") > 0, $sformatf(
        "%0d placements by the late hold time-out, %0d by an open slot",
        seq_count(
            "late release"
        ),
        seq_count(
            "aged release"
        )
        ));
endtask

// Returns 1 when the scenario is one of this file's
function automatic bit late_scenario_known(string name);
  return name inside {"assemble_seq_late_lost", "assemble_seq_late_mark",
                      "assemble_seq_late_moved", "assemble_seq_late_joint",
                      "assemble_seq_late_again", "assemble_seq_late_resolved",
                      "assemble_seq_late_unmoved", "assemble_seq_late_spacing",
                      "assemble_seq_late_adjacent", "assemble_seq_late_random_reduced",
                      "assemble_seq_late_random_full"};
endfunction

task automatic run_late_scenario(string name);
  case (name)
    "assemble_seq_late_lost":           t_late_lost();
    "assemble_seq_late_mark":           t_late_mark();
    "assemble_seq_late_moved":          t_late_moved();
    "assemble_seq_late_joint":          t_late_joint();
    "assemble_seq_late_again":          t_late_again();
    "assemble_seq_late_resolved":       t_late_resolved();
    "assemble_seq_late_unmoved":        t_late_unmoved();
    "assemble_seq_late_spacing":        t_late_spacing();
    "assemble_seq_late_adjacent":       t_late_adjacent();
    "assemble_seq_late_random_reduced": t_late_random(600);
    "assemble_seq_late_random_full":    t_late_random(300);
    default:                            check(1'b0, {"unknown scenario ", name});
  endcase
endtask
