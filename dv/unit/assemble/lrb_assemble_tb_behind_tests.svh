// ============================================================================
// lrb_assemble_tb_behind_tests.svh
// Scenarios of a fragment held behind L
// ============================================================================

// Cycles from a hold decision, or an opening, to the decision of a fragment
// let go at once
localparam int BehindSoon = 16;

// ==========================================================================
// Common tasks
// ==========================================================================

// Look-ups of the slot of L + 1 for a link from a cycle on
function automatic int behind_probes(int link, longint since);
  int n;
  n = 0;
  foreach (probes[i]) begin
    if (probes[i].link == link && probes[i].at >= since) n++;
  end
  return n;
endfunction

// Cycle of the decision that placed a fragment by its own L1ID, or -1
function automatic longint behind_placed_at(int link, logic [31:0] own);
  foreach (outcomes[i]) begin
    if (outcomes[i].link == link && outcomes[i].own == own &&
        outcomes[i].result inside {R_OPEN, R_JOIN, R_FOREIGN}) begin
      return outcomes[i].at;
    end
  end
  return -1;
endfunction

// Held fragment of a link sent back from a hold behind L, or -1
function automatic longint behind_sent(int link, longint since, output sent_log_t r);
  r = '{link: -1, l1id: '0, at: -1, after: -1, evmm: 1'b0, timed: 1'b0};
  foreach (back_sent[i]) begin
    if (back_sent[i].link == link && back_sent[i].at >= since) begin
      r = back_sent[i];
      return r.at;
    end
  end
  return -1;
endfunction

// Waits for a hold behind L on every link of the mask and returns the cycle
// of each hold decision
task automatic behind_wait_holds(logic [Links-1:0] mask, output longint held[Links]);
  longint             start;
  logic   [Links-1:0] seen;
  start = cycle;
  seen  = '0;
  for (int k = 0; k < Links; k++) held[k] = -1;
  while ((seen & mask) != mask) begin
    for (int k = 0; k < Links; k++) begin
      if (mask[k] && !seen[k] && m_hold_kind[k] == H_BACK) begin
        seen[k] = 1'b1;
        held[k] = m_hold_cycle[k];
      end
    end
    if ((seen & mask) == mask) break;
    @(negedge clk);
    if (cycle - start > 4000) begin
      check(1'b0, $sformatf("links %b never held a fragment behind L, seen %b", mask, seen));
      return;
    end
  end
endtask

// Waits until no link of the mask holds a fragment behind L, with a cycle
// limit
task automatic behind_wait_free(logic [Links-1:0] mask, longint limit);
  longint start;
  bit     holding;
  start = cycle;
  forever begin
    holding = 1'b0;
    for (int k = 0; k < Links; k++) holding |= mask[k] && m_hold_kind[k] == H_BACK;
    if (!holding) break;
    @(negedge clk);
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("links %b still hold behind L after %0d cycles", mask, limit));
      return;
    end
  end
endtask

