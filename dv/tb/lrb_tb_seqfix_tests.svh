// ============================================================================
// lrb_tb_seqfix_tests.svh
// Hold time-out and L1ID damage across an ECR
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

localparam logic [31:0] SEQFIX_TIMEOUT = 32'd3000;

// First beat of a record after the last end word of its event, with the
// record stream idle
localparam longint unsigned SEQFIX_RECORD_LATENCY = 48;

// Event spacing of a hold resolved just inside SEQFIX_TIMEOUT
localparam longint unsigned SEQFIX_SPACING = 2700;

// Records of an L1ID seen so far, for checks of a single record
function automatic int unsigned seqfix_count(logic [L1ID_W-1:0] l1id);
  int unsigned count;
  count = 0;
  foreach (model.records[i]) if (model.records[i].l1id == l1id) count++;
  return count;
endfunction

task automatic seqfix_setup(logic [LINKS-1:0] mask);
  reset_block();
  if (mask != ALL_LINKS) set_links(mask);
  enable_nodes(4);
  apb_write(REG_TIMEOUT, SEQFIX_TIMEOUT);
endtask

// One event on the links of mask, starting at link cycle at. Link damaged
// sends the L1ID bad instead, with the event's BCID and trigger type. With
// spread, each link adds up to that many data words to the eight.
function automatic void seqfix_event(logic [L1ID_W-1:0] l1id, longint unsigned at,
                                     logic [LINKS-1:0] mask, int damaged = -1,
                                     logic [L1ID_W-1:0] bad = '0, int spread = 0);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    int data_words;
    if (!mask[k]) continue;
    data_words = 8;
    if (spread > 0) data_words += $urandom_range(spread);
    frag = event_frag(k, (k == damaged) ? bad : l1id, bcid, ttype, fixed_opts(data_words, 2, 0));
    push_plain(k, JOB_AT, int'(at));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

function automatic longint unsigned seqfix_now();
  return g_link[0].u_bfm.cycles;
endfunction

// Record of l1id present exactly on mask, without TOUT, and with EVMM on
// the links of evmm alone
task automatic seqfix_expect(string what, logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask,
                             logic [LINKS-1:0] evmm = '0);
  rec_info_t info;
  if (!find_record(l1id, info)) begin
    model.fail($sformatf("%s: no record of 0x%08h", what, l1id));
    return;
  end
  tb_check(seqfix_count(l1id) == 1, $sformatf(
           "%s: %0d records of 0x%08h", what, seqfix_count(l1id), l1id));
  tb_check(!info.tout && LINKS'(info.present) == mask && info.missing == '0, $sformatf(
           "%s: record 0x%08h present 0x%04h missing 0x%04h tout %0b, expected 0x%04h complete",
           what,
           l1id,
           info.present,
           info.missing,
           info.tout,
           mask
           ));
  for (int k = 0; k < LINKS; k++) begin
    tb_check(info.summary[k][ES_EVMM] == evmm[k], $sformatf(
             "%s: record 0x%08h link %0d EVMM %0b", what, l1id, k, info.summary[k][ES_EVMM]));
  end
endtask

// Events 1 to 4 in step, none of 5, then 6 with no further word. Every
// link holds 6 ahead of L + 1 and no slot of 6 is open, so only the hold
// time-out places it. The event must close within TIMEOUT + slots + 16
// cycles of its first commit, and its first beat follow within the record
// latency, which also covers the commit.
task automatic seqfix_lost_everywhere(string what, logic [LINKS-1:0] mask);
  longint unsigned start;
  longint unsigned ended;
  longint unsigned bound;
  longint unsigned waited;

  start = seqfix_now() + 100;
  for (int i = 0; i < 4; i++) seqfix_event(L1ID_W'(i + 1), start + 200 * i, mask);
  seqfix_event(L1ID_W'(6), start + 800, mask);

  while (!model.end_seen.exists(L1ID_W'(6))) @(posedge clk);
  wait_links();
  ended = model.end_seen[L1ID_W'(6)];
  bound = model.timeout() + CFG.slots + 16 + SEQFIX_RECORD_LATENCY;
  while (!rec_first_valid.exists(L1ID_W'(6)) && cycle < ended + 9000) @(posedge clk);
  if (!rec_first_valid.exists(L1ID_W'(6))) begin
    model.fail($sformatf(
               "%s: no record of 0x00000006 within 9,000 cycles of its last end word", what));
  end else begin
    waited = rec_first_valid[L1ID_W'(6)] - ended;
    $display("tb: %s: record of 0x00000006 %0d cycles after its last end word, bound %0d", what,
             waited, bound);
    tb_check(waited <= bound, $sformatf(
             "%s: record of 0x00000006 %0d cycles after its last end word, bound %0d",
             what,
             waited,
             bound
             ));
  end
  while (cycle < ended + 9000) @(posedge clk);
  drain(20000);
  for (int i = 1; i <= 4; i++) seqfix_expect(what, L1ID_W'(i), mask);
  seqfix_expect(what, L1ID_W'(6), mask);
  tb_check(seqfix_count(L1ID_W'(5)) == 0, $sformatf("%s: a record of 0x00000005", what));
endtask

// ============================================================================
// top_seq_hold_timeout, top_seq_hold_timeout_one
// ============================================================================

task automatic test_seq_hold_timeout();
  seqfix_setup(ALL_LINKS);
  seqfix_lost_everywhere("every link", ALL_LINKS);
  check_quiet_registers(1'b0);
endtask

task automatic test_seq_hold_timeout_one();
  logic [LINKS-1:0] mask;
  mask = LINKS'(1) << (2 % LINKS);
  seqfix_setup(mask);
  seqfix_lost_everywhere("one link", mask);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_hold_resolved
// ============================================================================

// Events 2,700 cycles apart at a TIMEOUT of 3,000. A forward-damaged L1ID
// is resolved by the next fragment just inside TIMEOUT and goes to L + 1
// with EVMM, never to the future event it names, both on one link and on
// every link. An event lost on every link is resolved by the next event as
// a skip before any hold time-out.
task automatic test_seq_hold_resolved();
  logic [L1ID_W-1:0] base;
  longint unsigned start;
  longint unsigned ended;
  int damaged;
  base = 32'h0000_0020;
  damaged = 6 % LINKS;
  seqfix_setup(ALL_LINKS);

  start = seqfix_now() + 100;
  for (int i = 0; i < 6; i++) begin
    if (i == 2) seqfix_event(base + i, start + SEQFIX_SPACING * i, ALL_LINKS, damaged, base + 4);
    else seqfix_event(base + i, start + SEQFIX_SPACING * i, ALL_LINKS);
  end
  drain(40000);
  for (int i = 0; i < 6; i++) begin
    seqfix_expect("damaged ahead", base + i, ALL_LINKS, (i == 2) ? LINKS'(1) << damaged : '0);
  end

  // Lost everywhere, next event 2,700 cycles later
  base  = 32'h0000_0026;
  start = seqfix_now() + 100;
  seqfix_event(base, start, ALL_LINKS);
  seqfix_event(base + 2, start + 200, ALL_LINKS);
  seqfix_event(base + 3, start + 200 + SEQFIX_SPACING, ALL_LINKS);
  while (!model.end_seen.exists(base + 3)) @(posedge clk);
  ended = model.end_seen[base+3];
  while (!rec_first_valid.exists(base + 2) && cycle < ended + 2000) @(posedge clk);
  tb_check(rec_first_valid.exists(base + 2) && rec_first_valid[base+2] < ended + 200, $sformatf(
           "record of 0x%08h not out within 200 cycles of the next event's last end word", base + 2
           ));
  drain(40000);
  seqfix_expect("lost everywhere", base, ALL_LINKS);
  seqfix_expect("lost everywhere", base + 2, ALL_LINKS);
  seqfix_expect("lost everywhere", base + 3, ALL_LINKS);
  tb_check(seqfix_count(base + 1) == 0, $sformatf("a record of 0x%08h", base + 1));

  // Damaged alike on every link, so G stays at L and the hold could time
  // out, but the next fragment comes first
  base  = 32'h0000_002A;
  start = seqfix_now() + 100;
  seqfix_event(base, start, ALL_LINKS);
  seqfix_event(base + 3, start + 200, ALL_LINKS);
  seqfix_event(base + 2, start + 200 + SEQFIX_SPACING, ALL_LINKS);
  seqfix_event(base + 3, start + 400 + SEQFIX_SPACING, ALL_LINKS);
  drain(40000);
  seqfix_expect("damaged everywhere", base, ALL_LINKS);
  seqfix_expect("damaged everywhere", base + 1, ALL_LINKS, ALL_LINKS);
  seqfix_expect("damaged everywhere", base + 2, ALL_LINKS);
  seqfix_expect("damaged everywhere", base + 3, ALL_LINKS);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_ecr_damage, top_seq_fix_reduced_r
// ============================================================================

// DUP, LATE, WINDOW and EVMM of link k
task automatic seqfix_read_drops(int k, output logic [31:0] value[4]);
  apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_DUP), value[0]);
  apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_LATE), value[1]);
  apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_WINDOW), value[2]);
  apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_EVMM), value[3]);
endtask

// Damaged first fragment of an ECR on one link: (a) outside the window,
// judged again at the next fragment, and (b) ahead inside the first L1IDs
// after the ECR, resolved by the next fragment. Both go to the ECR's first
// L1ID with EVMM.
task automatic seqfix_ecr_damage(int damaged);
  longint unsigned start;
  logic [31:0] counts_start[4];
  logic [31:0] counts_end[4];
  start = seqfix_now() + 100;
  for (int i = 0; i < 9; i++) seqfix_event(32'h0100_0000 + i, start + 200 * i, ALL_LINKS);
  drain(40000);
  for (int i = 0; i < 9; i++) seqfix_expect("before the ECR", 32'h0100_0000 + i, ALL_LINKS);
  seqfix_read_drops(damaged, counts_start);

  // Outside the window
  start = seqfix_now() + 100;
  seqfix_event(32'h0200_0000, start, ALL_LINKS, damaged, 32'h1200_0000);
  for (int i = 1; i < 4; i++) seqfix_event(32'h0200_0000 + i, start + 250 * i, ALL_LINKS);
  drain(40000);
  seqfix_expect("outside the window", 32'h0200_0000, ALL_LINKS, LINKS'(1) << damaged);
  for (int i = 1; i < 4; i++) seqfix_expect("outside the window", 32'h0200_0000 + i, ALL_LINKS);
  tb_check(seqfix_count(32'h0100_0009) == 0, "a record of 0x01000009");

  // Ahead of L + 1 after the ECR
  start = seqfix_now() + 100;
  seqfix_event(32'h0300_0000, start, ALL_LINKS, damaged, 32'h0300_0003);
  for (int i = 1; i < 4; i++) seqfix_event(32'h0300_0000 + i, start + 250 * i, ALL_LINKS);
  drain(40000);
  seqfix_expect("ahead after the ECR", 32'h0300_0000, ALL_LINKS, LINKS'(1) << damaged);
  for (int i = 1; i < 4; i++) seqfix_expect("ahead after the ECR", 32'h0300_0000 + i, ALL_LINKS);

  // Counters read from the block: one EVMM each time, and nothing dropped
  seqfix_read_drops(damaged, counts_end);
  tb_check(
      counts_end[0] == counts_start[0] && counts_end[1] == counts_start[1] && counts_end[2] == counts_start[2] &&
               counts_end[3] == counts_start[3] + 2,
      $sformatf(
      "link %0d over the ECRs: %0d DUP, %0d LATE, %0d WINDOW, %0d EVMM, expected 0, 0, 0, 2",
      damaged,
      counts_end[0] - counts_start[0],
      counts_end[1] - counts_start[1],
      counts_end[2] - counts_start[2],
      counts_end[3] - counts_start[3]
      ));
endtask

task automatic test_seq_ecr_damage();
  seqfix_setup(ALL_LINKS);
  seqfix_ecr_damage(5 % LINKS);
  check_quiet_registers(1'b0);
endtask

task automatic test_seq_fix_reduced_r();
  seqfix_setup(ALL_LINKS);
  seqfix_lost_everywhere("every link", ALL_LINKS);
  seqfix_ecr_damage(5 % LINKS);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_moved_alone, top_seq_moved_joint, top_seq_moved_next,
// top_seq_moved_mark, each on every build
// ============================================================================

// A hold decision follows its end word within the record latency, and a
// fragment sent back by a hold time-out is placed within this many cycles
localparam longint unsigned SEQFIX_SEND_MARGIN = 16;

// A counter read started this many cycles before a hold time-out completes
// before it
localparam longint unsigned SEQFIX_READ_AHEAD = 64;

// Spacing of the events and start of the link-0 fragment in top_seq_moved_next
localparam longint unsigned SEQFIX_STEP = 200;
localparam longint unsigned SEQFIX_NEXT_AFTER = 4500;

function automatic logic [LINKS-1:0] seqfix_link(int k);
  return LINKS'(1) << k;
endfunction

// Record of l1id that timed out with the links of mask present and the
// rest missing, and with EVMM on the links of evmm alone
task automatic seqfix_expect_tout(string what, logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask,
                                  logic [LINKS-1:0] evmm = '0);
  rec_info_t info;
  if (!find_record(l1id, info)) begin
    model.fail($sformatf("%s: no record of 0x%08h", what, l1id));
    return;
  end
  tb_check(seqfix_count(l1id) == 1, $sformatf(
           "%s: %0d records of 0x%08h", what, seqfix_count(l1id), l1id));
  tb_check(info.tout && LINKS'(info.present) == mask && LINKS'(info.missing) == ~mask, $sformatf(
           "%s: record 0x%08h present 0x%04h missing 0x%04h tout %0b, expected 0x%04h present",
           what,
           l1id,
           info.present,
           info.missing,
           info.tout,
           mask
           ));
  for (int k = 0; k < LINKS; k++) begin
    tb_check(info.summary[k][ES_EVMM] == evmm[k], $sformatf(
             "%s: record 0x%08h link %0d EVMM %0b", what, l1id, k, info.summary[k][ES_EVMM]));
  end
endtask

// First beat of the record of l1id within [earliest, latest], waiting for it
// up to latest. A record that has not started by then fails, so no flush or
// further link word can bring it out.
task automatic seqfix_expect_start(string what, logic [L1ID_W-1:0] l1id, longint unsigned earliest,
                                   longint unsigned latest);
  while (!rec_first_valid.exists(l1id) && cycle <= latest) @(posedge clk);
  if (!rec_first_valid.exists(l1id)) begin
    model.fail($sformatf("%s: no record of 0x%08h by cycle %0d", what, l1id, latest));
    return;
  end
  $display("tb: %s: record of 0x%08h started at %0d, allowed %0d to %0d", what, l1id,
           rec_first_valid[l1id], earliest, latest);
  tb_check(rec_first_valid[l1id] >= earliest && rec_first_valid[l1id] <= latest, $sformatf(
           "%s: record of 0x%08h started at %0d, allowed %0d to %0d",
           what,
           l1id,
           rec_first_valid[l1id],
           earliest,
           latest
           ));
  tb_check(flushes == 0, $sformatf(
           "%s: %0d flushes before the record of 0x%08h", what, flushes, l1id));
  while (seqfix_count(l1id) == 0 && cycle <= rec_first_valid[l1id] + 1000) @(posedge clk);
endtask

// Latest first beat of a record whose slot opens with a fragment ending at
// ended, placed at once or after a hold time-out of the given length
function automatic longint unsigned seqfix_latest(longint unsigned ended,
                                                  longint unsigned held_for);
  longint unsigned opened;
  opened = ended + SEQFIX_RECORD_LATENCY;
  if (held_for > 0) opened += held_for + 2 + SEQFIX_SEND_MARGIN;
  return opened + model.timeout() + 2 * CFG.slots + 5 + SEQFIX_RECORD_LATENCY;
endfunction

// EVMM counts of every link, read from the block
task automatic seqfix_read_evmm(output longint unsigned counts[LINKS]);
  logic [31:0] value;
  for (int k = 0; k < LINKS; k++) begin
    apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_EVMM), value);
    counts[k] = value;
  end
endtask

// EVMM counts that rose by one on the links of evmm and stayed elsewhere,
// and agree with the model
task automatic seqfix_expect_evmm(string what, longint unsigned counts_start[LINKS],
                                  logic [LINKS-1:0] evmm);
  longint unsigned counts_end[LINKS];
  seqfix_read_evmm(counts_end);
  for (int k = 0; k < LINKS; k++) begin
    tb_check(counts_end[k] == counts_start[k] + longint'(evmm[k]), $sformatf(
             "%s: link %0d EVMM count rose by %0d, expected %0d",
             what,
             k,
             counts_end[k] - counts_start[k],
             evmm[k]
             ));
    tb_check(counts_end[k] == model.link_count[k][LC_EVMM], $sformatf(
             "%s: link %0d EVMM count %0d, model %0d",
             what,
             k,
             counts_end[k],
             model.link_count[k][LC_EVMM]
             ));
  end
endtask

// WINDOW count of link k, read from the block
task automatic seqfix_read_window(int k, output longint unsigned count);
  logic [31:0] value;
  apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_WINDOW), value);
  count = value;
endtask

// Link k's fragment that ended at ended, held ahead of L + 1 and dropped
// into WINDOW by its hold time-out after held_for cycles: the WINDOW count
// has not risen shortly before the time-out, has risen by one once the
// fragment is sent and dropped, and agrees with the model. No record of
// l1id has started by the latest cycle at which the slot that the fragment
// would have opened would have left.
task automatic seqfix_expect_drop(string what, int k, logic [L1ID_W-1:0] l1id,
                                  longint unsigned window_before, longint unsigned ended,
                                  longint unsigned held_for);
  longint unsigned count;
  while (cycle + SEQFIX_READ_AHEAD < ended + held_for) @(posedge clk);
  seqfix_read_window(k, count);
  tb_check(count == window_before, $sformatf(
           "%s: link %0d WINDOW count rose by %0d before its hold time-out",
           what,
           k,
           count - window_before
           ));
  while (cycle < ended + SEQFIX_RECORD_LATENCY + held_for + 2 + SEQFIX_SEND_MARGIN) @(posedge clk);
  seqfix_read_window(k, count);
  $display("tb: %s: link %0d WINDOW count rose by %0d at %0d", what, k, count - window_before,
           cycle);
  tb_check(count == window_before + 1, $sformatf(
           "%s: link %0d WINDOW count rose by %0d by its hold time-out, expected 1",
           what,
           k,
           count - window_before
           ));
  tb_check(
      count == model.link_count[k][LC_WINDOW], $sformatf(
      "%s: link %0d WINDOW count %0d, model %0d", what, k, count, model.link_count[k][LC_WINDOW]));
  while (cycle <= seqfix_latest(ended, held_for)) @(posedge clk);
  tb_check(!rec_first_valid.exists(l1id) && seqfix_count(l1id) == 0, $sformatf(
           "%s: a record of 0x%08h, dropped by its hold time-out", what, l1id));
endtask

task automatic seqfix_moved_setup();
  reset_block();
  enable_nodes(4, 64);
  u_farm.latency_dist = LAT_FIXED;
  u_farm.latency_mean = 0;
  u_farm.latency_min  = 0;
  apb_write(REG_TIMEOUT, SEQFIX_TIMEOUT);
endtask

// Event base on every link, then once it has left events base + 1 to
// base + 4. Returns the link cycle SEQFIX_STEP after the last starts.
task automatic seqfix_moved_start(output longint unsigned next, input logic [L1ID_W-1:0] base = '0);
  longint unsigned start;
  seqfix_event(base, seqfix_now() + 100, ALL_LINKS);
  start = cycle;
  while (seqfix_count(base) == 0 && cycle < start + 20000) @(posedge clk);
  seqfix_expect("first event", base, ALL_LINKS);
  start = seqfix_now() + 100;
  for (int i = 1; i <= 4; i++) begin
    seqfix_event(base + L1ID_W'(i), start + SEQFIX_STEP * (i - 1), ALL_LINKS);
  end
  next = start + SEQFIX_STEP * 4;
endtask

// Event 5 on every link but link 0, and event 6 on link 0 alone. G is
// ahead of link 0's L at its hold of 6, so the hold times out at
// 2 x TIMEOUT. No other link holds 6 and no slot of 6 is open, so 6 is
// dropped into WINDOW without EVMM, no record of it leaves, and link 0's L
// stays 4. With next set, link 0 sends 7 before that and 6 is placed as a
// skip.
task automatic seqfix_moved_alone(string what, bit next,
                                  output longint unsigned evmm_before[LINKS]);
  longint unsigned at;
  longint unsigned ended5;
  longint unsigned ended6;
  longint unsigned ended7;
  longint unsigned window_before;
  logic [LINKS-1:0] others;
  bit between;
  others = ALL_LINKS & ~seqfix_link(0);
  seqfix_moved_start(at);
  wait_links();
  seqfix_read_evmm(evmm_before);
  seqfix_read_window(0, window_before);

  seqfix_event(L1ID_W'(5), at, others);
  seqfix_event(L1ID_W'(6), at + SEQFIX_STEP, seqfix_link(0));
  if (next) seqfix_event(L1ID_W'(7), at + SEQFIX_STEP + SEQFIX_NEXT_AFTER, seqfix_link(0));
  while (!model.end_seen.exists(L1ID_W'(6))) @(posedge clk);
  ended5 = model.end_seen[L1ID_W'(5)];
  ended6 = model.end_seen[L1ID_W'(6)];

  seqfix_expect_start(what, L1ID_W'(5), ended5 + model.timeout(), seqfix_latest(ended5, 0));
  if (next) begin
    while (!model.end_seen.exists(L1ID_W'(7))) @(posedge clk);
    ended7 = model.end_seen[L1ID_W'(7)];
    between = ended7 > ended6 + model.timeout() + SEQFIX_RECORD_LATENCY &&
        ended7 + SEQFIX_RECORD_LATENCY < ended6 + 2 * model.timeout();
    tb_check(between, $sformatf(
             "%s: link 0 sent 7 %0d cycles after 6, not between TIMEOUT and 2 x TIMEOUT",
             what,
             ended7 - ended6
             ));
    seqfix_expect_start(what, L1ID_W'(6), ended7 + model.timeout(), seqfix_latest(ended7, 0));
    seqfix_expect_start(what, L1ID_W'(7), ended7 + model.timeout(), seqfix_latest(ended7, 0));
  end else begin
    seqfix_expect_drop(what, 0, L1ID_W'(6), window_before, ended6, 2 * model.timeout());
  end
  for (int i = 0; i <= 4; i++) seqfix_expect(what, L1ID_W'(i), ALL_LINKS);
  seqfix_expect_tout(what, L1ID_W'(5), others);
  if (next) begin
    seqfix_expect_tout(what, L1ID_W'(6), seqfix_link(0));
    seqfix_expect_tout(what, L1ID_W'(7), seqfix_link(0));
  end
endtask

task automatic test_seq_moved_alone();
  longint unsigned evmm_before[LINKS];
  seqfix_moved_setup();
  seqfix_moved_alone("alone", 1'b0, evmm_before);
  drain(40000);
  seqfix_expect_evmm("alone", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

task automatic test_seq_moved_next();
  longint unsigned evmm_before[LINKS];
  seqfix_moved_setup();
  seqfix_moved_alone("next", 1'b1, evmm_before);
  drain(40000);
  seqfix_expect_evmm("next", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

// Link 0's 6, a forward-damaged L1ID on a link that then stays silent, is
// dropped into WINDOW by the hold time-out at 2 x TIMEOUT, leaves L at 4
// unmarked, and never opens the slot of 6. The links then send 6, 7 and 8:
// link 0 holds 6 until its 7 places it as a skip, and 7 and 8 follow in
// sequence, so all three leave complete without EVMM, and link 0 counts no
// duplicate, late or further WINDOW drop. A marked L of 6, or a slot of 6
// opened by the time-out, would instead have made link 0's 6 a duplicate
// or the other links' 6 late.
task automatic test_seq_moved_mark();
  longint unsigned evmm_before[LINKS];
  longint unsigned at;
  longint unsigned ended7;
  logic [31:0] drops_before[4];
  logic [31:0] drops_after[4];
  seqfix_moved_setup();
  seqfix_moved_alone("mark", 1'b0, evmm_before);
  wait_links();
  seqfix_read_drops(0, drops_before);

  at = seqfix_now() + 100;
  for (int i = 6; i <= 8; i++) seqfix_event(L1ID_W'(i), at + SEQFIX_STEP * (i - 6), ALL_LINKS);
  while (!model.end_seen.exists(L1ID_W'(8))) @(posedge clk);
  ended7 = model.end_seen[L1ID_W'(7)];
  seqfix_expect_start("mark", L1ID_W'(6), 0, ended7 + 2 * SEQFIX_RECORD_LATENCY);
  drain(40000);

  for (int i = 6; i <= 8; i++) seqfix_expect("mark", L1ID_W'(i), ALL_LINKS);
  seqfix_read_drops(0, drops_after);
  tb_check(
      drops_after[0] == drops_before[0] && drops_after[1] == drops_before[1] &&
               drops_after[2] == drops_before[2] && drops_after[3] == drops_before[3],
      $sformatf(
      "mark: link 0 after the drop: %0d DUP, %0d LATE, %0d WINDOW, %0d EVMM, expected none",
      drops_after[0] - drops_before[0],
      drops_after[1] - drops_before[1],
      drops_after[2] - drops_before[2],
      drops_after[3] - drops_before[3]
      ));
  seqfix_expect_evmm("mark", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

// TIMEOUT written to 4,000 in the second TIMEOUT of link 0's hold of 6,
// which then counts from the end of the first. The hold times out 3,000 +
// 4,000 cycles after its decision, and drops 6 into WINDOW as no other
// link holds it and no slot of 6 is open.
localparam logic [31:0] SEQFIX_TIMEOUT_WRITTEN = 32'd4000;

task automatic test_seq_moved_write();
  longint unsigned evmm_before[LINKS];
  longint unsigned window_before;
  longint unsigned at;
  longint unsigned ended;
  longint unsigned held_for;
  logic [LINKS-1:0] others;
  others = ALL_LINKS & ~seqfix_link(0);
  seqfix_moved_setup();
  seqfix_moved_start(at);
  wait_links();
  seqfix_read_evmm(evmm_before);
  seqfix_read_window(0, window_before);

  seqfix_event(L1ID_W'(5), at, others);
  seqfix_event(L1ID_W'(6), at + SEQFIX_STEP, seqfix_link(0));
  while (!model.end_seen.exists(L1ID_W'(6))) @(posedge clk);
  ended = model.end_seen[L1ID_W'(6)];
  seqfix_expect_start("write", L1ID_W'(5), model.end_seen[L1ID_W'(5)] + model.timeout(),
                      seqfix_latest(model.end_seen[L1ID_W'(5)], 0));

  while (cycle < ended + SEQFIX_TIMEOUT + 1000) @(posedge clk);
  apb_write(REG_TIMEOUT, SEQFIX_TIMEOUT_WRITTEN);
  repeat (GRACE) @(posedge clk);
  tb_check(model.timeout() == SEQFIX_TIMEOUT_WRITTEN, "write: TIMEOUT not taken by the model");
  held_for = SEQFIX_TIMEOUT + SEQFIX_TIMEOUT_WRITTEN;
  seqfix_expect_drop("write", 0, L1ID_W'(6), window_before, ended, held_for);
  drain(40000);
  for (int i = 0; i <= 4; i++) seqfix_expect("write", L1ID_W'(i), ALL_LINKS);
  seqfix_expect_tout("write", L1ID_W'(5), others);
  seqfix_expect_evmm("write", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

// Event 6 on every link but link 1, held while G equals L. Link 1's 5 then
// moves G, so those holds time out at 2 x TIMEOUT, one link by its own
// time-out and the rest with it, as each holds 6 when it is sent, all
// without EVMM. Link 1's 7, held after that move with G at its L, times
// out at TIMEOUT while no other link holds 7 and no slot of 7 is open, and
// is dropped into WINDOW.
task automatic test_seq_moved_joint();
  longint unsigned evmm_before[LINKS];
  longint unsigned window_before;
  longint unsigned at;
  longint unsigned ended5;
  longint unsigned ended6;
  longint unsigned ended7;
  logic [LINKS-1:0] others;
  others = ALL_LINKS & ~seqfix_link(1);
  seqfix_moved_setup();
  seqfix_moved_start(at);
  wait_links();
  seqfix_read_evmm(evmm_before);
  seqfix_read_window(1, window_before);

  seqfix_event(L1ID_W'(6), at, others);
  seqfix_event(L1ID_W'(5), at + 300, seqfix_link(1));
  seqfix_event(L1ID_W'(7), at + 300 + SEQFIX_STEP, seqfix_link(1));
  while (!model.end_seen.exists(L1ID_W'(7))) @(posedge clk);
  ended5 = model.end_seen[L1ID_W'(5)];
  ended6 = model.end_seen[L1ID_W'(6)];
  ended7 = model.end_seen[L1ID_W'(7)];

  seqfix_expect_drop("joint", 1, L1ID_W'(7), window_before, ended7, model.timeout());
  seqfix_expect_start("joint", L1ID_W'(5), ended5 + model.timeout(), seqfix_latest(ended5, 0));
  seqfix_expect_start("joint", L1ID_W'(6), ended6 + 3 * model.timeout(), seqfix_latest(
                      ended6, 2 * model.timeout()));
  for (int i = 0; i <= 4; i++) seqfix_expect("joint", L1ID_W'(i), ALL_LINKS);
  seqfix_expect_tout("joint", L1ID_W'(5), seqfix_link(1));
  seqfix_expect_tout("joint", L1ID_W'(6), others);
  drain(40000);
  seqfix_expect_evmm("joint", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

// Event base + 6 on every link but link 1, the links of late sent
// SEQFIX_LAG cycles after the rest, and link 1's base + 5 after every
// hold decision, so that it moves G under all of them. Returns the first
// and the last end word of base + 6 and the end word of base + 5.
localparam longint unsigned SEQFIX_LAG = 100;

task automatic seqfix_moved_staggered(logic [L1ID_W-1:0] base, longint unsigned at,
                                      logic [LINKS-1:0] late, output longint unsigned first_end,
                                      output longint unsigned last_end,
                                      output longint unsigned ended5);
  logic [LINKS-1:0] holders;
  holders = ALL_LINKS & ~seqfix_link(1);
  seqfix_event(base + 6, at, holders & ~late);
  seqfix_event(base + 6, at + SEQFIX_LAG, holders & late);
  seqfix_event(base + 5, at + SEQFIX_LAG + SEQFIX_STEP, seqfix_link(1));
  while (!model.end_seen.exists(base + 6)) @(posedge clk);
  first_end = model.end_seen[base+6];
  while (!model.end_seen.exists(base + 5)) @(posedge clk);
  last_end = model.end_seen[base+6];
  ended5   = model.end_seen[base+5];
  tb_check(last_end >= first_end + SEQFIX_LAG / 2, $sformatf(
           "order: fragments of 0x%08h ended %0d cycles apart, sent %0d apart",
           base + 6,
           last_end - first_end,
           SEQFIX_LAG
           ));
endtask

// Two joint holds at 2 x TIMEOUT. In the first, the highest link holds
// SEQFIX_LAG cycles before the rest, so its time-out falls due first and
// sends 6 with every other holder. In the second, link 0 holds last, and
// TIMEOUT is then written below the age of every hold in its second
// TIMEOUT, so all fall due in one cycle and link 0, the lowest, is sent
// first. Each time the other links hold 6 when the first is sent, so the
// event opens with all of them and no link carries EVMM.
localparam logic [31:0] SEQFIX_TIMEOUT_SHORT = SEQFIX_TIMEOUT / 3;

task automatic test_seq_moved_order();
  longint unsigned evmm_before[LINKS];
  longint unsigned at;
  longint unsigned first_end;
  longint unsigned last_end;
  longint unsigned ended5;
  longint unsigned written_from;
  longint unsigned written_to;
  logic [LINKS-1:0] holders;
  logic [L1ID_W-1:0] base;
  int leader;
  holders = ALL_LINKS & ~seqfix_link(1);
  leader  = LINKS - 1;

  // Earliest hold first
  seqfix_moved_setup();
  seqfix_moved_start(at);
  wait_links();
  seqfix_read_evmm(evmm_before);
  seqfix_moved_staggered(L1ID_W'(0), at, holders & ~seqfix_link(leader), first_end, last_end,
                         ended5);
  seqfix_expect_start("earliest", L1ID_W'(5), ended5 + model.timeout(), seqfix_latest(ended5, 0));
  seqfix_expect_start("earliest", L1ID_W'(6), first_end + 3 * model.timeout(), seqfix_latest(
                      first_end, 2 * model.timeout()));
  drain(40000);
  for (int i = 0; i <= 4; i++) seqfix_expect("earliest", L1ID_W'(i), ALL_LINKS);
  seqfix_expect_tout("earliest", L1ID_W'(5), seqfix_link(1));
  seqfix_expect_tout("earliest", L1ID_W'(6), holders);
  seqfix_expect_evmm("earliest", evmm_before, '0);
  check_quiet_registers(1'b0);

  // Lowest link first when all fall due together
  base = L1ID_W'(32'h100);
  seqfix_moved_setup();
  seqfix_moved_start(at, base);
  wait_links();
  seqfix_read_evmm(evmm_before);
  seqfix_moved_staggered(base, at, seqfix_link(0), first_end, last_end, ended5);
  seqfix_expect_start("together", base + 5, ended5 + model.timeout(), seqfix_latest(ended5, 0));
  while (cycle < last_end + SEQFIX_TIMEOUT + SEQFIX_TIMEOUT / 2) @(posedge clk);
  written_from = cycle;
  apb_write(REG_TIMEOUT, SEQFIX_TIMEOUT_SHORT);
  written_to = cycle;
  repeat (GRACE) @(posedge clk);
  tb_check(model.timeout() == SEQFIX_TIMEOUT_SHORT, "together: TIMEOUT not taken by the model");
  seqfix_expect_start("together", base + 6, written_from + SEQFIX_TIMEOUT_SHORT,
                      written_to + 2 + SEQFIX_SEND_MARGIN + SEQFIX_TIMEOUT_SHORT + 2 * CFG.slots +
                      5 + SEQFIX_RECORD_LATENCY);
  drain(40000);
  for (int i = 0; i <= 4; i++) seqfix_expect("together", base + L1ID_W'(i), ALL_LINKS);
  seqfix_expect_tout("together", base + 5, seqfix_link(1));
  seqfix_expect_tout("together", base + 6, holders);
  seqfix_expect_evmm("together", evmm_before, '0);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_moved_trials
// ============================================================================

typedef enum int {
  TRIAL_CLEAN,
  TRIAL_ALONE,
  TRIAL_JOINT,
  TRIAL_NEXT
} seqfix_trial_e;

// Random links of a trial, neither none nor all
function automatic logic [LINKS-1:0] seqfix_some_links();
  logic [LINKS-1:0] mask;
  do mask = LINKS'($urandom); while (mask == '0 || mask == ALL_LINKS);
  return mask;
endfunction

// Trial at L1ID base with every link at base - 1 and every event gone.
// The links of lost skip base. In TRIAL_ALONE they send base + 1 after the
// others sent base, and in TRIAL_JOINT before, so that the others' base
// moves G under their holds. Both holds time out at 2 x TIMEOUT without
// EVMM: where several links hold base + 1 they place it together, and a
// single one is dropped into WINDOW with no record of base + 1. In
// TRIAL_NEXT the links of lost send base + 2 between TIMEOUT and
// 2 x TIMEOUT after their hold, which places base + 1 as a skip. The links
// then meet again at later events, which leave complete. Returns the next
// base and the links of lost.
task automatic seqfix_trial(seqfix_trial_e kind, logic [L1ID_W-1:0] base,
                            output logic [L1ID_W-1:0] next, output logic [LINKS-1:0] lost);
  logic [LINKS-1:0] rest;
  logic [L1ID_W-1:0] resync;
  longint unsigned at;
  longint unsigned offset;
  longint unsigned ended;
  string what;
  lost = seqfix_some_links();
  rest = ALL_LINKS & ~lost;
  offset = $urandom_range(400, 100);
  at = seqfix_now() + 100;
  what = $sformatf("trial %s at 0x%08h", kind.name(), base);
  if (kind != TRIAL_CLEAN) what = $sformatf("%s, links 0x%04h without it", what, lost);
  $display("tb: %s", what);

  case (kind)
    TRIAL_CLEAN: begin
      seqfix_event(base, at, ALL_LINKS);
      drain(40000);
      seqfix_expect(what, base, ALL_LINKS);
      next = base + 1;
      return;
    end
    TRIAL_ALONE: begin
      seqfix_event(base, at, rest);
      seqfix_event(base + 1, at + offset, lost, -1, '0, 3);
    end
    TRIAL_JOINT: begin
      seqfix_event(base + 1, at, lost, -1, '0, 3);
      seqfix_event(base, at + offset, rest);
    end
    default: begin
      seqfix_event(base, at, rest);
      seqfix_event(base + 1, at + offset, lost);
      seqfix_event(base + 2, at + offset + model.timeout() + $urandom_range(
                   model.timeout() - 300, 300), lost);
    end
  endcase
  while (!model.end_seen.exists(base + 1)) @(posedge clk);
  ended = model.end_seen[base+1];

  if (kind == TRIAL_NEXT) begin
    longint unsigned ended_next;

    // The links that kept base send base + 2 and then base + 3 with the rest
    wait_links();
    ended_next = model.end_seen[base+2];
    tb_check(
        ended_next > ended + model.timeout() + SEQFIX_RECORD_LATENCY &&
                 ended_next + SEQFIX_RECORD_LATENCY < ended + 2 * model.timeout(),
        $sformatf(
        "%s: base + 2 sent %0d cycles after base + 1, not between TIMEOUT and 2 x TIMEOUT",
        what,
        ended_next - ended
        ));
    at = seqfix_now() + 100;
    seqfix_event(base + 2, at, rest);
    seqfix_event(base + 3, at + SEQFIX_STEP, ALL_LINKS);
    seqfix_expect_start(what, base + 1, ended_next + model.timeout(), seqfix_latest(ended_next, 0));
    drain(40000);
    seqfix_expect_tout(what, base, rest);
    seqfix_expect_tout(what, base + 1, lost);
    seqfix_expect(what, base + 2, ALL_LINKS);
    seqfix_expect(what, base + 3, ALL_LINKS);
    next = base + 4;
    return;
  end

  if ($countones(lost) > 1) begin
    seqfix_expect_start(what, base + 1, ended + 3 * model.timeout(), seqfix_latest(
                        ended, 2 * model.timeout()));
    drain(40000);
    seqfix_expect_tout(what, base + 1, lost);
  end else begin
    while (cycle <= seqfix_latest(ended, 2 * model.timeout())) @(posedge clk);
    drain(40000);
    tb_check(seqfix_count(base + 1) == 0, $sformatf(
             "%s: a record of 0x%08h, held on one link alone", what, base + 1));
  end
  seqfix_expect_tout(what, base, rest);

  // Every link meets again at base + 2, in sequence on the links that
  // placed base + 1, and held ahead until base + 3 on the rest and on a
  // single link whose base + 1 was dropped
  resync = base + 2;
  at = seqfix_now() + 100;
  seqfix_event(resync, at, ALL_LINKS);
  seqfix_event(resync + 1, at + SEQFIX_STEP, ALL_LINKS);
  drain(40000);
  seqfix_expect(what, resync, ALL_LINKS);
  seqfix_expect(what, resync + 1, ALL_LINKS);
  next = base + 4;
endtask

task automatic test_seq_moved_trials();
  int unsigned trials;
  logic [L1ID_W-1:0] base;
  longint unsigned at;
  logic [LINKS-1:0] lost;
  int unsigned count[4];
  int unsigned single;
  trials = 12;
  single = 0;
  void'($value$plusargs("trials=%d", trials));
  foreach (count[i]) count[i] = 0;
  seqfix_moved_setup();
  seqfix_moved_start(at);
  drain(40000);
  base = L1ID_W'(5);
  for (int unsigned i = 0; i < trials; i++) begin
    seqfix_trial_e kind;
    kind = seqfix_trial_e'($urandom_range(3));
    count[kind]++;
    seqfix_trial(kind, base, base, lost);
    if (kind inside {TRIAL_ALONE, TRIAL_JOINT} && $countones(lost) == 1) single++;
  end
  $display("tb: %0d trials: %0d clean, %0d alone, %0d joint, %0d next", trials, count[TRIAL_CLEAN],
           count[TRIAL_ALONE], count[TRIAL_JOINT], count[TRIAL_NEXT]);
  $display("tb: %0d hold time-outs at 2 x TIMEOUT, %0d of them dropped into WINDOW",
           model.holds_doubled, model.holds_dropped);

  // Every kind drawn, and the model timed out exactly the holds of the
  // lone and joint trials at 2 x TIMEOUT, and dropped those held on one
  // link alone
  if (trials >= 8) begin
    foreach (count[i]) begin
      seqfix_trial_e kind;
      kind = seqfix_trial_e'(i);
      tb_check(count[i] > 0, $sformatf("no %s trial in %0d", kind.name(), trials));
    end
  end
  tb_check(model.holds_doubled == count[TRIAL_ALONE] + count[TRIAL_JOINT], $sformatf(
           "%0d hold time-outs at 2 x TIMEOUT in the model, %0d lone and joint trials",
           model.holds_doubled,
           count[TRIAL_ALONE] + count[TRIAL_JOINT]
           ));
  tb_check(model.holds_dropped == single, $sformatf(
           "%0d holds dropped by their time-out in the model, %0d trials held on one link",
           model.holds_dropped,
           single
           ));
  check_quiet_registers(1'b0);
endtask

// Base name of a test of the moved G, whose suffix names its build, or an
// empty string
function automatic string seqfix_moved_base(string name);
  string bases[7] = '{
      "top_seq_moved_alone",
      "top_seq_moved_joint",
      "top_seq_moved_next",
      "top_seq_moved_mark",
      "top_seq_moved_order",
      "top_seq_moved_trials",
      "top_seq_moved_write"
  };
  string suffixes[4] = '{"", "_r", "_reduced", "_reduced_r"};
  foreach (bases[i]) begin
    foreach (suffixes[j]) if (name == {bases[i], suffixes[j]}) return bases[i];
  end
  return "";
endfunction

function automatic string seqfix_build_suffix();
  string suffix;
  suffix = CFG.robreq ? "_r" : "";
`ifdef LRB_TB_REDUCED
  suffix = {"_reduced", suffix};
`endif
  return suffix;
endfunction

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_seqfix_test(string name);
  if (seqfix_moved_base(name) != "") return 1'b1;
  return name inside {"top_seq_hold_timeout", "top_seq_hold_timeout_one", "top_seq_hold_resolved",
                      "top_seq_ecr_damage", "top_seq_fix_reduced_r"};
endfunction

task automatic run_seqfix_test(string name);
  string base;
  base = seqfix_moved_base(name);
  if (base != "") begin
    tb_check(name == {base, seqfix_build_suffix()}, $sformatf(
             "tb: test %s run on the build of %s%s", name, base, seqfix_build_suffix()));
    name = base;
  end
  case (name)
    "top_seq_hold_timeout":     test_seq_hold_timeout();
    "top_seq_hold_timeout_one": test_seq_hold_timeout_one();
    "top_seq_hold_resolved":    test_seq_hold_resolved();
    "top_seq_ecr_damage":       test_seq_ecr_damage();
    "top_seq_fix_reduced_r":    test_seq_fix_reduced_r();
    "top_seq_moved_alone":      test_seq_moved_alone();
    "top_seq_moved_joint":      test_seq_moved_joint();
    "top_seq_moved_next":       test_seq_moved_next();
    "top_seq_moved_mark":       test_seq_moved_mark();
    "top_seq_moved_order":      test_seq_moved_order();
    "top_seq_moved_trials":     test_seq_moved_trials();
    "top_seq_moved_write":      test_seq_moved_write();
    default:                    $fatal(1, "tb: no sequence test named %s", name);
  endcase
endtask
