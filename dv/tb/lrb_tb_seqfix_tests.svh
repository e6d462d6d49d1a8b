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
// sends the L1ID bad instead, with the event's BCID and trigger type.
function automatic void seqfix_event(logic [L1ID_W-1:0] l1id, longint unsigned at,
                                     logic [LINKS-1:0] mask, int damaged = -1,
                                     logic [L1ID_W-1:0] bad = '0);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    if (!mask[k]) continue;
    frag = event_frag(k, (k == damaged) ? bad : l1id, bcid, ttype, fixed_opts(8, 2, 0));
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
// Selection
// ============================================================================

function automatic bit is_seqfix_test(string name);
  return name inside {"top_seq_hold_timeout", "top_seq_hold_timeout_one", "top_seq_hold_resolved",
                      "top_seq_ecr_damage", "top_seq_fix_reduced_r"};
endfunction

task automatic run_seqfix_test(string name);
  case (name)
    "top_seq_hold_timeout":     test_seq_hold_timeout();
    "top_seq_hold_timeout_one": test_seq_hold_timeout_one();
    "top_seq_hold_resolved":    test_seq_hold_resolved();
    "top_seq_ecr_damage":       test_seq_ecr_damage();
    "top_seq_fix_reduced_r":    test_seq_fix_reduced_r();
    default:                    $fatal(1, "tb: no sequence test named %s", name);
  endcase
endtask
