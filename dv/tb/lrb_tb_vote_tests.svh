// ============================================================================
// lrb_tb_vote_tests.svh
// Reference vote after a flush and after the reset pin
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// A complete event leaves this soon after its last fragment, far less than
// the TIMEOUT a lapse would cost
localparam longint unsigned VOTE_LEAVE_BOUND = 4000;

// Cycles a step at the low TIMEOUT may take to empty
localparam longint unsigned VOTE_DRAIN = 100000;

// Links that sent each L1ID of the current step and the links its record
// expects, and the fragments each link drops
logic [LINKS-1:0] vote_sent[logic [L1ID_W-1:0]];
logic [LINKS-1:0] vote_expected[logic [L1ID_W-1:0]];
longint unsigned vote_dropped_before[LINKS];
int unsigned vote_drops[LINKS];
int unsigned vote_fragments;

function automatic longint unsigned vote_dropped(int k);
  return model.link_count[k][LC_WINDOW] + model.link_count[k][LC_LATE] +
      model.link_count[k][LC_DUP];
endfunction

function automatic void vote_step_start();
  vote_sent.delete();
  vote_expected.delete();
  vote_fragments = 0;
  for (int k = 0; k < LINKS; k++) begin
    vote_dropped_before[k] = vote_dropped(k);
    vote_drops[k] = 0;
  end
endfunction

