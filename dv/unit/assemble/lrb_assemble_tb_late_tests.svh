// ============================================================================
// lrb_assemble_tb_late_tests.svh
// Hold time-out scenarios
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

// L of a link, in the model and in the design
function automatic void late_expect_last(int link, logic [31:0] l1id, string what);
  check(m_last[link] == l1id && u_assemble.u_seq.last_now[link] == l1id, $sformatf(
        "%s: L of link %0d is %08h, model %08h, expected %08h",
        what,
        link,
        u_assemble.u_seq.last_now[link],
        m_last[link],
        l1id
        ));
endfunction

// Dropped into WINDOW by its own hold time-out, with the event reported
// when the pipeline decides it, and never placed
function automatic void late_expect_window(int link, logic [31:0] l1id, string what);
  sent_log_t r;
  longint    at;
  longint    placed;
  bit        evmm;
  void'(late_sent(link, l1id, r));
  at = -1;
  foreach (outcomes[i]) begin
    if (outcomes[i].link == link && outcomes[i].own == l1id && outcomes[i].result == R_WINDOW &&
        at < 0) begin
      at = outcomes[i].at;
    end
  end
  placed_as(link, l1id, placed, evmm);
  check(r.at >= 0 && r.timed && at == r.at + IssueToResult && placed < 0, $sformatf(
        "%s: link %0d fragment %08h sent at %0d by its own time-out %b, WINDOW at %0d, placed at %0h",
        what,
        link,
        l1id,
        r.at,
        r.timed,
        at,
        placed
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
// time-out. No other link holds 6 and no slot holds it, so it is dropped
// into WINDOW and link 0 keeps L at 4. Its own 5, sent late, then follows L
// in sequence and is late in the closed slot of 5.
task automatic t_late_lost();
  logic   [31:0] base;
  longint        start;
  longint        held;
  close_t        c;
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
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b0, "case a");
  late_expect_window(0, base + 6, "case a");
  late_expect_last(0, base + 4, "case a");
  late_expect_mark(0, 1'b0, "case a");
  check(closes_of(base + 6) == 0, "lone held fragment opened its event");

  // The other links send 6, and link 0's own 5 comes last
  send_event(base + 6, link_en & ~(Links)'(1), cycle + 10);
  send(0, base + 5, cycle + 200);
  drain(20000);
  check(seq_count("behind marked") == 0 && seq_count("behind hold") == 0,
        "fragment after the drop judged behind L");
  check(result_of(0, base + 5) == int'(R_LATE), "link 0's 5 not late in the closed slot");
  late_expect_last(0, base + 5, "case a, own 5");
  check(seq_count("late release") == 1 && seq_count("timeout drop") == 1,
        "not one drop by the late hold time-out");
  check(closes_of(base + 5) == 1 && closes_of(base + 6) == 1, "events 5 and 6 not closed once");
  void'(seq_close_at(base + 6, c));
  check(c.tout && !c.present[0], "event 6 not timed out without link 0");
endtask

// A damaged L1ID ahead of L + 1, held after G passed L, on a link that then
// stays silent. The hold time-out drops it into WINDOW at twice the
// time-out, so it opens no event, and the link's later fragments follow
// its L in sequence and join their events.
task automatic t_late_mark();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            complete;
  int            with_evmm;
  int            in_sequence;
  base  = 32'h2B00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send(0, base + 20, start + 1200);
  late_wait_hold(0, held);
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 20, 2 * longint'(timeout) + 2, 1'b0, "damaged copy");
  late_expect_window(0, base + 20, "damaged copy");
  late_expect_last(0, base + 4, "damaged copy");
  late_expect_mark(0, 1'b0, "damaged copy");

  // Link 0 resumes with its own 5, which is late, then 6 and 7 alongside
  // the other links
  outcomes.delete();
  in_sequence = seq_count("in sequence");
  send(0, base + 5, cycle + 10);
  wait_decided(0);
  start = cycle + 10;
  for (int e = 6; e <= 7; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (link_en[k]) send(k, base + e, start + 200 * (e - 6) + k);
    end
  end
  drain(20000, 1'b0);
  check(result_of(0, base + 5) == int'(R_LATE), "link 0's 5 not late in the closed slot");
  expect_placed(0, base + 6, base + 6, 1'b0, "after the dropped copy");
  expect_placed(0, base + 7, base + 7, 1'b0, "after the dropped copy");
  late_expect_last(0, base + 7, "after the dropped copy");
  record_range(base + 6, 2, complete, with_evmm);
  check(complete == 2 && with_evmm == 0, $sformatf(
        "%0d of 2 events after the damaged copy complete, %0d with EVMM", complete, with_evmm));
  check(seq_count("behind marked") == 0 && seq_count("skip") == 0,
        "fragments after the dropped copy not judged against L");
  check(seq_count("in sequence") - in_sequence >= Links * 2 + 1,
        "link 0's fragments after the dropped copy not in sequence");
  drain(20000);
  check(closes_of(base + 20) == 0, "event of the damaged L1ID opened");
endtask

// Case b: event 6 on every link but link 1, then link 1 sends 5 and 7. The
// holds of 6 began with G at L, but link 1's 5 moves G. The first of them
// goes at twice the time-out, opens 6 without EVMM and takes the others
// along. Link 1's 7 is held with G at its L and goes at the first time-out,
// and no other link holds it, so it is dropped into WINDOW. Link 1's L stays
// at 5, and its own 6 then joins the event.
task automatic t_late_moved();
  logic      [31:0] base;
  longint           start;
  longint           held;
  longint           held_one;
  sent_log_t        first;
  sent_log_t        r;
  close_t           c;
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
  drain(20000, 1'b0);

  late_expect_sent(1, base + 7, longint'(timeout) + 2, 1'b0, "case b, link 1");
  late_expect_window(1, base + 7, "case b, link 1");
  late_expect_last(1, base + 5, "case b, link 1");
  late_expect_mark(1, 1'b0, "case b, link 1");

  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b0, "case b, link 0");
  expect_placed(0, base + 6, base + 6, 1'b0, "case b, link 0");
  check(result_of(0, base + 6) == int'(R_OPEN), "case b: link 0 did not open event 6");
  late_expect_mark(0, 1'b0, "case b, link 0");
  late_expect_last(0, base + 6, "case b, link 0");
  void'(late_sent(0, base + 6, first));
  for (int k = 2; k < Links; k++) begin
    if (!link_en[k]) continue;
    void'(late_sent(k, base + 6, r));
    check(r.at > first.at && r.at - first.at <= Links && !r.evmm, $sformatf(
          "case b: link %0d sent %0d cycles after link 0, EVMM %b", k, r.at - first.at, r.evmm));
    expect_placed(k, base + 6, base + 6, 1'b0, "case b, taken along");
    late_expect_mark(k, 1'b0, "case b, taken along");
  end

  // Link 1's own 6 follows its L in sequence
  send(1, base + 6, cycle + 10);
  drain(20000);
  expect_placed(1, base + 6, base + 6, 1'b0, "case b, link 1's own 6");
  check(closes_of(base + 6) == 1 && closes_of(base + 7) == 0,
        "event 6 not left once, or event 7 left");
  void'(seq_close_at(base + 6, c));
  check(!c.tout && c.present == MAX_LINKS'(link_en), "event 6 not complete");
endtask

// Links 0 and 1 lose event 5 while the others send it, and hold 6 50 cycles
// apart. Link 0's hold goes at twice the time-out and opens 6 without EVMM,
// and link 1's goes right after it, also without EVMM. Both L are 6 and
// unmarked, so a late copy of 5 is held behind L on both links.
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
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b0, "joint, link 0");
  void'(late_sent(0, base + 6, first));
  void'(late_sent(1, base + 6, r));
  check(r.at > first.at && r.at - first.at <= 4 && !r.evmm && !r.timed, $sformatf(
        "joint: link 1 sent %0d cycles after link 0, own time-out %b, EVMM %b",
        r.at - first.at,
        r.timed,
        r.evmm
        ));
  drain(20000, 1'b0);
  expect_placed(0, base + 6, base + 6, 1'b0, "joint, link 0");
  expect_placed(1, base + 6, base + 6, 1'b0, "joint, link 1");
  check(result_of(0, base + 6) == int'(R_OPEN), "joint: link 0 did not open event 6");
  late_expect_mark(0, 1'b0, "joint, link 0");
  late_expect_mark(1, 1'b0, "joint, link 1");
  late_expect_last(0, base + 6, "joint, link 0");
  late_expect_last(1, base + 6, "joint, link 1");
  check(seq_count("joint release") == 1, "link 1 not taken along");

  send(0, base + 5, cycle + 10);
  send(1, base + 5, cycle + 20);
  drain(20000, 1'b0);
  check(seq_count("behind marked") == 0 && seq_count("behind hold") == 2,
        "late copies of 5 not held behind the unmarked L");
  check(m_hold_kind[0] == H_BACK && m_hold_kind[1] == H_BACK, "copies behind L not held");
  drain(20000);
endtask

// Case a, with G moved twice during the late phase by the other links'
// events 6 and 7. The hold time-out does not restart, and link 0's 6 joins
// the open slot of 6 at twice the time-out without EVMM.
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
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b0, "G moved in the late phase");
  drain(20000, 1'b0);
  expect_placed(0, base + 6, base + 6, 1'b0, "G moved in the late phase");
  check(result_of(0, base + 6) == int'(R_JOIN), "link 0's 6 did not join the open slot");
  late_expect_mark(0, 1'b0, "G moved in the late phase");
  late_expect_last(0, base + 6, "G moved in the late phase");
  record_range(base + 6, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 0, "event 6 not complete without EVMM");
  drain(20000);
endtask

// Links 0 and 2 lose event 5 and hold 6 after G passed L. Link 0's next
// fragment, 7, comes 100 cycles before twice the time-out and resolves its
// hold as a skip, without EVMM, which opens 6. Link 2 sends nothing more,
// and its hold goes at twice the time-out and joins that slot without
// EVMM.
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
  late_expect_sent(2, base + 6, 2 * longint'(timeout) + 2, 1'b0, "no next fragment");
  expect_placed(2, base + 6, base + 6, 1'b0, "no next fragment");
  check(result_of(2, base + 6) == int'(R_JOIN), "link 2's 6 did not join the open slot");
  late_expect_mark(2, 1'b0, "no next fragment");
  late_expect_last(2, base + 6, "no next fragment");
  drain(20000);
endtask

// Link 0 holds 6 with G at its L. Link 1's 5 moves G at a decision a few
// cycles before the hold is sent at TIMEOUT + 2. A move decided in the last
// two cycles before that does not lengthen the hold, which goes at TIMEOUT +
// 2. A move three or more cycles earlier may, and one four or more cycles
// earlier puts it off to 2 x TIMEOUT + 2. No other link holds 6 and its slot
// is not open, so it is dropped into WINDOW either way.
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
      late_expect_sent(0, base + 6, late ? 2 * longint'(timeout) + 2 : longint'(timeout) + 2, 1'b0,
                       "move at TIMEOUT - 1");
    end else begin
      want = (lead < 2) ? longint'(timeout) + 2 : 2 * longint'(timeout) + 2;
      late_expect_sent(0, base + 6, want, 1'b0, $sformatf("move at TIMEOUT + 1 - %0d", lead));
    end
    late_expect_window(0, base + 6, $sformatf("move at TIMEOUT + 1 - %0d", lead));
    late_expect_mark(0, 1'b0, $sformatf("move at TIMEOUT + 1 - %0d", lead));
    late_expect_last(0, base + 4, $sformatf("move at TIMEOUT + 1 - %0d", lead));
    drain(20000);
    check(closes_of(base + 6) == 0, "lone held fragment opened its event");
    fresh('1);
    base = base + 32'h100;
  end
endtask

// Fifteen links hold different L1IDs in the late phase. A lower TIMEOUT
// makes every one of them due at once, and they are sent one a cycle in
// link order, each without EVMM, and each dropped into WINDOW because no
// other link and no slot holds its L1ID.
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
    check(r.at >= 0 && r.timed && !r.evmm, $sformatf(
          "link %0d not sent by its own time-out without EVMM", k));
    if (k > 0) begin
      check(r.at - prev.at == 1, $sformatf(
            "link %0d sent %0d cycles after link %0d", k, r.at - prev.at, k - 1));
    end
    prev = r;
    n++;
  end
  check(n == Links - 1, "not every held fragment sent");
  for (int k = 0; k < Links - 1; k++) begin
    late_expect_window(k, base + 6 + k, "spacing");
    late_expect_last(k, base + 4, "spacing");
  end
  timeout = STAMP_W'(3000);
  drain(20000);
endtask

// Two links lose event 5 and hold 6 in adjacent cycles, after G passed
// their L. Both fall due at twice the time-out one cycle apart. The
// first opens 6 without EVMM, and the second, although its own time-out is
// due in that cycle, goes right after it as a joint release. Neither L is
// marked. Links 0 and 1 are held in both orders.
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
  late_expect_sent(first_link, base + 6, 2 * longint'(timeout) + 2, 1'b0, what);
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
        "%s: not one release by the late hold time-out", what));

  // Placement and marks
  drain(20000, 1'b0);
  expect_placed(first_link, base + 6, base + 6, 1'b0, what);
  expect_placed(second_link, base + 6, base + 6, 1'b0, what);
  check(result_of(first_link, base + 6) == int'(R_OPEN), $sformatf(
        "%s: first link did not open event 6", what));
  check(result_of(second_link, base + 6) == int'(R_JOIN), $sformatf(
        "%s: second link did not join event 6", what));
  late_expect_mark(first_link, 1'b0, what);
  late_expect_mark(second_link, 1'b0, what);

  // The other links complete event 6
  send_event(base + 6, link_en & ~lost, cycle + 10);
  drain(20000);
  check(closes_of(base + 5) == 1 && closes_of(base + 6) == 1, $sformatf(
        "%s: events 5 and 6 not closed once", what));
  record_range(base + 6, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 0, $sformatf(
        "%s: event 6 complete %0d, %0d fragments with EVMM", what, complete, with_evmm));
endtask

task automatic t_late_adjacent();
  late_adjacent(32'h3300_0000, 0, 1);
  fresh('1);
  late_adjacent(32'h3300_0100, 1, 0);
endtask

// Random events with lost and corrupted fragments, events lost on every
// link and pauses of up to three timeouts, so that holds run into both hold
// time-outs, the three-quarter release, the joint release and the drop of a
// lone held fragment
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
  check(seq_count("late release") > 0 && seq_count("aged release") > 0 && seq_count("timeout drop"
        ) > 0, $sformatf(
        "%0d releases by the late hold time-out, %0d by an open slot, %0d drops by a hold time-out",
        seq_count(
            "late release"
        ),
        seq_count(
            "aged release"
        ),
        seq_count(
            "timeout drop"
        )
        ));
endtask

// Lone held fragments
// --------------------------------------------------------------------------

// A fragment held ahead of L + 1 that no other link holds and no slot
// holds is dropped into WINDOW by its hold time-out, after TIMEOUT with G
// at L and after twice TIMEOUT with G newer than L. L stays, so the link's
// own L + 1 follows in sequence and its events leave complete.
task automatic t_timeout_lone();
  logic      [31:0] base;
  longint           start;
  longint           held;
  int               complete;
  int               with_evmm;
  sent_log_t        r;

  // G at L: TIMEOUT
  base  = 32'h3700_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send(0, base + 6, start + 1200);
  late_wait_hold(0, held);
  check(m_moved_at[0] < 0, "lone, G at L: G newer than L at the hold decision");
  wait_until(held + longint'(timeout) + 40);
  check(slot_open == '0, "lone, G at L: a slot is open after the hold time-out");
  late_expect_sent(0, base + 6, longint'(timeout) + 2, 1'b0, "lone, G at L");
  late_expect_window(0, base + 6, "lone, G at L");
  late_expect_last(0, base + 4, "lone, G at L");
  late_expect_mark(0, 1'b0, "lone, G at L");
  send_event(base + 5, link_en, cycle + 10);
  send_event(base + 6, link_en, cycle + 300);
  drain(20000);
  expect_placed(0, base + 5, base + 5, 1'b0, "lone, G at L, own L + 1");
  expect_placed(0, base + 6, base + 6, 1'b0, "lone, G at L, own 6");
  record_range(base + 5, 2, complete, with_evmm);
  check(complete == 2 && with_evmm == 0 && closes_of(base + 6) == 1, $sformatf(
        "lone, G at L: %0d of 2 events complete, %0d with EVMM, 6 left %0d times",
        complete,
        with_evmm,
        closes_of(
            base + 6
        )
        ));

  // G newer than L: twice TIMEOUT
  fresh('1);
  base  = base + 32'h100;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send(0, base + 7, start + 1200);
  late_wait_hold(0, held);
  check(m_moved_at[0] == m_hold_at[0], "lone, G newer: G not newer than L at the hold decision");
  wait_until(held + longint'(timeout) + 40);
  check(m_hold_kind[0] == H_AHEAD && late_sent(0, base + 7, r) < 0,
        "lone, G newer: sent at the first time-out");
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 7, 2 * longint'(timeout) + 2, 1'b0, "lone, G newer");
  late_expect_window(0, base + 7, "lone, G newer");
  late_expect_last(0, base + 4, "lone, G newer");
  late_expect_mark(0, 1'b0, "lone, G newer");
  check(closes_of(base + 7) == 0, "lone, G newer: held L1ID opened its event");

  // Link 0's own 5 is late in sequence, and 6 and 7 join their events
  send(0, base + 5, cycle + 10);
  wait_decided(0);
  send_event(base + 6, link_en, cycle + 10);
  send_event(base + 7, link_en, cycle + 300);
  drain(20000);
  check(result_of(0, base + 5) == int'(R_LATE), "lone, G newer: own 5 not late");
  expect_placed(0, base + 6, base + 6, 1'b0, "lone, G newer, own 6");
  expect_placed(0, base + 7, base + 7, 1'b0, "lone, G newer, own 7");
  record_range(base + 6, 2, complete, with_evmm);
  check(complete == 2 && with_evmm == 0 && closes_of(base + 7) == 1, $sformatf(
        "lone, G newer: %0d of 2 events complete, %0d with EVMM", complete, with_evmm));
  check(seq_count("timeout drop") == 2, "not two drops by the hold time-out");
endtask

// Links hold the same L1ID ahead. At the hold time-out it is placed at that
// L1ID and opens its slot, without EVMM on any link, and every L is that
// L1ID, unmarked. A later copy of 5 behind L is then held behind L.
task automatic timeout_shared(logic [31:0] base, logic [Links-1:0] lost, bit moved);
  string  what;
  longint start;
  longint held;
  int     behind;
  int     first_link;
  what       = $sformatf("shared, G %s", moved ? "newer" : "at L");
  first_link = -1;
  start      = cycle + 10;
  late_preamble(base, start);
  if (moved) send_event(base + 5, link_en & ~lost, start + 1000);
  for (int k = 0; k < Links; k++) begin
    if (lost[k]) begin
      send(k, base + 6, start + 1200 + 20 * k);
      if (first_link < 0) first_link = k;
    end
  end
  late_wait_hold(first_link, held);
  wait_until(held + (moved ? 2 : 1) * longint'(timeout) + 20 * Links + 40);
  late_expect_sent(first_link, base + 6, (moved ? 2 : 1) * longint'(timeout) + 2, 1'b0, what);
  drain(20000, 1'b0);
  for (int k = 0; k < Links; k++) begin
    if (!lost[k]) continue;
    expect_placed(k, base + 6, base + 6, 1'b0, what);
    check(result_of(k, base + 6) == int'(k == first_link ? R_OPEN : R_JOIN), $sformatf(
          "%s: link %0d did not %s event 6", what, k, k == first_link ? "open" : "join"));
    late_expect_last(k, base + 6, what);
    late_expect_mark(k, 1'b0, what);
  end

  // A copy of 5 behind L on the first link
  behind = seq_count("behind hold");
  send(first_link, base + 5, cycle + 10);
  wait_decided(first_link);
  wait_cycles(8);
  check(seq_count("behind hold") == behind + 1 && m_hold_kind[first_link] == H_BACK, $sformatf(
        "%s: copy of 5 not held behind the unmarked L", what));
  send_event(base + 6, link_en & ~lost, cycle + 10);
  drain(20000);

  // The copy behind L is dropped at its own timeout
  wait_cycles(int'(timeout) + 100);
  check(m_hold_kind[first_link] == H_NONE && m_last[first_link] == base + 6, $sformatf(
        "%s: copy of 5 still held, or L moved", what));
  check(closes_of(base + 6) == 1, $sformatf("%s: event 6 not left once", what));
endtask

task automatic t_timeout_shared();
  timeout_shared(32'h3800_0000, (Links)'(3), 1'b0);
  fresh('1);
  timeout_shared(32'h3800_0100, (Links)'(7), 1'b1);
endtask

// Event e on every link but link j, then e + 1 on every link, with the
// other links' e + 1 taken 8 to 18 cycles before link j's hold falls due at
// twice TIMEOUT. Link j's e + 1 goes to the slot that they opened without
// EVMM, whichever of the hold time-out and the three-quarter release lets
// it go, and its L is e + 1, unmarked. It joins, or is late where the
// slot has already closed. At least one trial joins by the hold time-out.
task automatic timeout_open(logic [31:0] base, int tmo, int link);
  logic      [31:0] e;
  longint           held;
  bit               evmm;
  int               by_timeout;
  int               result;
  sent_log_t        r;
  string            what;
  timeout    = STAMP_W'(tmo);
  use_sweep  = 1'b1;
  by_timeout = 0;
  sent.delete();
  send_event(base, link_en, cycle + 10);
  drain(20000);
  for (int trial = 0; trial < 6; trial++) begin
    what = $sformatf("open slot, TIMEOUT %0d, trial %0d", tmo, trial);
    e    = base + 1 + 32'(2 * trial);
    send_event(e, link_en & ~((Links)'(1) << link), cycle + 10);
    wait_cycles(4 * Links + 20);
    send(link, e + 1, cycle + 10);
    late_wait_hold(link, held);
    check(m_moved_at[link] == m_hold_at[link], $sformatf(
          "%s: G not newer than L at the hold decision", what));
    for (int k = 0; k < Links; k++) begin
      if (k != link && link_en[k]) send(k, e + 1, held + 2 * longint'(tmo) - 8 - 2 * trial);
    end
    drain(20000);
    result = result_of(link, e + 1);
    evmm   = 1'b0;
    foreach (outcomes[i]) begin
      if (outcomes[i].link == link && outcomes[i].own == e + 1) evmm = outcomes[i].evmm;
    end
    check((result == int'(R_JOIN) || result == int'(R_LATE)) && !evmm, $sformatf(
          "%s: link %0d fragment %08h decided %0d, EVMM %b", what, link, e + 1, result, evmm));
    late_expect_last(link, e + 1, what);
    late_expect_mark(link, 1'b0, what);
    check(closes_of(e + 1) == 1, $sformatf("%s: event e + 1 not left once", what));
    if (late_sent(link, e + 1, r) >= 0 && r.timed && result == int'(R_JOIN)) by_timeout++;
  end
  check(by_timeout > 0, $sformatf(
        "TIMEOUT %0d: no trial joined the open slot by the hold time-out", tmo));
  timeout = STAMP_W'(3000);
endtask

task automatic t_timeout_open();
  timeout_open(32'h3900_0000, 20, 1);
  fresh('1);
  timeout_open(32'h3900_0100, Slots / 4, Links - 1);
endtask

// The slot of the held L1ID has closed on its timeout before the hold falls
// due. The fragment is late there and never opens the slot again, L takes
// the held L1ID unmarked, and a copy of 5 behind it is held behind L.
task automatic t_timeout_late();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            behind;
  int            complete;
  int            with_evmm;
  base  = 32'h3A00_0000;
  start = cycle + 10;
  late_preamble(base, start);
  send_event(base + 5, link_en & ~(Links)'(1), start + 1000);
  send_event(base + 6, link_en & ~(Links)'(1), start + 1200);
  wait_closed(base + 6, 3 * int'(timeout));
  wait_cycles(200);
  check(m_state[slot_of(base+6)] == MS_RELEASED, "slot of 6 not released");
  send(0, base + 6, cycle + 10);
  late_wait_hold(0, held);
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, base + 6, 2 * longint'(timeout) + 2, 1'b0, "closed slot");
  drain(20000, 1'b0);
  check(result_of(0, base + 6) == int'(R_LATE), "held fragment not late in its closed slot");
  check(closes_of(base + 6) == 1, "closed event opened again");
  late_expect_last(0, base + 6, "closed slot");
  late_expect_mark(0, 1'b0, "closed slot");

  behind = seq_count("behind hold");
  send(0, base + 5, cycle + 10);
  wait_decided(0);
  wait_cycles(8);
  check(seq_count("behind hold") == behind + 1 && m_hold_kind[0] == H_BACK,
        "copy of 5 not held behind the unmarked L");
  send_event(base + 7, link_en, cycle + 10);
  drain(20000);
  expect_placed(0, base + 7, base + 7, 1'b0, "after the late hold");
  record_range(base + 7, 1, complete, with_evmm);
  check(complete == 1 && with_evmm == 0, "event 7 not complete without EVMM");
endtask

// One enabled link: a lone held fragment is placed at its own L1ID by the
// hold time-out, as an event that the link lost
task automatic t_timeout_single();
  logic   [31:0] base;
  longint        start;
  longint        held;
  close_t        c;
  int            link;
  link = Links - 1;
  set_link_en((Links)'(1) << link);
  wait_cycles(4);
  base      = 32'h3B00_0000;
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  sent.delete();
  start = cycle + 10;
  for (int e = 1; e <= 4; e++) send(link, base + e, start + 200 * (e - 1));
  send(link, base + 6, start + 200 * 4);
  late_wait_hold(link, held);
  wait_until(held + longint'(timeout) + 40);
  late_expect_sent(link, base + 6, longint'(timeout) + 2, 1'b0, "one link");
  drain(20000, 1'b0);
  expect_placed(link, base + 6, base + 6, 1'b0, "one link");
  check(result_of(link, base + 6) == int'(R_OPEN),
        "one link: held fragment did not open its event");
  late_expect_last(link, base + 6, "one link");
  late_expect_mark(link, 1'b0, "one link");
  send(link, base + 7, cycle + 10);
  drain(20000);
  expect_placed(link, base + 7, base + 7, 1'b0, "one link, next");
  void'(seq_close_at(base + 6, c));
  check(closes_of(base + 6) == 1 && !c.tout && closes_of(base + 5) == 0,
        "one link: event 6 not left once complete, or 5 opened");
  set_link_en('1);
  wait_cycles(4);
endtask

// Several chips. A lone held L1ID newer than G is dropped into WINDOW by
// every chip. One not newer than G, whose slot has closed on the owner, is
// late on the owner and a foreign placement elsewhere, and L takes it.
task automatic chips_timeout(int n, bit own);
  logic   [31:0] base;
  logic   [31:0] x;
  longint        start;
  longint        held;
  int            behind;
  string         what;

  // Newer than G
  base = 32'h3C00_0040;
  x    = base + 6;
  what = $sformatf("N %0d, %s, newer than G", n, own ? "owner" : "other chip");
  chip_restart(n, own ? int'(x % 32'(n)) : int'((x + 1) % 32'(n)), base - 1);
  check(owned(x) == own, $sformatf("%s: wrong chip index", what));
  start = cycle + 10;
  late_preamble(base, start);
  send(0, x, start + 1200);
  late_wait_hold(0, held);
  wait_until(held + longint'(timeout) + 40);
  late_expect_sent(0, x, longint'(timeout) + 2, 1'b0, what);
  late_expect_window(0, x, what);
  late_expect_last(0, base + 4, what);
  late_expect_mark(0, 1'b0, what);
  send_event(base + 5, link_en, cycle + 10);
  drain(20000);
  late_expect_last(0, base + 5, what);
  check(closes_of(x) == 0, $sformatf("%s: held L1ID opened its event", what));

  // Not newer than G
  base = 32'h3C00_0140;
  x    = base + 6;
  what = $sformatf("N %0d, %s, not newer than G", n, own ? "owner" : "other chip");
  chip_restart(n, own ? int'(x % 32'(n)) : int'((x + 1) % 32'(n)), base - 1);
  start = cycle + 10;
  late_preamble(base, start);
  for (int e = 5; e <= 7; e++) begin
    send_event(base + e, link_en & ~(Links)'(1), start + 1000 + 200 * (e - 5));
  end
  wait_until(start + 1400 + longint'(timeout) + 2 * Slots + 300);
  check(m_ref == base + 7 && !m_any_open(), $sformatf("%s: G not at 7 or a slot open", what));
  send(0, x, cycle + 10);
  late_wait_hold(0, held);
  wait_until(held + 2 * longint'(timeout) + 40);
  late_expect_sent(0, x, 2 * longint'(timeout) + 2, 1'b0, what);
  drain(20000, 1'b0);
  check(result_of(0, x) == int'(own ? R_LATE : R_FOREIGN), $sformatf(
        "%s: held fragment %s", what, own ? "not late in its closed slot" : "not placed as foreign"
        ));
  check(closes_of(x) == int'(own), $sformatf("%s: event %08h left %0d times", what, x, closes_of(x)
        ));
  late_expect_last(0, x, what);
  late_expect_mark(0, 1'b0, what);

  behind = seq_count("behind hold");
  send(0, base + 5, cycle + 10);
  wait_decided(0);
  wait_cycles(8);
  check(seq_count("behind hold") == behind + 1 && m_hold_kind[0] == H_BACK, $sformatf(
        "%s: copy of 5 not held behind the unmarked L", what));
  send(0, base + 7, cycle + 10);
  send_event(base + 8, link_en, cycle + 300);
  drain(20000);
  late_expect_last(0, base + 8, what);
  chips      = 1;
  chip_index = 0;
endtask

task automatic t_chips_timeout(int n);
  chips_timeout(n, 1'b0);
  chips_timeout(n, 1'b1);
  reset_dut();
endtask

// Returns 1 when the scenario is one of this file's
function automatic bit late_scenario_known(string name);
  return name inside {"assemble_seq_late_lost", "assemble_seq_late_mark",
                      "assemble_seq_late_moved", "assemble_seq_late_joint",
                      "assemble_seq_late_again", "assemble_seq_late_resolved",
                      "assemble_seq_late_unmoved", "assemble_seq_late_spacing",
                      "assemble_seq_late_adjacent", "assemble_seq_late_random_reduced",
                      "assemble_seq_late_random_full", "assemble_seq_timeout_lone",
                      "assemble_seq_timeout_shared", "assemble_seq_timeout_open",
                      "assemble_seq_timeout_late", "assemble_seq_timeout_single",
                      "assemble_chips_timeout2", "assemble_chips_timeout3"};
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
    "assemble_seq_timeout_lone":        t_timeout_lone();
    "assemble_seq_timeout_shared":      t_timeout_shared();
    "assemble_seq_timeout_open":        t_timeout_open();
    "assemble_seq_timeout_late":        t_timeout_late();
    "assemble_seq_timeout_single":      t_timeout_single();
    "assemble_chips_timeout2":          t_chips_timeout(2);
    "assemble_chips_timeout3":          t_chips_timeout(3);
    default:                            check(1'b0, {"unknown scenario ", name});
  endcase
endtask
