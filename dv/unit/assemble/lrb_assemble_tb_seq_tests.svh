// ============================================================================
// lrb_assemble_tb_seq_tests.svh
// Hold time-out, ECR and half-range scenarios
// ============================================================================

// Cycle in which the first commit of each L1ID was taken
longint seq_first_take[logic [31:0]];

always @(posedge clk) begin
  if (rst_n && commit_valid && commit_ready && !seq_first_take.exists(commit.l1id)) begin
    seq_first_take[commit.l1id] = cycle;
  end
end

// Link that carries the damaged copy in the ECR scenarios
function automatic int seq_damaged_link();
  return (Links > 5) ? 5 : 1;
endfunction

// Cycle in which a record of the L1ID was taken from the close queue, or -1
function automatic longint seq_close_at(logic [31:0] l1id, output close_t c);
  c = '0;
  foreach (closes[i]) begin
    if (closes[i].close.l1id == l1id) begin
      c = closes[i].close;
      return closes[i].at;
    end
  end
  return -1;
endfunction

// The event left once, complete with every link in the mask, no later than
// TIMEOUT + slots + 16 cycles after its first commit
function automatic void seq_expect_bound(logic [31:0] l1id, logic [Links-1:0] mask, string what);
  close_t c;
  longint at;
  longint first;
  at    = seq_close_at(l1id, c);
  first = seq_first_take.exists(l1id) ? seq_first_take[l1id] : -1;
  check(closes_of(l1id) == 1 && !c.tout && c.present == MAX_LINKS'(mask), $sformatf(
        "%s: event %08h left %0d times, TOUT %b, present %b",
        what,
        l1id,
        closes_of(
            l1id
        ),
        c.tout,
        c.present
        ));
  check(first >= 0 && at >= 0 && at - first <= longint'(timeout) + Slots + 16, $sformatf(
        "%s: event %08h closed %0d cycles after its first commit, bound %0d",
        what,
        l1id,
        at - first,
        longint'(timeout) + Slots + 16
        ));
endfunction

