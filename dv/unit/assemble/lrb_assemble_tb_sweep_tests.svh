// ============================================================================
// lrb_assemble_tb_sweep_tests.svh
// Close order and closure bound of the timeout sweep
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

// Waits for the first cycle of a sweep round
task automatic wait_round_start();
  @(negedge clk);
  while (u_timeout.round_pos_q != '0) @(negedge clk);
endtask

// The TOUT records, in the order they left, are first, first + 1 and so on
function automatic void check_tout_order(logic [31:0] ids[$]);
  int n;
  n = 0;
  foreach (closes[i]) begin
    if (!closes[i].close.tout) continue;
    if (n < ids.size()) begin
      check(closes[i].close.l1id == ids[n], $sformatf(
            "TOUT record %0d is %08h, expected %08h", n, closes[i].close.l1id, ids[n]));
    end
    n++;
  end
  check(n == ids.size(), $sformatf("%0d TOUT records, expected %0d", n, ids.size()));
endfunction

// Sets TIMEOUT so that the slots of ids fall due from a few cycles after the
// reference time of a later round, and within that round's slot count of
// cycles. Returns the reference time and the due time of the last slot.
task automatic due_together(logic [31:0] ids[$], int after, output longint ref_time,
                            output longint last_due);
  longint first_open;
  longint last_open;
  first_open = -1;
  last_open  = -1;
  foreach (ids[i]) begin
    longint at;
    at = m_open_at[slot_of(ids[i])];
    if (first_open < 0 || at < first_open) first_open = at;
    if (at > last_open) last_open = at;
  end
  check(last_open - first_open + after + 8 < Slots, $sformatf(
        "openings spread over %0d cycles", last_open - first_open));
  wait_round_start();
  ref_time = cycle + 2 * Slots;
  timeout  = STAMP_W'(ref_time + after - first_open);
  last_due = last_open + longint'(timeout);
endtask

// ============================================================================
// Tests
// ============================================================================

// Half the slots opened 25 cycles apart on every link but link 1, then
// TIMEOUT lowered in mid-round so that every one of them is overdue at once
task automatic t_sweep_filed();
  logic   [31:0] id;
  logic   [31:0] ids   [$];
  longint        start;
  timeout   = STAMP_W'(60000);
  use_sweep = 1'b1;
  id        = (Slots >= 256) ? 32'h0000_0105 : 32'h0000_0001;
  prime(id - 1);
  for (int e = 0; e < Slots / 2; e++) begin
    for (int k = 0; k < Links; k++) begin
      if (k != 1) send(k, id + 32'(e), cycle + 1 + 25 * e);
    end
    ids.push_back(id + 32'(e));
  end
  drain(25 * Slots / 2 + 2000, 1'b0);
  wait_cycles(300);
  start = cycle;
  while (int'(u_timeout.round_pos_q) != Slots / 4) @(negedge clk);
  timeout = STAMP_W'(300);
  while (closes.size() < Slots / 2 && cycle - start < 6 * Slots) @(negedge clk);
  check_tout_order(ids);
  timeout = MAX_TIMEOUT;
  drain(4000);
endtask

// Runs of consecutive L1IDs on separate links, opened interleaved, so that
// slots far apart in the round fall due within a cycle of each other. The
// running count makes them overdue; TIMEOUT is not written meanwhile.
task automatic t_sweep_running();
  logic   [31:0] id;
  logic   [31:0] ids        [$];
  int            runs;
  int            run_length;
  int            link;
  longint        ref_time;
  longint        last_due;
  use_sweep  = 1'b1;
  timeout    = MAX_TIMEOUT;
  id         = 32'h0A10_0000 + 32'(Slots - Slots / 4);
  runs       = Links - 1;
  run_length = 8;
  prime(id - 1);
  for (int j = 0; j < run_length; j++) begin
    for (int r = 0; r < runs; r++) begin
      link = (r == 0) ? 0 : r + 1;
      send(link, id + 32'(r * run_length + j), cycle + 1 + j);
    end
  end
  for (int e = 0; e < runs * run_length; e++) ids.push_back(id + 32'(e));
  drain(4000, 1'b0);
  due_together(ids, 8, ref_time, last_due);
  while (closes.size() < ids.size() && cycle < last_due + 4 * Slots) @(negedge clk);
  check_tout_order(ids);
  foreach (closes[i]) begin
    check(m_closed_at[closes[i].close.l1id] > ref_time + Slots, $sformatf(
          "%08h closed at %0d, before the round after the one at %0d",
          closes[i].close.l1id,
          m_closed_at[closes[i].close.l1id],
          ref_time
          ));
  end
  timeout = MAX_TIMEOUT;
  drain(4000);
endtask

// An event older than the oldest open one opens after it, behind the
// start of the rounds that have run since, and a TIMEOUT write in mid-round
// makes it overdue together with the newer ones
task automatic t_sweep_behind();
  logic   [31:0] id;
  logic   [31:0] ids   [$];
  longint        start;
  use_sweep = 1'b1;
  timeout   = MAX_TIMEOUT;
  id        = 32'h0A20_0000 + 32'(Slots - 4);
  prime(id - 1);
  for (int e = 4; e < 12; e++) send(0, id + 32'(e), cycle + 1 + e);
  drain(4000, 1'b0);
  wait_round_start();
  wait_round_start();
  wait_cycles(Slots / 4);
  send(2, id, cycle + 1);
  drain(4000, 1'b0);
  ids.push_back(id);
  for (int e = 4; e < 12; e++) ids.push_back(id + 32'(e));
  wait_cycles(Slots + 40);
  start = cycle;
  while (int'(u_timeout.round_pos_q) != 2) @(negedge clk);
  timeout = STAMP_W'(Slots);
  while (closes.size() < ids.size() && cycle - start < 6 * Slots) @(negedge clk);
  check_tout_order(ids);
  timeout = MAX_TIMEOUT;
  drain(4000);
endtask

// Closure bound at its worst case: the oldest and the newest slot that can
// be open at once fall due together just after a round's reference time, so
// the next round closes the newest last
task automatic t_sweep_bound();
  logic   [31:0] id;
  logic   [31:0] ids      [$];
  longint        ref_time;
  longint        last_due;
  longint        closed;
  use_sweep = 1'b1;
  timeout   = MAX_TIMEOUT;
  id        = 32'h0A30_0000 + 32'(Slots / 2);
  prime(id - 1);
  send(0, id, cycle + 1);
  send(2, id + 32'(Slots - 2), cycle + 1);
  drain(4000, 1'b0);
  ids.push_back(id);
  ids.push_back(id + 32'(Slots - 2));
  due_together(ids, 1, ref_time, last_due);
  wait_closed(id + 32'(Slots - 2), 6 * Slots + longint'(timeout));
  wait_cycles(2 * Slots);
  check_tout_order(ids);
  closed = m_closed_at.exists(id + 32'(Slots - 2)) ? m_closed_at[id+32'(Slots-2)] : -1;
  check(closed >= ref_time + 2 * Slots - 2, $sformatf(
        "newest slot closed at %0d, before the end of the round after %0d", closed, ref_time));
  timeout = MAX_TIMEOUT;
  drain(4000);
endtask