task automatic behind_wait_hold(int link, output longint at);
  longint held[Links];
  behind_wait_holds((Links)'(1) << link, held);
  at = held[link];
endtask

// The fragment took L + 1 with EVMM in the open slot, the event left once
// and complete, and L is L + 1, unmarked
function automatic void behind_expect_joined(int link, logic [31:0] own, logic [31:0] l1id,
                                             string what);
  close_t c;
  expect_placed(link, own, l1id, 1'b1, what);
  check(result_of(link, l1id) == int'(R_JOIN), $sformatf(
        "%s: link %0d did not join the open slot of %08h", what, link, l1id));
  void'(seq_close_at(l1id, c));
  check(closes_of(l1id) == 1 && !c.tout && c.present == MAX_LINKS'(link_en), $sformatf(
        "%s: event %08h left %0d times, TOUT %b, present %b",
        what,
        l1id,
        closes_of(
            l1id
        ),
        c.tout,
        c.present
        ));
  late_expect_last(link, l1id, what);
  late_expect_mark(link, 1'b0, what);
endfunction

// Damaged copies carry L1IDs below the first event of the scenario, each
// used once, so that a copy is found by its own L1ID
logic [31:0] behind_base;
int behind_copies;

function automatic logic [31:0] behind_copy();
  behind_copies++;
  return behind_base - 32'(behind_copies);
endfunction

// Timeout of the reference vote, with the oldest fragment offered first
function automatic void behind_setup();
  timeout     = STAMP_W'(3000);
  use_sweep   = 1'b1;
  pick_oldest = 1'b1;
  probes.delete();
  back_sent.delete();
endfunction

// Primes the reference at the L1ID given
task automatic behind_start(logic [31:0] l1id);
  behind_setup();
  behind_base   = l1id;
  behind_copies = 0;
  prime(l1id);
endtask

// Restarts the design as the chip of n that owns the L1ID given, or as the
// next chip, and primes the reference a little before it
task automatic behind_chip(int n, logic [31:0] l1id, bit own, logic [31:0] first);
  behind_setup();
  behind_base   = first;
  behind_copies = 0;
  chip_restart(n, int'((l1id + (own ? 0 : 1)) % 32'(n)), first);
  timeout = STAMP_W'(Slots);
endtask

// Link of the damaged copies in the single-link scenarios
function automatic int behind_link();
  return (Links > 4) ? 7 : 1;
endfunction

// ==========================================================================
// Scenarios
// ==========================================================================