// Events 1 to 4 on every enabled link 200 cycles apart, event 5 on none and
// event 6 200 cycles after event 4, then silence. Event 6 is held on every
// link and placed by the hold time-out, every link's fragment with the first.
task automatic t_seq_lost_all();
  logic   [31:0] base;
  longint        start;
  base      = 32'h2600_0000;
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  start     = cycle + 10;
  for (int e = 1; e <= 4; e++) send_event(base + e, link_en, start + 200 * (e - 1));
  send_event(base + 6, link_en, start + 200 * 4);
  wait_cycles(200 * 4 + 200);
  check(closes_of(base + 6) == 0 && seq_count("hold") == $countones(link_en),
        "event 6 not held on every link");
  wait_cycles(9000);
  drain(20000);
  for (int k = 0; k < Links; k++) begin
    if (link_en[k]) expect_placed(k, base + 6, base + 6, 1'b0, "lost on every link");
  end
  seq_expect_bound(base + 6, link_en, "lost on every link");
  check(closes_of(base + 5) == 0, "event 5 opened");
  check(seq_count("timeout release") >= 1, "no hold time-out");
  check(seq_count("timeout release") + seq_count("aged release") == $countones(link_en), $sformatf(
        "%0d placed by their own time-out, %0d by another link's",
        seq_count(
            "timeout release"
        ),
        seq_count(
            "aged release"
        )
        ));
endtask

// The same with one enabled link, and a second loss on it
task automatic t_seq_lost_one();
  logic   [31:0] base;
  longint        start;
  set_link_en((Links)'(1));
  wait_cycles(4);
  base      = 32'h2700_0000;
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  start     = cycle + 10;
  for (int e = 1; e <= 4; e++) send(0, base + e, start + 200 * (e - 1));
  send(0, base + 6, start + 200 * 4);
  wait_cycles(200 * 4 + 9000);
  drain(20000);
  expect_placed(0, base + 6, base + 6, 1'b0, "lost on the one link");
  seq_expect_bound(base + 6, (Links)'(1), "lost on the one link");

  // Two lost, then one placed in sequence after the time-out
  start = cycle + 10;
  send(0, base + 9, start);
  send(0, base + 10, start + 4000);
  drain(20000);
  expect_placed(0, base + 9, base + 9, 1'b0, "second loss");
  expect_placed(0, base + 10, base + 10, 1'b0, "after the second loss");
  seq_expect_bound(base + 9, (Links)'(1), "second loss");
  check(closes_of(base + 7) == 0 && closes_of(base + 8) == 0, "lost events opened");
  check(seq_count("timeout release") == 2 && seq_count("damaged") == 0,
        "losses not placed by the time-out");
  set_link_en('1);
endtask

// A hold that the next fragment resolves keeps its outcome up to the
// time-out, which acts at twice the timeout once G has passed L
task automatic t_seq_hold_kept();
  logic   [31:0] base;
  longint        start;
  longint        held;
  int            complete;
  int            with_evmm;
  base      = 32'h2800_0000;
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;

  // One enabled link: damaged copy of event 5, next fragment 200 cycles
  // before the time-out, placed at L + 1 with EVMM
  set_link_en((Links)'(1));
  wait_cycles(4);
  start = cycle + 10;
  for (int e = 1; e <= 4; e++) send(0, base + e, start + 200 * (e - 1));
  send(0, base + 5 + 16, start + 200 * 4);
  send(0, base + 6, start + 200 * 4 + int'(timeout) - 200);
  drain(20000);
  expect_placed(0, base + 5 + 16, base + 5, 1'b1, "resolved before the time-out");
  expect_placed(0, base + 6, base + 6, 1'b0, "after the damaged copy");
  check(seq_count("damaged") == 1 && seq_count("timeout release") == 0,
        "hold not resolved by the next fragment");
  check(closes_of(base + 5 + 16) == 0, "damaged L1ID opened an event");

  // The same with the next fragment after the time-out: the held fragment
  // has been placed at its own L1ID, and the next one follows it
  start = cycle + 10;
  send(0, base + 7 + 16, start);
  send(0, base + 8 + 16, start + int'(timeout) + 300);
  drain(20000);
  expect_placed(0, base + 7 + 16, base + 7 + 16, 1'b0, "placed by the time-out");
  expect_placed(0, base + 8 + 16, base + 8 + 16, 1'b0, "after the time-out");
  check(seq_count("timeout release") == 1, "hold time-out not taken");
  foreach (outcomes[i]) begin
    if (outcomes[i].own == base + 7 + 16 && outcomes[i].result == R_OPEN) begin
      check(
          outcomes[i].at < seq_first_take[base+8+16] &&
                outcomes[i].at - start <= longint'(timeout) + 16,
          $sformatf(
          "held fragment placed %0d cycles after it was sent, next one taken after %0d",
          outcomes[i].at - start,
          seq_first_take[base+8+16] - start
          ));
    end
  end
  set_link_en('1);
  wait_cycles(4);
  drain(20000);

  // Every link: link 1's copy of event 10 is damaged forward and the link
  // then pauses for almost twice the time-out. The other links move G past
  // link 1's L, so the hold waits for the link's next fragment and the
  // damaged L1ID never opens an event.
  fresh('1);
  base  = base + 32'h100;
  start = cycle + 10;
  for (int e = 0; e < 10; e++) send_event(base + e, '1, start + 200 * e);
  for (int k = 0; k < Links; k++) begin
    if (k == 1) send(k, base + 10 + 20, start + 2000);
    else send(k, base + 10, start + 2000 + k);
  end
  late_wait_hold(1, held);
  wait_until(held + 2 * longint'(timeout) - 200);
  check(seq_count("timeout release") == 1 && seq_count("late release") == 0,
        "hold released before twice the time-out although G passed L");
  check(m_hold_kind[1] == H_AHEAD, "hold of link 1 not kept");
  for (int k = 0; k < Links; k++) send(k, base + 11, cycle + 10 + k);
  drain(20000, 1'b0);
  // Its event has timed out, so the copy placed at L + 1 is late
  check(result_of(1, base + 10) == int'(R_LATE), "damaged copy not placed at L + 1");
  check(closes_of(base + 10) == 1 && closes_of(base + 10 + 20) == 0,
        "damaged L1ID opened an event");
  record_range(base + 11, 1, complete, with_evmm);
  check(complete == 1, "event after the damaged copy not complete");
endtask

// Every link sends 0x01000000 to 0x01000008, 200 cycles apart
task automatic seq_ecr_preamble(logic [31:0] epoch);
  longint start;
  start = cycle + 10;
  for (int e = 0; e <= 8; e++) send_event(epoch + e, link_en, start + 200 * e);
  drain(20000, 1'b0);
endtask

// Four events 250 cycles apart, with the damaged link's copy of the first
// replaced
task automatic seq_ecr_events(logic [31:0] first, logic [31:0] damaged);
  longint start;
  start = cycle + 10;
  for (int e = 0; e < 4; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (!link_en[k]) continue;
      if (k == seq_damaged_link() && e == 0) send(k, damaged, start + k);
      else send(k, first + e, start + 250 * e + k);
    end
  end
  drain(20000, 1'b0);
endtask

// Every owned event of the four left once and complete, and only the first
// carries EVMM, on the damaged link
function automatic void seq_expect_ecr(logic [31:0] first, logic [31:0] damaged, string what);
  int complete;
  int with_evmm;
  int owned_events;
  owned_events = 0;
  for (int e = 0; e < 4; e++) begin
    owned_events += int'(owned(first + e));
    check(closes_of(first + e) == int'(owned(first + e)), $sformatf(
          "%s: event %08h left %0d times", what, first + e, closes_of(first + e)));
  end
  record_range(first, 4, complete, with_evmm);
  check(complete == owned_events && with_evmm == 1, $sformatf(
        "%s: %0d of %0d events complete, %0d placements with EVMM",
        what,
        complete,
        owned_events,
        with_evmm
        ));
  if (owned(first)) begin
    expect_placed(seq_damaged_link(), damaged, first, 1'b1, what);
  end else begin
    check(foreign_of(seq_damaged_link(), first) == 1, $sformatf(
          "%s: damaged copy not placed at %08h of another chip", what, first));
  end
  // The damaged copy of case b carries the L1ID of a later event, so the
  // undamaged fragments are found by placement as well as by own L1ID
  for (int e = 1; e < 4; e++) begin
    bit found;
    found = 1'b0;
    foreach (outcomes[i]) begin
      found |= outcomes[i].link == seq_damaged_link() && outcomes[i].own == first + e &&
          outcomes[i].l1id == first + e && !outcomes[i].evmm &&
          outcomes[i].result == (owned(first + e) ? R_JOIN : R_FOREIGN);
    end
    check(found, $sformatf(
          "%s: fragment %08h of link %0d not placed at its own L1ID",
          what,
          first + e,
          seq_damaged_link()
          ));
  end
  check(n_result[R_LATE] == 0 && n_result[R_DUP] == 0, $sformatf(
        "%s: %0d late, %0d duplicates", what, n_result[R_LATE], n_result[R_DUP]));
endfunction

// Case a: the damaged copy lies outside the window, waits as a candidate and
// is judged again when the link's next fragment, E + 1, arrives
task automatic t_seq_ecr_candidate(int n = 1, int k = 0);
  chips      = n;
  chip_index = k;
  timeout    = STAMP_W'(3000);
  use_sweep  = 1'b1;
  reset_dut();
  seq_ecr_preamble(32'h0100_0000);
  outcomes.delete();
  closes.delete();
  n_result = '{default: 0};
  seq_ecr_events(32'h0200_0000, 32'h1200_0000);
  check(seq_count("step ecr") == 1, "candidate not placed at the first L1ID after the ECR");
  seq_expect_ecr(32'h0200_0000, 32'h1200_0000, $sformatf("candidate, N %0d chip %0d", n, k));
  chips      = 1;
  chip_index = 0;
endtask

// Case b: the damaged copy lies inside the window, is held ahead, and the
// link's next fragment, E + 1, shows that it crossed the ECR
task automatic t_seq_ecr_held();
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  seq_ecr_preamble(32'h0100_0000);
  seq_ecr_events(32'h0200_0000, 32'h0200_0000);
  wait_cycles(500);
  outcomes.delete();
  closes.delete();
  n_result = '{default: 0};
  seq_ecr_events(32'h0300_0000, 32'h0300_0003);
  check(seq_count("damaged ecr") == 1, "held fragment not placed at the first L1ID after the ECR");
  seq_expect_ecr(32'h0300_0000, 32'h0300_0003, "held ahead");
endtask

// A damaged copy behind L, resolved by E + 1
task automatic t_seq_ecr_behind();
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  seq_ecr_preamble(32'h0100_0000);
  outcomes.delete();
  closes.delete();
  n_result = '{default: 0};
  seq_ecr_events(32'h0200_0000, 32'h0100_0002);
  check(seq_count("back ecr") == 1, "fragment behind L not placed at the first L1ID after the ECR");
  seq_expect_ecr(32'h0200_0000, 32'h0100_0002, "behind L");
endtask

// Ten events on every link, with link 1's fragment of event 4 replaced by
// the one given and followed by a fragment exactly 2^31 ahead of the link's
// L, base + 3
function automatic void seq_half_stream(logic [31:0] base, logic [31:0] fourth);
  longint start;
  start = cycle + 10;
  for (int e = 0; e < 10; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k == 1 && e == 4) begin
        send(k, fourth, start + 30 * e + k);
        send(k, base + 3 + 32'h8000_0000, start + 30 * e + k + 10);
      end else begin
        send(k, base + e, start + 30 * e + k);
      end
    end
  end
endfunction

// Link 1's replaced fragment takes event 4 with EVMM, the fragment 2^31
// ahead is dropped, and every event leaves complete
function automatic void seq_expect_half(logic [31:0] base, logic [31:0] fourth, string what);
  int complete;
  int with_evmm;
  expect_placed(1, fourth, base + 4, 1'b1, what);
  placed_as_none(1, base + 3 + 32'h8000_0000);
  for (int e = 5; e < 10; e++) expect_placed(1, base + e, base + e, 1'b0, what);
  check(closes_of(fourth) == 0 && closes_of(base + 3 + 32'h8000_0000) == 0, $sformatf(
        "%s: event opened at a damaged L1ID", what));
  record_range(base, 10, complete, with_evmm);
  check(complete == 10 && with_evmm == 1, $sformatf(
        "%s: %0d of 10 events complete, %0d with EVMM", what, complete, with_evmm));
  check(seq_count("drop") == 1, $sformatf("%s: stale candidate not dropped once", what));
  check(seq_count("window drop") == 0, $sformatf("%s: fragment dropped outside the window", what));
endfunction

// Link 1 holds a candidate outside the window when its next fragment comes
// exactly 2^31 after L. That is newer than L + 1, so the candidate is not
// stale and is placed at L + 1 with EVMM. The fragment 2^31 ahead becomes a
// candidate itself and is dropped as stale when the link's L + 1 follows.
task automatic t_seq_edge_half_range();
  logic [31:0] base;
  logic [31:0] fourth;
  base   = 32'h3400_0100;
  fourth = (base ^ 32'h0040_0000) + 4;
  seq_half_stream(base, fourth);
  drain(20000, 1'b0);
  check(seq_count("unvote") == 2 && seq_count("step") == 1,
        "candidate not judged again and placed at L + 1");
  seq_expect_half(base, fourth, "candidate before a fragment 2^31 ahead");
endtask

// The same with link 1's fragment of event 4 behind L. It is held, and the
// next fragment 2^31 after L is newer than L + 1, so the held one goes to
// L + 1 with EVMM.
task automatic t_seq_edge_half_back();
  logic [31:0] base;
  logic [31:0] fourth;
  base   = 32'h3500_0100;
  fourth = base - 7;
  seq_half_stream(base, fourth);
  drain(20000, 1'b0);
  check(seq_count("behind hold") == 1 && seq_count("back") == 1 && seq_count("back extra") == 0,
        "fragment behind L not held and placed at L + 1");
  seq_expect_half(base, fourth, "behind L before a fragment 2^31 ahead");
endtask

// Link 0 ends at L = Q + 2 inside the window through the value G had before
// a step of its top byte, and then sends X = L + 2^31 inside the window
// around the new G. X is newer than L + 1, so it is held ahead and resolved
// as a skip by X + 1. Its slot still holds the tag L, exactly 2^31 from X,
// so X is late there, and X + 1 follows in sequence.
task automatic t_seq_edge_half_ahead();
  logic   [31:0] base;
  logic   [31:0] q;
  logic   [31:0] x;
  longint        start;
  base      = 32'h3600_0100;
  q         = base + 7 + 32'h8000_0000;
  x         = q + 2 + 32'h8000_0000;
  timeout   = STAMP_W'(3000);
  use_sweep = 1'b1;
  start     = cycle + 10;
  for (int e = 0; e <= 4; e++) send_event(base + e, link_en, start + 200 * e);
  drain(20000);

  // Links 0 to 2 take G to Q by the vote, and link 3 stays at base + 4
  start = cycle + 10;
  for (int e = 0; e <= 2; e++) send_event(q + e, link_en & (Links)'(7), start + 200 * e);
  drain(20000);
  check(m_ref_valid && m_ref == q + 2 && m_last[0] == q + 2 && m_last[3] == base + 4,
        "G and L not at Q + 2 and base + 4");

  // Link 3's L + 1 lies 2^31 - 4 after G and moves it across the top byte
  send(3, base + 5, cycle + 10);
  wait_decided(3);
  wait_cycles(8);
  check(m_ref == base + 5 && m_ref_old_valid && m_ref_old == q + 2 && x - m_ref == 4,
        "G not moved to base + 5 with Q + 2 before it");

  // X, then X + 1
  send(0, x, cycle + 10);
  wait_decided(0);
  wait_cycles(8);
  check(m_hold_kind[0] == H_AHEAD && m_hold[0].l1id == x, "X not held ahead of L + 1");
  send(0, x + 1, cycle + 10);
  drain(20000, 1'b0);
  check(seq_count("skip") == 1 && seq_count("behind hold") == 0, "X not resolved as a skip");
  check(seq_count("drop") == 0 && seq_count("window drop") == 0, "fragment of link 0 dropped");
  check(result_of(0, x) == int'(R_LATE), "X not late in the slot of its L");
  expect_placed(0, x + 1, x + 1, 1'b0, "after X");
  check(m_last[0] == x + 1 && !m_mark[0], "L of link 0 not X + 1");
  drain(20000);
endtask

// Returns 1 when the scenario is one of this file's
function automatic bit seq_scenario_known(string name);
  return name inside {"assemble_seq_lost_all", "assemble_seq_lost_one", "assemble_seq_hold_kept",
                      "assemble_seq_ecr_candidate", "assemble_seq_ecr_held",
                      "assemble_seq_ecr_behind", "assemble_seq_ecr_chips3",
                      "assemble_seq_ecr_foreign3", "assemble_seq_edge_half_range",
                      "assemble_seq_edge_half_back", "assemble_seq_edge_half_ahead"};
endfunction

task automatic run_seq_scenario(string name);
  case (name)
    "assemble_seq_lost_all":        t_seq_lost_all();
    "assemble_seq_lost_one":        t_seq_lost_one();
    "assemble_seq_hold_kept":       t_seq_hold_kept();
    "assemble_seq_ecr_candidate":   t_seq_ecr_candidate();
    "assemble_seq_ecr_held":        t_seq_ecr_held();
    "assemble_seq_ecr_behind":      t_seq_ecr_behind();
    // 0x0200_0000 mod 3 is 2, so the step back from E + 1 wraps the remainder
    "assemble_seq_ecr_chips3":      t_seq_ecr_candidate(3, 2);
    "assemble_seq_ecr_foreign3":    t_seq_ecr_candidate(3, 0);
    "assemble_seq_edge_half_range": t_seq_edge_half_range();
    "assemble_seq_edge_half_back":  t_seq_edge_half_back();
    "assemble_seq_edge_half_ahead": t_seq_edge_half_ahead();
    default:                        check(1'b0, {"unknown scenario ", name});
  endcase
endtask