// Link k comes back at event base + first[k] and sends every later event up
// to base + events - 1 back to back. Its first fragment starts at link cycle
// start + at[k]. The first fragment of link damaged carries a corrupted
// L1ID, which the vote must drop, and that of link repeated is sent twice.
function automatic void vote_staggered(logic [L1ID_W-1:0] base, int unsigned events,
                                       int unsigned first[LINKS], longint unsigned at[LINKS],
                                       longint unsigned start, event_opts_t opts, int damaged = -1,
                                       logic [LINKS-1:0] expected = ALL_LINKS, int repeated = -1);
  for (int k = 0; k < LINKS; k++) push_plain(k, JOB_AT, int'(start + at[k]));
  for (int unsigned i = 0; i < events; i++) begin
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bcid = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    vote_sent[base+i] = '0;
    vote_expected[base+i] = expected;
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      if (i < first[k]) continue;
      if (k == damaged && i == first[k]) begin
        frag = event_frag(k, (base + i) ^ 32'h0010_0000, bcid, ttype, opts);
        vote_drops[k]++;
      end else begin
        frag = event_frag(k, base + i, bcid, ttype, opts);
        vote_sent[base+i][k] = 1'b1;
        vote_fragments++;
      end
      push_job(k, JOB_SEND, frag.build());
      if (k == repeated && i == first[k]) begin
        push_job(k, JOB_SEND, frag.build());
        vote_drops[k]++;
      end
    end
  end
endfunction

// Every undamaged fragment of the step left in the record of its own L1ID
// without EVMM, and an event misses exactly the expected links that never
// sent it
task automatic vote_step_check(string what);
  int unsigned placed;
  longint unsigned longest;
  placed  = 0;
  longest = 0;
  foreach (vote_sent[x]) begin
    rec_info_t info;
    logic [LINKS-1:0] missing;
    if (!find_record(x, info)) begin
      model.fail($sformatf("%s: no record of 0x%08h", what, x));
      continue;
    end
    missing = vote_expected[x] & ~vote_sent[x];
    tb_check(
        LINKS'(info.present) == vote_sent[x] && info.tout == (missing != '0) &&
                 LINKS'(info.missing) == missing,
        $sformatf(
        "%s: record 0x%08h present 0x%04h missing 0x%04h tout %0b, links sent 0x%04h",
        what,
        x,
        info.present,
        info.missing,
        info.tout,
        vote_sent[x]
        ));
    if (info.completed != 0) begin
      if (info.cycle - info.completed > longest) longest = info.cycle - info.completed;
      tb_check(info.cycle < info.completed + VOTE_LEAVE_BOUND, $sformatf(
               "%s: record 0x%08h left %0d cycles after its last fragment",
               what,
               x,
               info.cycle - info.completed
               ));
    end
    for (int k = 0; k < LINKS; k++) begin
      if (info.present[k]) placed++;
      tb_check(!info.summary[k][ES_EVMM], $sformatf(
               "%s: record 0x%08h link %0d has EVMM", what, x, k));
    end
  end
  tb_check(placed == vote_fragments, $sformatf(
           "%s: %0d of %0d undamaged fragments reached a record", what, placed, vote_fragments));
  for (int k = 0; k < LINKS; k++) begin
    tb_check(vote_dropped(k) - vote_dropped_before[k] == vote_drops[k], $sformatf(
             "%s: link %0d dropped %0d fragments (WINDOW, LATE, DUP), %0d damaged",
             what,
             k,
             vote_dropped(
                 k
             ) - vote_dropped_before[k],
             vote_drops[k]
             ));
  end
  $display(
      "tb: %s: %0d events, %0d of %0d fragments placed, complete records out within %0d cycles",
      what, vote_sent.size(), placed, vote_fragments, longest);
endtask

task automatic vote_flush();
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  repeat (16) @(posedge clk);
endtask

// Random order of 0 to LINKS - 1
function automatic void vote_shuffle(output int unsigned order[LINKS]);
  for (int k = 0; k < LINKS; k++) order[k] = k;
  for (int k = LINKS - 1; k > 0; k--) begin
    int unsigned j;
    int unsigned swap;
    j = $urandom_range(k);
    swap = order[k];
    order[k] = order[j];
    order[j] = swap;
  end
endfunction

// ============================================================================
// top_vote_sixteen
// ============================================================================

// Every link comes back on its own first L1ID, so no L1ID gathers a
// majority and each candidate lapses in turn. The first lapse sets the
// reference, and every later one lies inside its window.
task automatic vote_sixteen(string what, logic [L1ID_W-1:0] base, longint unsigned spacing,
                            bit shuffle, event_opts_t opts);
  int unsigned first[LINKS];
  int unsigned order[LINKS];
  longint unsigned at[LINKS];
  vote_step_start();
  if (shuffle) begin
    vote_shuffle(first);
    vote_shuffle(order);
  end else begin
    for (int k = 0; k < LINKS; k++) begin
      first[k] = k;
      order[k] = k;
    end
  end
  for (int k = 0; k < LINKS; k++) at[order[k]] = k * spacing;
  for (int k = 0; k < LINKS; k++) begin
    $display("tb: %s: link %0d starts at 0x%08h, %0d cycles after the first", what, k,
             base + first[k], at[k]);
  end
  vote_staggered(base, LINKS + 24, first, at, g_link[0].u_bfm.cycles + 100, opts);
  drain(400000);
  vote_step_check(what);
endtask

// Nine links on one L1ID win the vote with their last entry, while seven
// other candidates wait on four other L1IDs, one of them held by four
// links. Every candidate left is inside the voted window.
task automatic vote_majority(string what, logic [L1ID_W-1:0] base, event_opts_t opts);
  int unsigned first[LINKS];
  longint unsigned at[LINKS];
  int unsigned order[LINKS];
  int unsigned majority;
  majority = LINKS / 2 + 1;
  vote_step_start();
  for (int k = 0; k < LINKS; k++) begin
    if (k < majority) first[k] = 0;
    else if (k < majority + 4) first[k] = 3;
    else first[k] = 5 + k - majority - 4;
  end

  // The majority's links interleaved with the others, its last link last
  begin
    int unsigned n;
    n = 0;
    for (int k = 0; k < LINKS - 1; k++) begin
      if (k + majority < LINKS) order[n++] = k + majority;
      if (k < majority - 1) order[n++] = k;
    end
    order[LINKS-1] = majority - 1;
  end
  for (int k = 0; k < LINKS; k++) at[order[k]] = k * 200;
  vote_staggered(base, LINKS + 16, first, at, g_link[0].u_bfm.cycles + 100, opts);
  drain(VOTE_DRAIN);
  vote_step_check(what);
endtask

// Fewer than half the links come back within TIMEOUT, two of them on each
// L1ID but the last, so no vote is won and every candidate lapses. The
// first lapse sets the reference, and the other links come back later
// inside its window.
task automatic vote_lapse(string what, logic [L1ID_W-1:0] base, longint unsigned timeout_cycles,
                          event_opts_t opts);
  int unsigned first[LINKS];
  longint unsigned at[LINKS];
  int unsigned early;
  early = (LINKS - 1) / 2;
  vote_step_start();
  for (int k = 0; k < LINKS; k++) begin
    if (k < early) begin
      first[k] = 2 * (k % 4);
      at[k] = k * 150;
    end else begin
      first[k] = 8 + k - early;
      at[k] = timeout_cycles + early * 150 + 2000 + (k - early) * 150;
    end
  end
  vote_staggered(base, LINKS + 16, first, at, g_link[0].u_bfm.cycles + 100, opts);
  drain(VOTE_DRAIN);
  vote_step_check(what);
endtask

// The first fragment of one link carries a damaged L1ID and reaches the
// vote first. The other links resume at neighbouring events and win the
// vote over the window without a lapse, and only the damaged fragment is
// dropped.
task automatic vote_damaged_first(string what, logic [L1ID_W-1:0] base, event_opts_t opts);
  int unsigned first[LINKS];
  longint unsigned at[LINKS];
  int damaged;
  damaged = 3 % LINKS;
  vote_step_start();
  for (int k = 0; k < LINKS; k++) begin
    first[k] = k;
    at[k] = (k == damaged) ? 0 : (k + 1) * 300;
  end
  vote_staggered(base, LINKS + 16, first, at, g_link[0].u_bfm.cycles + 100, opts, damaged);
  drain(VOTE_DRAIN);
  vote_step_check(what);
endtask

// With the reference set, half the links jump two ECRs ahead and the other
// half stop. The first fragment of link 0 comes twice, and the copy is a
// duplicate of its candidate. The half that jumped holds no majority until software disables
// the stopped links, and their waiting fragments then win the vote. The
// stopped links come back fresh inside the new window.
task automatic vote_mask_change(string what, logic [L1ID_W-1:0] base, event_opts_t opts);
  int unsigned first[LINKS];
  longint unsigned at[LINKS];
  logic [LINKS-1:0] half;
  half = '0;
  for (int k = 0; k < LINKS / 2; k++) half[k] = 1'b1;
  for (int i = 0; i < 12; i++) begin
    wait_queue_below(6);
    send_event(base - 32'h0200_0000 + i, opts);
  end
  drain();

  vote_step_start();
  for (int k = 0; k < LINKS; k++) begin
    first[k] = half[k] ? 0 : 1000;
    at[k] = 0;
  end
  vote_staggered(base, 12, first, at, g_link[0].u_bfm.cycles + 100, opts, -1, half, 0);
  repeat (3000) @(posedge clk);
  tb_check(model.events.size() == 0 && model.holds_any(), $sformatf(
           "%s: the vote did not wait for the links to be disabled", what));
  set_links(half);
  drain(VOTE_DRAIN);
  vote_step_check(what);

  set_links(ALL_LINKS);
  vote_step_start();
  for (int k = 0; k < LINKS; k++) begin
    first[k] = 0;
    at[k] = 0;
  end
  vote_staggered(base + 12, 12, first, at, g_link[0].u_bfm.cycles + 100, opts);
  drain(VOTE_DRAIN);
  vote_step_check({what, ", links enabled again"});
endtask

task automatic test_vote_sixteen();
  event_opts_t opts;
  logic [31:0] value;
  opts = default_opts();
  opts.max_data = 8;
  opts.max_status = 2;
  reset_block();
  enable_nodes(16, 8);
  u_farm.latency_mean = 200;
  u_farm.latency_dist = LAT_UNIFORM;

  // Traffic, then a flush. The links come back with up to 94 us of skew at
  // the reset TIMEOUT of 150 us.
  for (int i = 0; i < 24; i++) begin
    wait_queue_below(6);
    send_event(32'h0100_0000 + i, opts);
  end
  drain();
  vote_flush();
  vote_sixteen("sixteen after a flush", 32'h0200_0000, 3000, 1'b0, opts);
  check_quiet_registers(1'b0);

  // TIMEOUT set low through its register
  apb_write(REG_TIMEOUT, 32'd8000);
  vote_flush();
  vote_majority("majority after a flush", 32'h0200_1000, opts);
  vote_flush();
  vote_lapse("lapse after a flush", 32'h0200_2000, 8000, opts);
  vote_flush();
  vote_damaged_first("damaged first fragment after a flush", 32'h0200_3000, opts);
  vote_flush();
  vote_mask_change("links disabled under a waiting vote", 32'h0700_0000, opts);
  check_quiet_registers(1'b0);

  // Traffic stopped by the reset pin, then the links come back in a random
  // order on a random first L1ID each
  for (int i = 0; i < 40; i++) send_event(32'h0300_0000 + i, opts);
  wait_records(6);
  clear_jobs();
  rst_n <= 1'b0;
  repeat (100) @(posedge clk);
  clear_jobs();
  rst_n <= 1'b1;
  @(dp_released);
  @(posedge clk);
  enable_nodes(16, 8);
  apb_write(REG_TIMEOUT, 32'd8000);
  apb_read(REG_TIMEOUT, value);
  vote_sixteen("sixteen after the reset pin", 32'h0400_0000, 300, 1'b1, opts);
  vote_flush();
  vote_majority("majority after the reset pin and a flush", 32'h0400_1000, opts);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_vote_test(string name);
  return name inside {"top_vote_sixteen"};
endfunction

task automatic run_vote_test(string name);
  case (name)
    "top_vote_sixteen": test_vote_sixteen();
    default:            $fatal(1, "tb: no vote test named %s", name);
  endcase
endtask