// e on every link, then e + 1 on every other link, and after them, by the
// delay given, a copy behind L on the link given. The slot of e + 1 is open
// when the hold begins, and the look-up of L + 1 must let the copy go at
// once into that slot, at e + 1 with EVMM.
task automatic behind_open_trial(logic [31:0] e, int link, int delay, string what);
  logic   [31:0] copy;
  longint        held;
  longint        opened;
  longint        at;
  int            slot;
  int            released;
  int            dropped;
  slot = slot_of(e + 1);
  send_event(e, link_en, cycle + 2);
  drain(4000, 1'b0);
  released = seq_count("aged back release");
  dropped  = seq_count("back drop");

  send_event(e + 1, link_en & ~((Links)'(1) << link), cycle + 4);
  copy = behind_copy();
  send(link, copy, cycle + 4 + delay);
  behind_wait_hold(link, held);
  opened = m_open_at[slot];
  check(m_state[slot] == MS_OPEN && m_tag[slot] == e + 1 && opened <= held, $sformatf(
        "%s: slot of L + 1 not open when the hold began", what));
  behind_wait_free((Links)'(1) << link, 4000);
  drain(4000, 1'b0);

  behind_expect_joined(link, copy, e + 1, what);
  at = behind_placed_at(link, copy);
  check(at >= 0 && at - held <= BehindSoon, $sformatf(
        "%s: held copy decided %0d cycles after its hold, slot open %0d cycles before it",
        what,
        at - held,
        held - opened
        ));
  check(behind_probes(link, held) == 1, $sformatf(
        "%s: %0d look-ups of L + 1 for link %0d", what, behind_probes(link, held), link));
  check(seq_count("aged back release") == released + 1 && seq_count("back drop") == dropped,
        $sformatf("%s: held copy not let go by its look-up", what));
endtask

// TIMEOUT of a quarter, a half and all of the slot count, with the copy
// behind L decided from just after the opening to half the timeout later
task automatic t_behind_open();
  logic [31:0] e;
  int          delays [3];
  int          trials;
  e = 32'h4100_0010;
  behind_start(e);
  trials = 0;
  for (int part = 2; part >= 0; part--) begin
    timeout = STAMP_W'(Slots >> part);
    delays  = '{1, int'(timeout) / 4, int'(timeout) / 2};
    foreach (delays[i]) begin
      if (i > 0 && delays[i] >= int'(timeout) - Links - 7) continue;
      e = e + 2;
      behind_open_trial(e, behind_link(), delays[i], $sformatf(
                        "open L + 1, TIMEOUT %0d, delay %0d", timeout, delays[i]));
      trials++;
    end
  end
  check(trials >= 7, $sformatf("only %0d trials", trials));
  drain(20000);
endtask

// Several links hold a copy behind L at once while the slot of L + 1 is
// open. Each is looked up and placed at L + 1 with EVMM, and the event
// leaves complete. In the second part close requests of an idle slot take
// the cycles of the hold decisions, so the look-ups wait together and must
// then go one a cycle, lowest link first.
task automatic t_behind_two();
  logic   [     31:0] e;
  logic   [Links-1:0] held_mask;
  int                 held_links[    $];
  logic   [     31:0] copies    [Links];
  longint             held      [Links];
  longint             taken;
  int                 first;
  int                 idle_slot;
  int                 in_order;
  string              what;
  if (Links > 4) held_links = '{2, 5, 9, 14};
  else held_links = '{1, 3};
  held_mask = '0;
  foreach (held_links[i]) held_mask[held_links[i]] = 1'b1;
  e = 32'h4200_0010;
  behind_start(e);

  for (int part = 0; part < 3; part++) begin
    longint since;
    bit     blocked;
    blocked = (part == 2);
    what = $sformatf("%0d links behind L, part %0d", held_links.size(), part);
    timeout = STAMP_W'(part == 0 ? Slots / 2 : Slots);
    if (blocked) begin
      drain(20000);
      use_sweep = 1'b0;
      m_probe_most = 0;
    end
    e = e + 2;
    foreach (held_links[i]) copies[i] = behind_copy();
    send_event(e, link_en, cycle + 2);
    drain(4000, 1'b0);
    since = cycle;

    // Copies in falling link order, after the opening fragments
    send_event(e + 1, link_en & ~held_mask, cycle + 4);
    for (int i = held_links.size() - 1; i >= 0; i--) begin
      send(held_links[i], copies[i], cycle + 5 + (held_links.size() - 1 - i));
    end
    if (blocked) begin
      first = held_links[held_links.size()-1];
      while (!m_busy[first]) @(negedge clk);
      taken     = cycle - 1;
      idle_slot = slot_of(e + 32'(Slots / 2));
      for (int j = 0; j < 8; j++) plan_close(taken + held_links.size() + j, idle_slot, 1'b0);
    end
    behind_wait_holds(held_mask, held);
    behind_wait_free(held_mask, 4000);
    drain(4000, 1'b0);

    foreach (held_links[i]) begin
      int     k;
      longint at;
      k  = held_links[i];
      at = behind_placed_at(k, copies[i]);
      behind_expect_joined(k, copies[i], e + 1, what);
      check(behind_probes(k, since) == 1, $sformatf(
            "%s: %0d look-ups of L + 1 for link %0d", what, behind_probes(k, since), k));
      if (!blocked) begin
        check(at >= 0 && at - held[k] <= BehindSoon + held_links.size(), $sformatf(
              "%s: copy of link %0d decided %0d cycles after its hold", what, k, at - held[k]));
      end
    end

    // Waiting look-ups, one a cycle in rising link order
    if (blocked) begin
      check(m_probe_most == held_links.size(), $sformatf(
            "%s: %0d look-ups waited together, expected %0d", what, m_probe_most, held_links.size()
            ));
      in_order = 0;
      foreach (probes[i]) begin
        if (probes[i].at < since) continue;
        check(in_order < held_links.size() && probes[i].link == held_links[in_order], $sformatf(
              "%s: look-up %0d for link %0d, expected link %0d",
              what,
              in_order,
              probes[i].link,
              (in_order < held_links.size()) ? held_links[in_order] : -1
              ));
        if (in_order > 0) begin
          check(probes[i].at == probes[i-1].at + 1, $sformatf(
                "%s: look-ups %0d cycles apart", what, probes[i].at - probes[i-1].at));
        end
        in_order++;
      end
      check(in_order == held_links.size(), $sformatf("%s: %0d look-ups", what, in_order));
      use_sweep = 1'b1;
    end
  end
  drain(20000);
endtask

// The copy behind L is held before any link sends L + 1, and the other
// links open the slot of L + 1 during the hold. Its look-up finds the slot
// closed, and the opening lets it go.
task automatic t_behind_opening();
  logic   [31:0] copy;
  logic   [31:0] e;
  longint        held;
  longint        opened;
  longint        at;
  int            link;
  int            slot;
  int            delays [3];
  string         what;
  link = behind_link();
  e    = 32'h4300_0010;
  behind_start(e);
  for (int part = 1; part >= 0; part--) begin
    timeout = STAMP_W'(Slots >> part);
    delays  = '{2, int'(timeout) / 4, int'(timeout) / 2};
    foreach (delays[i]) begin
      what = $sformatf("L + 1 opens during the hold, TIMEOUT %0d, delay %0d", timeout, delays[i]);
      e    = e + 2;
      slot = slot_of(e + 1);
      send_event(e, link_en, cycle + 2);
      drain(4000, 1'b0);
      copy = behind_copy();
      send(link, copy, cycle + 4);
      send_event(e + 1, link_en & ~((Links)'(1) << link), cycle + 4 + delays[i]);
      behind_wait_hold(link, held);
      check(m_state[slot] != MS_OPEN || m_tag[slot] != e + 1, $sformatf(
            "%s: slot of L + 1 already open at the hold", what));
      behind_wait_free((Links)'(1) << link, 4000);
      drain(4000, 1'b0);
      opened = m_open_at[slot];
      at     = behind_placed_at(link, copy);
      behind_expect_joined(link, copy, e + 1, what);
      check(opened > held && at >= 0 && at - opened <= BehindSoon, $sformatf(
            "%s: copy decided %0d cycles after the opening, %0d after its hold",
            what,
            at - opened,
            at - held
            ));
      check(behind_probes(link, held) == 1, $sformatf(
            "%s: %0d look-ups of L + 1", what, behind_probes(link, held)));
    end
  end
  drain(20000);
endtask

// No link sends L + 1. The copy behind L is looked up, finds no open slot,
// and is dropped into WINDOW once TIMEOUT has passed since its hold. It
// opens no event and L stays, so L + 1 then follows in sequence.
task automatic t_behind_unopened();
  logic      [31:0] copy;
  logic      [31:0] e;
  longint           held;
  int               link;
  int               dropped;
  sent_log_t        r;
  string            what;
  link = behind_link();
  e    = 32'h4400_0010;
  behind_start(e);
  for (int part = 2; part >= 0; part -= 2) begin
    timeout = STAMP_W'(Slots >> part);
    what    = $sformatf("L + 1 never opens, TIMEOUT %0d", timeout);
    e       = e + 1;
    send_event(e, link_en, cycle + 2);
    drain(4000, 1'b0);
    dropped = seq_count("back drop");
    copy = behind_copy();
    send(link, copy, cycle + 4);
    behind_wait_hold(link, held);
    behind_wait_free((Links)'(1) << link, longint'(timeout) + HoldSendLatest + 100);
    drain(4000, 1'b0);
    void'(behind_sent(link, held, r));
    check(
        r.at >= 0 && r.timed && r.after >= longint'(timeout) &&
              r.after <= longint'(timeout) + HoldSendLatest,
        $sformatf("%s: copy sent %0d cycles after its hold, drop %b", what, r.after, r.timed));
    check(seq_count("back drop") == dropped + 1 && seq_count("aged back release") == 0, $sformatf(
          "%s: copy not dropped", what));
    check(behind_probes(link, held) == 1, $sformatf(
          "%s: %0d look-ups of L + 1", what, behind_probes(link, held)));
    placed_as_none(link, copy);
    check(closes_of(e + 1) == 0, $sformatf("%s: held copy opened L + 1", what));
    late_expect_last(link, e, what);
    late_expect_mark(link, 1'b0, what);

    // L + 1 then follows in sequence on every link
    e = e + 1;
    send_event(e, link_en, cycle + 4);
    drain(4000, 1'b0);
    for (int k = 0; k < Links; k++) expect_placed(k, e, e, 1'b0, what);
    check(closes_of(e) == 1, $sformatf("%s: event after the drop not left once", what));
  end
  drain(20000);
endtask

// TIMEOUT above the slot count: no look-up. The copy behind L waits for
// the sweep's aged visit of the open slot of L + 1, at TIMEOUT minus the
// slot count when a quarter of TIMEOUT is less than the slot count, and at
// three quarters of TIMEOUT otherwise.
task automatic t_behind_long();
  logic   [31:0] copy;
  logic   [31:0] e;
  longint        held;
  longint        opened;
  longint        aged;
  longint        at;
  int            link;
  int            slot;
  int            timeouts[2];
  string         what;
  link     = behind_link();
  e        = 32'h4500_0010;
  timeouts = '{3 * Slots, 3000};
  behind_start(e);
  foreach (timeouts[i]) begin
    timeout = STAMP_W'(timeouts[i]);
    aged = (timeouts[i] / 4 < Slots) ? timeouts[i] - Slots : timeouts[i] - timeouts[i] / 4;
    what = $sformatf("TIMEOUT %0d above the slot count", timeouts[i]);
    e = e + 2;
    slot = slot_of(e + 1);
    send_event(e, link_en, cycle + 2);
    drain(4000, 1'b0);
    send_event(e + 1, link_en & ~((Links)'(1) << link), cycle + 4);
    copy = behind_copy();
    send(link, copy, cycle + 5);
    behind_wait_hold(link, held);
    opened = m_open_at[slot];
    check(m_state[slot] == MS_OPEN && m_tag[slot] == e + 1 && opened <= held, $sformatf(
          "%s: slot of L + 1 not open when the hold began", what));

    // Still held just before the slot is aged
    wait_until(opened + aged - 4);
    check(m_hold_kind[link] == H_BACK, $sformatf("%s: copy let go before the aged visit", what));
    behind_wait_free((Links)'(1) << link, aged + 4 * Slots);
    drain(4000, 1'b0);
    at = behind_placed_at(link, copy);
    behind_expect_joined(link, copy, e + 1, what);
    check(at - opened >= aged && at - opened <= aged + 2 * Slots + 32, $sformatf(
          "%s: copy decided %0d cycles after the opening, aged at %0d", what, at - opened, aged));
    check(behind_probes(link, held) == 0, $sformatf(
          "%s: %0d look-ups of L + 1", what, behind_probes(link, held)));
  end
  drain(20000);
endtask

// Several chips. Where this chip owns L + 1 the copy behind L is looked up
// and placed at once. Where another chip owns it there is no look-up: the
// copy goes to L + 1 as a foreign placement when the link's next fragment
// comes, or is dropped into WINDOW once TIMEOUT has passed since its hold.
task automatic t_chips_behind(int n);
  logic      [31:0] copy;
  logic      [31:0] e;
  longint           held;
  longint           at;
  int               link;
  int               found;
  int               resolved;
  int               dropped;
  sent_log_t        r;
  string            what;
  link = behind_link();

  // This chip owns L + 1
  e = 32'h4600_0021;
  behind_chip(n, e + 1, 1'b1, e - 1);
  behind_open_trial(e, link, 1, $sformatf("N %0d, owner of L + 1", n));

  // Another chip owns L + 1, and the link's next fragment resolves the copy
  e = 32'h4600_0121;
  what = $sformatf("N %0d, L + 1 of another chip, next fragment", n);
  behind_chip(n, e + 1, 1'b0, e - 1);
  check(!owned(e + 1), $sformatf("%s: wrong chip index", what));
  resolved = seq_count("back");
  send_event(e, link_en, cycle + 2);
  drain(4000, 1'b0);
  send_event(e + 1, link_en & ~((Links)'(1) << link), cycle + 4);
  copy = behind_copy();
  send(link, copy, cycle + 4 + Links);
  behind_wait_hold(link, held);
  wait_until(held + longint'(timeout) / 2);
  check(m_hold_kind[link] == H_BACK, $sformatf("%s: copy let go without a next fragment", what));
  send_event(e + 2, link_en, cycle + 2);
  behind_wait_free((Links)'(1) << link, 4000);
  drain(4000, 1'b0);
  found = 0;
  foreach (outcomes[i]) begin
    if (outcomes[i].link == link && outcomes[i].own == copy && outcomes[i].l1id == e + 1 &&
        outcomes[i].result == R_FOREIGN && outcomes[i].evmm) begin
      found++;
    end
  end
  check(found == 1 && seq_count("back") == resolved + 1, $sformatf(
        "%s: copy not placed once at L + 1 of the other chip with EVMM", what));
  check(behind_probes(link, held) == 0, $sformatf(
        "%s: %0d look-ups of L + 1", what, behind_probes(link, held)));
  at = behind_placed_at(link, e + 2);
  check(at >= 0, $sformatf("%s: next fragment not placed", what));
  late_expect_last(link, e + 2, what);
  check(closes_of(e + 1) == 0, $sformatf("%s: event of the other chip left here", what));

  // Another chip owns L + 1 and no fragment follows on the link
  e = 32'h4600_0221;
  what = $sformatf("N %0d, L + 1 of another chip, no next fragment", n);
  behind_chip(n, e + 1, 1'b0, e - 1);
  check(!owned(e + 1), $sformatf("%s: wrong chip index", what));
  dropped = seq_count("back drop");
  send_event(e, link_en, cycle + 2);
  drain(4000, 1'b0);
  send_event(e + 1, link_en & ~((Links)'(1) << link), cycle + 4);
  copy = behind_copy();
  send(link, copy, cycle + 4 + Links);
  behind_wait_hold(link, held);
  behind_wait_free((Links)'(1) << link, longint'(timeout) + HoldSendLatest + 100);
  drain(4000, 1'b0);
  void'(behind_sent(link, held, r));
  check(
      r.at >= 0 && r.timed && r.after >= longint'(timeout) &&
            r.after <= longint'(timeout) + HoldSendLatest,
      $sformatf("%s: copy sent %0d cycles after its hold, drop %b", what, r.after, r.timed));
  check(seq_count("back drop") == dropped + 1 && behind_probes(link, held) == 0, $sformatf(
        "%s: copy not dropped without a look-up", what));
  placed_as_none(link, copy);
  late_expect_last(link, e, what);
  late_expect_mark(link, 1'b0, what);
  send(link, e + 1, cycle + 4);
  send_event(e + 2, link_en, cycle + 8);
  drain(4000, 1'b0);
  late_expect_last(link, e + 2, what);

  chips      = 1;
  chip_index = 0;
  reset_dut();
endtask

// Returns 1 when the scenario is one of this file's
function automatic bit behind_scenario_known(string name);
  return name inside {"assemble_seq_behind_open", "assemble_seq_behind_two",
                      "assemble_seq_behind_opening", "assemble_seq_behind_unopened",
                      "assemble_seq_behind_long", "assemble_chips_behind2",
                      "assemble_chips_behind3"};
endfunction

task automatic run_behind_scenario(string name);
  case (name)
    "assemble_seq_behind_open":     t_behind_open();
    "assemble_seq_behind_two":      t_behind_two();
    "assemble_seq_behind_opening":  t_behind_opening();
    "assemble_seq_behind_unopened": t_behind_unopened();
    "assemble_seq_behind_long":     t_behind_long();
    "assemble_chips_behind2":       t_chips_behind(2);
    "assemble_chips_behind3":       t_chips_behind(3);
    default:                        check(1'b0, {"unknown scenario ", name});
  endcase
endtask
