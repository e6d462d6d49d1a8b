// ============================================================================
// lrb_tb_timeout_tests.svh
// Hold time-out drops and joins seen at the ports
// ============================================================================

// ============================================================================
// Records at the port
// ============================================================================

typedef struct {
  logic [L1ID_W-1:0] l1id;
  bit                tout;
  logic [LINKS-1:0]  present;
  logic [LINKS-1:0]  missing;
  logic [7:0]        summary[LINKS];
  longint unsigned   cycle;
  longint unsigned   last;
} timeout_record_t;

timeout_record_t timeout_records[$];
bit timeout_watching = 1'b0;

localparam longint unsigned TIMEOUT_PAUSE = 10000;

// TIME is calibrated by one APB read, whose value is sampled a few cycles
// before the read returns, so a stamp may map up to this much late
localparam longint unsigned TIMEOUT_STAMP_MARGIN = 8;

// Header beats of every record, taken from the stream and not from the model
task automatic timeout_watch();
  if (timeout_watching) return;
  timeout_watching = 1'b1;
  fork
    begin : watch
      timeout_record_t entry;
      rec_hdr0_t head;
      int unsigned beat;
      bit keep;
      beat = 0;
      keep = 1'b0;
      forever begin
        @(posedge clk);
        if (rst_n !== 1'b1) begin
          beat = 0;
          continue;
        end
        if (rec_tvalid !== 1'b1 || rec_tready !== 1'b1) continue;
        if (beat == 0) begin
          head          = rec_hdr0_t'(rec_tdata);
          keep          = head.kind == KIND_RECORD;
          entry.l1id    = head.l1id;
          entry.tout    = head.tout;
          entry.present = LINKS'(head.present);
          entry.missing = LINKS'(head.missing);
          entry.cycle   = cycle;
          foreach (entry.summary[k]) entry.summary[k] = '0;
        end else if (beat == 2) begin
          for (int k = 0; k < LINKS; k++) entry.summary[k] = rec_tdata[8*k+:8];
        end
        if (rec_tlast === 1'b1) begin
          entry.last = cycle;
          if (keep) timeout_records.push_back(entry);
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  join_none
endtask

function automatic int unsigned timeout_count(logic [L1ID_W-1:0] l1id, longint unsigned limit = '1);
  int unsigned count;
  count = 0;
  foreach (timeout_records[i]) begin
    if (timeout_records[i].l1id == l1id && timeout_records[i].cycle < limit) count++;
  end
  return count;
endfunction

// Exactly one record of l1id with the links of mask present, TOUT as given,
// the rest of the enabled links missing, and every summary byte zero
task automatic timeout_expect(string what, logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask,
                              bit tout);
  timeout_record_t entry;
  logic [LINKS-1:0] missing;
  int unsigned count;
  count = timeout_count(l1id);
  tb_check(count == 1, $sformatf("%s: %0d records of 0x%08h at the port", what, count, l1id));
  if (count == 0) return;
  foreach (timeout_records[i]) if (timeout_records[i].l1id == l1id) entry = timeout_records[i];
  $display("tb: %s: record 0x%08h from %0d to %0d, present 0x%04h missing 0x%04h TOUT %0b", what,
           l1id, entry.cycle, entry.last, entry.present, entry.missing, entry.tout);
  missing = tout ? ~mask : '0;
  tb_check(entry.tout == tout && entry.present == mask && entry.missing == missing, $sformatf(
           "%s: record 0x%08h present 0x%04h missing 0x%04h TOUT %0b, expected 0x%04h 0x%04h %0b",
           what,
           l1id,
           entry.present,
           entry.missing,
           entry.tout,
           mask,
           missing,
           tout
           ));
  for (int k = 0; k < LINKS; k++) begin
    tb_check(!entry.summary[k][ES_EVMM], $sformatf(
             "%s: record 0x%08h link %0d has EVMM", what, l1id, k));
    tb_check(entry.summary[k] == '0, $sformatf(
             "%s: record 0x%08h link %0d error summary 0x%02h", what, l1id, k, entry.summary[k]));
  end
endtask

task automatic timeout_expect_none(string what, logic [L1ID_W-1:0] l1id,
                                   longint unsigned limit = '1);
  int unsigned count;
  count = timeout_count(l1id, limit);
  tb_check(count == 0, $sformatf(
           "%s: %0d records of 0x%08h at the port%s",
           what,
           count,
           l1id,
           (limit == '1) ? "" : $sformatf(
               " before cycle %0d", limit
           )
           ));
endtask

// ============================================================================
// Counters and the error log
// ============================================================================

typedef logic [31:0] timeout_counts_t[LINKS][4];

task automatic timeout_read_counts(output timeout_counts_t counts);
  for (int k = 0; k < LINKS; k++) begin
    logic [31:0] value[4];
    seqfix_read_drops(k, value);
    for (int c = 0; c < 4; c++) counts[k][c] = value[c];
  end
endtask

// DUP, LATE and EVMM unchanged on every link, WINDOW up by one on the
// links of window and unchanged elsewhere
task automatic timeout_expect_counts(string what, timeout_counts_t start, logic [LINKS-1:0] window);
  timeout_counts_t after;
  string names[4] = '{"DUP", "LATE", "WINDOW", "EVMM"};
  timeout_read_counts(after);
  for (int k = 0; k < LINKS; k++) begin
    for (int c = 0; c < 4; c++) begin
      logic [31:0] rise;
      rise = (c == 2) ? 32'(window[k]) : '0;
      tb_check(after[k][c] - start[k][c] == rise, $sformatf(
               "%s: link %0d %s count rose by %0d, expected %0d",
               what,
               k,
               names[c],
               after[k][c] - start[k][c],
               rise
               ));
    end
  end
endtask

// Exactly one WINDOW entry of link k for l1id, stamped inside the bounds
task automatic timeout_expect_drop(string what, int k, logic [L1ID_W-1:0] l1id,
                                   longint unsigned earliest, longint unsigned latest);
  int unsigned found;
  longint stamped;
  log_drain();
  found = 0;
  foreach (popped[i]) begin
    if (popped[i].code != int'(ERR_WINDOW) || popped[i].link != k || popped[i].l1id != l1id)
      continue;
    found++;
    stamped = stamp_cycle(popped[i].stamp);
    $display("tb: %s: WINDOW entry of link %0d, 0x%08h at %0d, allowed %0d to %0d", what, k, l1id,
             stamped, earliest, latest);
    tb_check(stamped >= longint'(earliest) && stamped <= longint'(latest), $sformatf(
             "%s: link %0d dropped 0x%08h at %0d, allowed %0d to %0d",
             what,
             k,
             l1id,
             stamped,
             earliest,
             latest
             ));
  end
  tb_check(found == 1, $sformatf(
           "%s: %0d WINDOW entries of link %0d for 0x%08h in the error log", what, found, k, l1id));
endtask

// Window of a drop by the hold time-out after held_for cycles, counted from
// the end word of the fragment. The decision follows the end word within
// the record latency, and the send may slip by one cycle for each other
// held fragment and for slot closes and releases.
function automatic longint unsigned timeout_drop_latest(longint unsigned ended,
                                                        longint unsigned held_for);
  return ended + SEQFIX_RECORD_LATENCY + held_for + 2 + (LINKS - 1) + SEQFIX_SEND_MARGIN +
      TIMEOUT_STAMP_MARGIN;
endfunction

task automatic timeout_setup();
  seqfix_moved_setup();
  calibrate_time();
  log_drain();
  timeout_watch();
endtask

// ============================================================================
// top_timeout_damaged_silent
// ============================================================================

// Event 5 with L1ID 9 in the last link's header, then a pause. No other
// link holds 9 and no slot of 9 is open, so the hold time-out drops it.
task automatic test_timeout_damaged_silent();
  timeout_counts_t start;
  longint unsigned at;
  longint unsigned resume;
  longint unsigned ended;
  longint unsigned arrived;
  int last;
  last = LINKS - 1;
  timeout_setup();
  seqfix_moved_start(at);
  wait_links();
  timeout_read_counts(start);

  at = at + 10;
  resume = at + TIMEOUT_PAUSE;
  seqfix_event(L1ID_W'(5), at, ALL_LINKS, last, L1ID_W'(9));
  for (int i = 6; i <= 10; i++) begin
    seqfix_event(L1ID_W'(i), resume + SEQFIX_STEP * (i - 6), ALL_LINKS);
  end
  while (!model.end_seen.exists(L1ID_W'(9))) @(posedge clk);
  ended = model.end_seen[L1ID_W'(9)];

  // Nothing of 9 may leave before the real event is sent
  while (!model.end_seen.exists(L1ID_W'(6))) @(posedge clk);
  arrived = cycle;
  timeout_expect_none("pause", L1ID_W'(9), arrived);
  drain(40000);

  for (int i = 0; i <= 4; i++) timeout_expect("before", L1ID_W'(i), ALL_LINKS, 1'b0);
  timeout_expect("damaged", L1ID_W'(5), ALL_LINKS & ~seqfix_link(last), 1'b1);
  for (int i = 6; i <= 10; i++) timeout_expect("after", L1ID_W'(i), ALL_LINKS, 1'b0);
  timeout_expect_counts("damaged", start, seqfix_link(last));
  timeout_expect_drop("damaged", last, L1ID_W'(9), ended + 2 * SEQFIX_TIMEOUT + 2,
                      timeout_drop_latest(ended, 2 * SEQFIX_TIMEOUT));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_timeout_alone
// ============================================================================

// Event 5 on every link but link 0, then 6 on link 0 alone and a pause.
// Link 0's 6 opens nothing and is dropped. Its L stays 4, so 7 is held and
// placed as a skip when 8 follows.
task automatic test_timeout_alone();
  timeout_counts_t start;
  longint unsigned at;
  longint unsigned resume;
  longint unsigned ended;
  logic [LINKS-1:0] others;
  others = ALL_LINKS & ~seqfix_link(0);
  timeout_setup();
  seqfix_moved_start(at);
  wait_links();
  timeout_read_counts(start);

  resume = at + SEQFIX_STEP + TIMEOUT_PAUSE;
  seqfix_event(L1ID_W'(5), at, others);
  seqfix_event(L1ID_W'(6), at + SEQFIX_STEP, seqfix_link(0));
  seqfix_event(L1ID_W'(7), resume, ALL_LINKS);
  seqfix_event(L1ID_W'(8), resume + SEQFIX_STEP, ALL_LINKS);
  while (!model.end_seen.exists(L1ID_W'(6))) @(posedge clk);
  ended = model.end_seen[L1ID_W'(6)];
  drain(40000);

  for (int i = 0; i <= 4; i++) timeout_expect("alone", L1ID_W'(i), ALL_LINKS, 1'b0);
  timeout_expect("alone", L1ID_W'(5), others, 1'b1);
  timeout_expect_none("alone", L1ID_W'(6));
  timeout_expect("alone", L1ID_W'(7), ALL_LINKS, 1'b0);
  timeout_expect("alone", L1ID_W'(8), ALL_LINKS, 1'b0);
  timeout_expect_counts("alone", start, seqfix_link(0));
  timeout_expect_drop("alone", 0, L1ID_W'(6), ended + 2 * SEQFIX_TIMEOUT + 2, timeout_drop_latest(
                      ended, 2 * SEQFIX_TIMEOUT));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_timeout_agree
// ============================================================================

// Event 6 on every link but link 1, then link 1's 5 and 7. The holds of 6
// time out at 2 x TIMEOUT and place 6 jointly without EVMM. Link 1's 7 is
// held with G at its L and nothing else holds 7, so it is dropped after
// TIMEOUT.
task automatic test_timeout_agree();
  timeout_counts_t start;
  longint unsigned at;
  longint unsigned ended;
  logic [LINKS-1:0] others;
  others = ALL_LINKS & ~seqfix_link(1);
  timeout_setup();
  seqfix_moved_start(at);
  wait_links();
  timeout_read_counts(start);

  seqfix_event(L1ID_W'(6), at, others);
  seqfix_event(L1ID_W'(5), at + 300, seqfix_link(1));
  seqfix_event(L1ID_W'(7), at + 300 + SEQFIX_STEP, seqfix_link(1));
  while (!model.end_seen.exists(L1ID_W'(7))) @(posedge clk);
  ended = model.end_seen[L1ID_W'(7)];
  while (cycle < ended + TIMEOUT_PAUSE) @(posedge clk);
  drain(40000);

  for (int i = 0; i <= 4; i++) timeout_expect("agree", L1ID_W'(i), ALL_LINKS, 1'b0);
  timeout_expect("agree", L1ID_W'(5), seqfix_link(1), 1'b1);
  timeout_expect("agree", L1ID_W'(6), others, 1'b1);
  timeout_expect_none("agree", L1ID_W'(7));
  timeout_expect_counts("agree", start, seqfix_link(1));
  timeout_expect_drop("agree", 1, L1ID_W'(7), ended + SEQFIX_TIMEOUT + 2, timeout_drop_latest(
                      ended, SEQFIX_TIMEOUT));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_timeout_short
// ============================================================================

localparam int unsigned TIMEOUT_TRIALS = 8;

// Trials at a short TIMEOUT: event e on every link but link j, then e + 1
// on every link. Link j holds e + 1 with G newer than its L and joins the
// slot that the other links opened.
task automatic timeout_short_trials(logic [31:0] timeout, inout logic [L1ID_W-1:0] base);
  timeout_counts_t start;
  logic [L1ID_W-1:0] first[TIMEOUT_TRIALS];
  int skipped[TIMEOUT_TRIALS];
  longint unsigned at;
  string what;
  drain(40000);
  apb_write(REG_TIMEOUT, timeout);
  repeat (GRACE) @(posedge clk);
  timeout_read_counts(start);

  at = seqfix_now() + 100;
  for (int t = 0; t < TIMEOUT_TRIALS; t++) begin
    first[t]   = base + L1ID_W'(2 * t);
    skipped[t] = (t == 0) ? LINKS - 1 : $urandom_range(LINKS - 1);
    seqfix_event(first[t], at, ALL_LINKS & ~seqfix_link(skipped[t]));
    at += $urandom_range(300, 50);
    seqfix_event(first[t] + 1, at, ALL_LINKS);
    at += $urandom_range(300, 50);
  end
  drain(40000);

  for (int t = 0; t < TIMEOUT_TRIALS; t++) begin
    what = $sformatf("TIMEOUT %0d, link %0d without 0x%08h", timeout, skipped[t], first[t]);
    foreach (timeout_records[i]) begin
      if (timeout_records[i].l1id != first[t] + 1) continue;
      $display("tb: %s: last end word of 0x%08h at %0d, record at %0d", what, first[t] + 1,
               model.end_seen[first[t]+1], timeout_records[i].cycle);
    end
    timeout_expect(what, first[t], ALL_LINKS & ~seqfix_link(skipped[t]), 1'b1);
    timeout_expect(what, first[t] + 1, ALL_LINKS, 1'b0);
  end
  timeout_expect_counts($sformatf("TIMEOUT %0d", timeout), start, '0);
  base += L1ID_W'(2 * TIMEOUT_TRIALS);
endtask

task automatic test_timeout_short();
  logic [L1ID_W-1:0] base;
  longint unsigned at;
  timeout_setup();
  seqfix_moved_start(at);
  base = L1ID_W'(5);
  timeout_short_trials(32'd20, base);
  timeout_short_trials(32'(CFG.slots / 4), base);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

// Base name of a test of this file whose suffix names its build, or an
// empty string
function automatic string timeout_base(string name);
  string bases[4] = '{
      "top_timeout_damaged_silent",
      "top_timeout_alone",
      "top_timeout_agree",
      "top_timeout_short"
  };
  string suffixes[4] = '{"", "_r", "_reduced", "_reduced_r"};
  foreach (bases[i]) begin
    foreach (suffixes[j]) if (name == {bases[i], suffixes[j]}) return bases[i];
  end
  return "";
endfunction

function automatic bit is_timeout_test(string name);
  return timeout_base(name) != "";
endfunction

task automatic run_timeout_test(string name);
  string base;
  base = timeout_base(name);
  tb_check(name == {base, seqfix_build_suffix()}, $sformatf(
           "tb: test %s run on the build of %s%s", name, base, seqfix_build_suffix()));
  case (base)
    "top_timeout_damaged_silent": test_timeout_damaged_silent();
    "top_timeout_alone":          test_timeout_alone();
    "top_timeout_agree":          test_timeout_agree();
    "top_timeout_short":          test_timeout_short();
    default:                      $fatal(1, "tb: no time-out test named %s", name);
  endcase
endtask
