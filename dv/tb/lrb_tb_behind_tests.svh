// ============================================================================
// lrb_tb_behind_tests.svh
// Fragments held behind L at a short TIMEOUT
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// Cycles from the end words of the event before the damaged one to the
// first end word of the damaged one
localparam longint unsigned BEHIND_BEFORE = 118;

// Cycles the damaged link stays silent after its end word
localparam longint unsigned BEHIND_SILENT = 600;

localparam int unsigned BEHIND_TRIALS = 16;

// Events 1 to 4 on every link at a TIMEOUT of 3,000, each leaving complete
task automatic behind_setup();
  longint unsigned start;
  seqfix_moved_setup();
  u_rec_sink.ready_pct = 100;
  u_mon_sink.ready_pct = 100;
  u_req_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;
  start = seqfix_now() + 100;
  for (int i = 1; i <= 4; i++) begin
    seqfix_event(L1ID_W'(i), start + SEQFIX_STEP * (i - 1), ALL_LINKS);
  end
  drain(40000);
  for (int i = 1; i <= 4; i++) seqfix_expect("before", L1ID_W'(i), ALL_LINKS);
endtask

task automatic behind_timeout(logic [31:0] timeout);
  drain(40000);
  apb_write(REG_TIMEOUT, timeout);
  repeat (GRACE) @(posedge clk);
  tb_check(model.timeout() == timeout, $sformatf("TIMEOUT %0d not taken by the model", timeout));
endtask

// Event l1id with link late's copy carrying bad. That copy starts delay
// cycles after the other links, or with first set delay cycles before
// them. Every copy has the same length, BCID and trigger type, so the end
// words keep the offset and only EVMM can tell the damaged copy apart.
function automatic void behind_event(logic [L1ID_W-1:0] l1id, longint unsigned at, int late,
                                     longint unsigned delay, bit first, logic [L1ID_W-1:0] bad);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    longint unsigned start;
    frag  = event_frag(k, (k == late) ? bad : l1id, bcid, ttype, fixed_opts(8, 2, 0));
    start = ((k == late) != first) ? at + delay : at;
    push_plain(k, JOB_AT, int'(start));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

// Last end word of l1id seen after cycle since
task automatic behind_wait_end(logic [L1ID_W-1:0] l1id, longint unsigned since,
                               output longint unsigned ended);
  while (!(model.end_seen.exists(l1id) && model.end_seen[l1id] > since)) @(posedge clk);
  ended = model.end_seen[l1id];
endtask

// DUP, LATE, WINDOW and EVMM of link k, from the block and from the model
typedef logic [31:0] behind_drops_t[2][4];

task automatic behind_read_drops(int k, output behind_drops_t drops);
  logic [31:0] value[4];
  int unsigned counters[4] = '{LC_DUP, LC_LATE, LC_WINDOW, LC_EVMM};
  seqfix_read_drops(k, value);
  foreach (counters[c]) begin
    drops[0][c] = value[c];
    drops[1][c] = 32'(model.link_count[k][counters[c]]);
  end
endtask

// Counts of link k that rose in the block exactly as in the model
task automatic behind_expect_drops(string what, int k, behind_drops_t start);
  behind_drops_t after;
  string names[4] = '{"DUP", "LATE", "WINDOW", "EVMM"};
  behind_read_drops(k, after);
  for (int c = 0; c < 4; c++) begin
    logic [31:0] block_rise;
    logic [31:0] model_rise;
    block_rise = after[0][c] - start[0][c];
    model_rise = after[1][c] - start[1][c];
    tb_check(
        block_rise == model_rise, $sformatf(
        "%s: link %0d %s count rose by %0d, model %0d", what, k, names[c], block_rise, model_rise));
  end
endtask

// Event l1id - 1 on every link, then l1id BEHIND_BEFORE cycles later with
// link late's copy damaged to bad, behind L = l1id - 1. With TIMEOUT at
// most the slot count the copy is placed at l1id with EVMM as soon as it
// is held with that slot open, or as soon as the slot opens when it was
// held first. Both events leave complete. Returns whether the record of
// l1id came out without link late.
task automatic behind_trial(string what, logic [L1ID_W-1:0] l1id, int late, longint unsigned delay,
                            bit first, logic [L1ID_W-1:0] bad, output bit lost);
  longint unsigned at;
  longint unsigned since;
  longint unsigned ended_before;
  longint unsigned ended_others;
  longint unsigned ended_late;
  longint unsigned ended_first;
  longint unsigned offset;
  behind_drops_t drops;
  rec_info_t info;
  wait_links();
  behind_read_drops(late, drops);
  since = cycle;
  at = seqfix_now() + 100;
  seqfix_event(l1id - 1, at, ALL_LINKS);
  behind_event(l1id, at + BEHIND_BEFORE, late, delay, first, bad);

  // The damaged copy's L1ID names an event long gone, so its end word is
  // the one seen after since
  behind_wait_end(l1id - 1, since, ended_before);
  behind_wait_end(l1id, since, ended_others);
  behind_wait_end(bad, since, ended_late);
  offset = first ? ended_others - ended_late : ended_late - ended_others;
  ended_first = first ? ended_late : ended_others;
  $display("tb: %s: end words of 0x%08h at %0d, of 0x%08h at %0d, link %0d's 0x%08h at %0d", what,
           l1id - 1, ended_before, l1id, ended_others, late, bad, ended_late);
  tb_check(ended_first - ended_before == BEHIND_BEFORE && offset == delay, $sformatf(
           "%s: end words %0d and %0d cycles apart, sent %0d and %0d apart",
           what,
           ended_first - ended_before,
           offset,
           BEHIND_BEFORE,
           delay
           ));

  while (cycle < ended_late + BEHIND_SILENT) @(posedge clk);
  drain(40000);
  seqfix_expect(what, l1id - 1, ALL_LINKS);
  seqfix_expect(what, l1id, ALL_LINKS, seqfix_link(late));
  lost = !find_record(l1id, info) || !info.present[late];
  if (find_record(l1id, info) && rec_first_valid.exists(l1id)) begin
    $display("tb: %s: record 0x%08h at %0d, present 0x%04h TOUT %0b", what, l1id,
             rec_first_valid[l1id], info.present, info.tout);
  end
  behind_expect_drops(what, late, drops);
endtask

// ============================================================================
// top_seq_behind_open on the full-size builds
// ============================================================================

// Repetitions at TIMEOUT of a quarter and a half of the slot count, the
// highest link's damaged copy 2 to 31 cycles after the other links, then
// one with the damaged copy first
task automatic behind_trials(logic [31:0] timeout, inout logic [L1ID_W-1:0] l1id);
  int late;
  int unsigned lost_count;
  longint unsigned delay;
  bit lost;
  string what;
  late = LINKS - 1;
  lost_count = 0;
  behind_timeout(timeout);

  for (int t = 0; t < BEHIND_TRIALS; t++) begin
    delay = $urandom_range(31, 2);
    what  = $sformatf("TIMEOUT %0d, trial %0d, link %0d %0d cycles after", timeout, t, late, delay);
    behind_trial(what, l1id, late, delay, 1'b0, l1id - 3, lost);
    if (lost) lost_count++;
    l1id += 2;
  end
  $display("tb: TIMEOUT %0d: link %0d's copy lost in %0d of %0d trials", timeout, late, lost_count,
           BEHIND_TRIALS);

  delay = $urandom_range(31, 2);
  what  = $sformatf("TIMEOUT %0d, link %0d %0d cycles before", timeout, late, delay);
  behind_trial(what, l1id, late, delay, 1'b1, l1id - 3, lost);
  l1id += 2;
  check_quiet_registers(1'b0);
endtask

task automatic test_seq_behind_open();
  logic [L1ID_W-1:0] l1id;
  behind_setup();
  l1id = L1ID_W'(6);
  behind_trials(32'(CFG.slots / 4), l1id);
  behind_trials(32'(CFG.slots / 2), l1id);
endtask

// ============================================================================
// top_seq_behind_open on the reduced builds
// ============================================================================

// TIMEOUT of 16, a quarter of the slot count. Event 5 on every link, then
// event 6 on links 0 to 2 and, two cycles later, link 3's copy with L1ID 3.
// Then the same at events 7 and 8 with link 3's copy first. The hold
// behind L drops after 16 cycles, so that copy leads by at most 6.
task automatic test_seq_behind_open_reduced();
  bit lost;
  behind_setup();
  behind_timeout(32'(CFG.slots / 4));
  behind_trial("link 3 after", L1ID_W'(6), LINKS - 1, 2, 1'b0, L1ID_W'(3), lost);
  behind_trial("link 3 first", L1ID_W'(8), LINKS - 1, $urandom_range(6, 2), 1'b1, L1ID_W'(5), lost);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_behind_test(string name);
  string suffixes[4] = '{"", "_r", "_reduced", "_reduced_r"};
  foreach (suffixes[j]) if (name == {"top_seq_behind_open", suffixes[j]}) return 1'b1;
  return 1'b0;
endfunction

task automatic run_behind_test(string name);
  tb_check(name == {"top_seq_behind_open", seqfix_build_suffix()}, $sformatf(
           "tb: test %s run on the build of top_seq_behind_open%s", name, seqfix_build_suffix()));
`ifdef LRB_TB_REDUCED
  test_seq_behind_open_reduced();
`else
  test_seq_behind_open();
`endif
endtask
