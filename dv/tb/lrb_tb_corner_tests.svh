// ============================================================================
// lrb_tb_corner_tests.svh
// Page exhaustion, idle gaps, skew and decision floods
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// Fragments of one event with shared BCID and trigger type, one per link
function automatic void build_event(logic [L1ID_W-1:0] l1id, event_opts_t opts,
                                    output link_word_q_t words[LINKS]);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = event_frag(k, l1id, bcid, ttype, opts);
    words[k] = frag.build();
  end
endfunction

// Sends one event on the links of mask at the link cycle `at`
function automatic void send_event_at(longint unsigned at, logic [L1ID_W-1:0] l1id,
                                      event_opts_t opts, logic [LINKS-1:0] mask);
  link_word_q_t words[LINKS];
  build_event(l1id, opts, words);
  for (int k = 0; k < LINKS; k++) begin
    if (!mask[k]) continue;
    push_plain(k, JOB_AT, int'(at));
    if (opts.skew > 0) push_gap(k, $urandom_range(opts.skew));
    push_job(k, JOB_SEND, words[k]);
  end
endfunction

function automatic int unsigned records_with(int unsigned link, int unsigned bit_index);
  int unsigned count;
  count = 0;
  foreach (model.records[i]) if (model.records[i].summary[link][bit_index]) count++;
  return count;
endfunction

task automatic expect_link_counter(int unsigned link, int unsigned counter, logic [31:0] value);
  expect_reg(REG_LINK_CNT + 16'(64 * link + 4 * counter), value, '1, $sformatf(
             "link %0d %s", link, link_counter_name(counter)));
endtask

// ============================================================================
// Port watch
// ============================================================================

// First cycles at which BUSY and the XOFF of one link were seen high, and
// the free page count of the latest poll at that moment
bit              watch_on = 1'b0;
int unsigned     watch_link = 0;
longint unsigned watch_busy_first = 0;
longint unsigned watch_xoff_first = 0;
longint unsigned watch_xoff_cycles = 0;
longint unsigned watch_cycles = 0;
int unsigned     watch_free_now = 0;
int unsigned     watch_free_at_busy = 0;
int unsigned     watch_free_at_xoff = 0;
int unsigned     watch_free_min = 0;
longint unsigned watch_polls = 0;
bit              watch_poll_on = 1'b0;

always @(posedge clk) begin
  if (watch_on && rst_n === 1'b1) begin
    watch_cycles++;
    if (link_xoff[watch_link] === 1'b1) begin
      watch_xoff_cycles++;
      if (watch_xoff_first == 0) begin
        watch_xoff_first   = cycle;
        watch_free_at_xoff = watch_free_now;
      end
    end
    if (busy === 1'b1 && watch_busy_first == 0) begin
      watch_busy_first   = cycle;
      watch_free_at_busy = watch_free_now;
    end
  end
end

// Reads FREE_PAGES back to back until watch_poll_on falls. The APB model
// has one master, so nothing else may access registers meanwhile.
task automatic poll_free_pages();
  logic [31:0] value;
  watch_free_min = CFG.pages;
  watch_free_now = CFG.pages;
  watch_polls    = 0;
  while (watch_poll_on) begin
    apb_read(REG_FREE_PAGES, value);
    watch_free_now = value[13:0];
    if (watch_free_now < watch_free_min) watch_free_min = watch_free_now;
    watch_polls++;
  end
endtask

function automatic void watch_start(int unsigned link);
  watch_link         = link;
  watch_busy_first   = 0;
  watch_xoff_first   = 0;
  watch_xoff_cycles  = 0;
  watch_cycles       = 0;
  watch_free_at_busy = 0;
  watch_free_at_xoff = 0;
  watch_on           = 1'b1;
  watch_poll_on      = 1'b1;
endfunction

// ============================================================================
// top_seq_backward
// ============================================================================

// Backward L1ID damage inside and outside the window, a damage to the
// link's previous L1ID, and duplicates before and after their event closed
task automatic test_seq_backward();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  rec_info_t info;
  link_word_q_t words[LINKS];
  opts = default_opts();
  opts.max_data = 8;
  opts.skew = 2;
  base = 32'h0800_0100;
  reset_block();
  enable_nodes(8);
  apb_write(REG_TIMEOUT, 32'd6000);
  for (int i = 0; i < 10; i++) send_event(base + i, opts);
  wait_links();

  // Three behind on link 2, inside the window
  build_event(base + 10, opts, words);
  for (int k = 0; k < LINKS; k++) begin
    if (k == 2) push_job(k, JOB_BAD_HEADER, words[k], 4, (base + 10) ^ (base + 7));
    else push_job(k, JOB_SEND, words[k]);
  end
  send_event(base + 11, opts);

  // Link 3 repeats its previous L1ID
  build_event(base + 12, opts, words);
  for (int k = 0; k < LINKS; k++) begin
    if (k == 3) push_job(k, JOB_BAD_HEADER, words[k], 4, (base + 12) ^ (base + 11));
    else push_job(k, JOB_SEND, words[k]);
  end
  send_event(base + 13, opts);
  send_event(base + 14, opts);

  // Far behind on link 4, outside the window
  build_event(base + 15, opts, words);
  for (int k = 0; k < LINKS; k++) begin
    if (k == 4) push_job(k, JOB_BAD_HEADER, words[k], 4, 32'h0001_0000);
    else push_job(k, JOB_SEND, words[k]);
  end
  send_event(base + 16, opts);

  // Duplicate while the event is open, on link 6
  build_event(base + 17, opts, words);
  for (int k = 0; k < LINKS; k++) begin
    if (k == 6) push_job(k, JOB_DUPLICATE, words[k]);
    else push_job(k, JOB_SEND, words[k]);
  end
  drain();

  // Duplicate on link 5 after its event has left
  build_event(base + 18, opts, words);
  for (int k = 0; k < LINKS; k++) push_job(k, JOB_SEND, words[k]);
  drain();
  push_job(5 % LINKS, JOB_SEND, words[5%LINKS]);
  drain();

  // Link 8 sends its fragment of event 19 after the event timed out
  build_event(base + 19, opts, words);
  for (int k = 0; k < LINKS; k++) if (k != 8) push_job(k, JOB_SEND, words[k]);
  drain();
  push_job(8 % LINKS, JOB_SEND, words[8%LINKS]);
  send_event(base + 20, opts);
  drain();

  tb_check(find_record(base + 10, info
           ) && !info.tout && info.present[2] && info.summary[2][ES_EVMM], $sformatf(
           "event 0x%08h: tout %0b, link 2 present %0b summary 0x%02h",
           base + 10,
           info.tout,
           info.present[2],
           info.summary[2]
           ));
  tb_check(find_record(base + 12, info) && info.tout && info.missing[3], $sformatf(
           "event 0x%08h: tout %0b missing 0x%04h", base + 12, info.tout, info.missing));
  tb_check(find_record(base + 13, info) && !info.tout && !info.summary[3][ES_EVMM], $sformatf(
           "event 0x%08h: tout %0b, link 3 summary 0x%02h", base + 13, info.tout, info.summary[3]));
  tb_check(find_record(base + 15, info
           ) && !info.tout && info.present[4] && info.summary[4][ES_EVMM], $sformatf(
           "event 0x%08h: tout %0b, link 4 present %0b summary 0x%02h",
           base + 15,
           info.tout,
           info.present[4],
           info.summary[4]
           ));
  tb_check(find_record(base + 19, info) && info.tout && info.missing == MAX_LINKS'(1) << 8,
           $sformatf("event 0x%08h: tout %0b missing 0x%04h", base + 19, info.tout, info.missing));
  tb_check(find_record(base + 20, info) && !info.tout, $sformatf(
           "event 0x%08h: tout %0b", base + 20, info.tout));
  tb_check(model.records.size() == 21, $sformatf("%0d records of 21", model.records.size()));
  expect_link_counter(2, LC_EVMM, 1);
  expect_link_counter(3, LC_DUP, 1);
  expect_link_counter(4, LC_EVMM, 1);
  expect_link_counter(5, LC_DUP, 1);
  expect_link_counter(5, LC_LATE, 0);
  expect_link_counter(6, LC_DUP, 1);
  expect_link_counter(8, LC_LATE, 1);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_behind_last
// ============================================================================

// A fragment behind L that nothing follows on its link is dropped after the
// timeout. It opens no event, and the link's next event is placed normally.
task automatic test_seq_behind_last();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  rec_info_t info;
  link_word_q_t words[LINKS];
  opts = default_opts();
  opts.max_data = 8;
  base = 32'h0900_0040;
  reset_block();
  enable_nodes(8);
  apb_write(REG_TIMEOUT, 32'd6000);
  for (int i = 0; i < 10; i++) send_event(base + i, opts);
  drain();

  build_event(base + 3, opts, words);
  push_job(7 % LINKS, JOB_SEND, words[7%LINKS]);
  drain(100000);
  tb_check(!find_record(base + 10, info), $sformatf(
           "event 0x%08h opened by the fragment behind L", base + 10));

  send_event(base + 10, opts);
  drain();

  tb_check(find_record(base + 10, info
           ) && !info.tout && info.missing == '0 && !info.summary[7][ES_EVMM], $sformatf(
           "event 0x%08h: tout %0b missing 0x%04h, link 7 summary 0x%02h",
           base + 10,
           info.tout,
           info.missing,
           info.summary[7]
           ));
  tb_check(model.records.size() == 11, $sformatf("%0d records of 11", model.records.size()));
  expect_link_counter(7, LC_WINDOW, 1);
  expect_link_counter(7, LC_EVMM, 0);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_idle_gap
// ============================================================================

// Every slot is left with a released tag, and traffic resumes after a
// pause of 128, 200 and then 255 ECRs in which no fragment arrives at all
task automatic test_idle_gap();
  event_opts_t opts;
  logic [7:0] ecr;
  int unsigned gaps[3];
  int unsigned sent;
  opts = default_opts();
  opts.max_data = 4;
  opts.max_status = 2;
  gaps = '{128, 200, 255};
  ecr = 8'h05;
  sent = 0;
  reset_block();
  enable_nodes(16, 4);
  u_farm.latency_mean = 40;
  u_farm.latency_dist = LAT_UNIFORM;
  for (int i = 0; i < CFG.slots + 8; i++) begin
    wait_queue_below(6);
    send_event({ecr, 24'(i)}, opts);
    sent++;
  end
  drain();

  foreach (gaps[g]) begin
    repeat (5000) @(posedge clk);
    ecr = ecr + 8'(gaps[g]);
    $display("tb: traffic resumes at ECR 0x%02h after %0d ECRs", ecr, gaps[g]);
    for (int i = 0; i < CFG.slots + 8; i++) begin
      wait_queue_below(6);
      send_event({ecr, 24'(i)}, opts);
      sent++;
    end
    drain();
  end

  tb_check(model.records.size() == sent, $sformatf(
           "%0d records of %0d events", model.records.size(), sent));
  foreach (model.records[i]) begin
    rec_info_t info;
    bit evmm;
    info = model.records[i];
    evmm = 1'b0;
    for (int k = 0; k < LINKS; k++) evmm |= info.summary[k][ES_EVMM];
    if (info.tout || evmm) begin
      model.fail($sformatf("event 0x%08h: tout %0b, EVMM %0b", info.l1id, info.tout, evmm));
      break;
    end
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_vote_skew
// ============================================================================

// After two ECRs without a trigger every link is outside the window and the
// reference is taken by the vote. Link k starts k * 16,000 cycles late, so
// the last link lags the first by 100 us, and the first link's candidate
// must not lapse before the vote. Events come every 1,200 cycles, so the
// 100 us of skew keep 40 slots open, below the slot mark of 56.
task automatic test_vote_skew();
  event_opts_t opts;
  int unsigned events_n;
  longint unsigned start;
  longint unsigned lag;
  opts = default_opts();
  opts.max_data = 8;
  opts.max_status = 2;
  events_n = 120;
  lag = 48000 / ((LINKS > 1) ? LINKS - 1 : 1);
  reset_block();
  enable_nodes(16, 8);
  for (int i = 0; i < 10; i++) send_event(32'h0500_0000 + i, opts);
  drain();

  start = g_link[0].u_bfm.cycles + 100;
  for (int i = 0; i < events_n; i++) begin
    link_word_q_t words[LINKS];
    build_event(32'h0700_0000 + i, opts, words);
    for (int k = 0; k < LINKS; k++) begin
      push_plain(k, JOB_AT, int'(start + k * lag + i * 1200));
      push_job(k, JOB_SEND, words[k]);
    end
  end
  drain();

  tb_check(model.records.size() == events_n + 10, $sformatf(
           "%0d records of %0d events", model.records.size(), events_n + 10));
  foreach (model.records[i]) begin
    rec_info_t info;
    info = model.records[i];
    tb_check(!info.tout, $sformatf("event 0x%08h timed out, missing 0x%04h", info.l1id, info.missing
             ));
    for (int k = 0; k < LINKS; k++) begin
      tb_check(!info.summary[k][ES_EVMM], $sformatf("event 0x%08h link %0d EVMM", info.l1id, k));
    end
  end
  check_quiet_registers(1'b0);

  // A lone candidate lapses TIMEOUT cycles after it entered and is dropped.
  // It opens no slot, and the next event is complete on every link.
  begin
    link_word_q_t words[LINKS];
    rec_info_t info;
    logic [L1ID_W-1:0] next;
    longint unsigned timeout_cycles;
    timeout_cycles = 20000;
    next = 32'h0700_0000 + events_n;
    apb_write(REG_TIMEOUT, 32'(timeout_cycles));
    build_event(32'h0900_0000, opts, words);
    push_job(0, JOB_SEND, words[0]);
    wait_links();
    repeat (timeout_cycles - 2000) @(posedge clk);
    expect_link_counter(0, LC_WINDOW, 0);
    drain(4 * timeout_cycles);
    expect_link_counter(0, LC_WINDOW, 1);
    tb_check(!find_record(next, info), $sformatf("event 0x%08h opened by the lapsed candidate", next
             ));

    send_event(next, opts);
    drain();
    tb_check(find_record(next, info
             ) && !info.tout && info.missing == '0 && !info.summary[0][ES_EVMM], $sformatf(
             "event 0x%08h: tout %0b missing 0x%04h, link 0 summary 0x%02h",
             next,
             info.tout,
             info.missing,
             info.summary[0]
             ));
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_pages_exhausted
// ============================================================================

// Every slot is opened by all links but the last, with fragments of four
// pages and no water mark, so the store runs down to the reserve and later
// fragments are cut. The last link then completes the events oldest first.
task automatic test_pages_exhausted();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  logic [LINKS-1:0] early;
  link_word_q_t late_words[$];
  logic [31:0] value;
  int unsigned reserve_pages;
  int unsigned late_link;
  int unsigned cut_records;
  opts = fixed_opts(48, 2, 1);
  late_link = LINKS - 1;
  early = ALL_LINKS;
  early[late_link] = 1'b0;
  base = 32'h0300_0100;
  reset_block();
  enable_nodes(16, 8);
  u_farm.latency_mean = 100;
  model.page_cut_allowed = 1'b1;

  // Water marks out of reach
  apb_write(REG_SLOT_MARKS, 32'h01FE_01FF);
  apb_write(REG_PAGE_MARKS, 32'h0000_0000);
  apb_read(REG_RESERVE, value);
  reserve_pages = value[13:0];

  // Every slot open and partial
  for (int i = 0; i < CFG.slots; i++) begin
    link_word_q_t words[LINKS];
    build_event(base + i, opts, words);
    for (int k = 0; k < LINKS; k++) if (early[k]) push_job(k, JOB_SEND, words[k]);
    late_words.push_back(words[late_link]);
  end
  wait_links();
  repeat (200) @(posedge clk);
  expect_reg(REG_SLOTS_USED, 32'(CFG.slots), '1, "with every slot partial");
  expect_reg(REG_FREE_PAGES, 32'(reserve_pages), '1, "once the store has run down");
  tb_check(model.emitted == 0, $sformatf("%0d records left before the last link sent", model.emitted
           ));

  // The last link, oldest event first
  foreach (late_words[i]) push_job(late_link, JOB_SEND, late_words[i]);
  drain();

  // Outcome
  cut_records = 0;
  foreach (model.records[i]) begin
    rec_info_t info;
    bit cut;
    info = model.records[i];
    cut  = 1'b0;
    for (int k = 0; k < LINKS; k++) cut |= info.summary[k][ES_DOFL];
    if (cut) cut_records++;
    tb_check(!info.tout, $sformatf("event 0x%08h timed out", info.l1id));
    tb_check(info.present[late_link] && !info.summary[late_link][ES_DOFL], $sformatf(
             "event 0x%08h: last link present %0b summary 0x%02h",
             info.l1id,
             info.present[late_link],
             info.summary[late_link]
             ));
  end
  $display("tb: %0d records, %0d with cut fragments, %0d fragments cut", model.records.size(),
           cut_records, model.page_cuts);
  $display("LRB-FIGURE top_pages_exhausted_cut_fragments %0d", model.page_cuts);
  tb_check(model.records.size() == CFG.slots, $sformatf(
           "%0d records of %0d events", model.records.size(), CFG.slots));
  tb_check(model.page_cuts > 0, "no fragment was cut with the store run down");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_silent_link_pages
// ============================================================================

// One link stays silent while the others send maximum fragments at 1 MHz,
// so every event waits for its timeout and holds its pages. The default
// marks must stop the links before the reserve is reached.
task automatic test_silent_link_pages();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  logic [LINKS-1:0] mask;
  logic [31:0] value;
  int unsigned silent_link;
  int unsigned events_n;
  int unsigned reserve_pages;
  int unsigned page_on;
  longint unsigned period;
  longint unsigned start;
  opts = fixed_opts(48, 2, 1);
  silent_link = LINKS - 1;
  mask = ALL_LINKS;
  mask[silent_link] = 1'b0;
  events_n = 320;
  void'($value$plusargs("events=%d", events_n));
  period = 480;
  base   = 32'h0100_0000;
  reset_block();
  enable_nodes(16, 8);
  u_farm.latency_mean = 200;
  u_farm.latency_dist = LAT_EXP;
  apb_read(REG_RESERVE, value);
  reserve_pages = value[13:0];
  apb_read(REG_PAGE_MARKS, value);
  page_on = value[13:0];
  $display("tb: %0d events every %0d cycles, link %0d silent, reserve %0d pages, XOFF below %0d",
           events_n, period, silent_link, reserve_pages, page_on);

  watch_start(silent_link);
  fork
    poll_free_pages();
  join_none
  start = g_link[0].u_bfm.cycles + 100;
  for (int i = 0; i < events_n; i++) begin
    wait_queue_below(6);
    send_event_at(start + i * period, base + i, opts, mask);
  end
  wait_links();
  watch_poll_on = 1'b0;
  wait fork;
  watch_on = 1'b0;
  drain(600000);

  $display(
      "tb: %0d polls, fewest free pages %0d, XOFF first at %0d with %0d free, BUSY at %0d with %0d free",
      watch_polls, watch_free_min, watch_xoff_first, watch_free_at_xoff, watch_busy_first,
      watch_free_at_busy);
  $display("LRB-FIGURE top_silent_link_pages_min_free_pages %0d", watch_free_min);
  $display("LRB-FIGURE top_silent_link_pages_xoff_pct %.2f",
           100.0 * watch_xoff_cycles / (watch_cycles > 0 ? watch_cycles : 1));
  tb_check(watch_xoff_first > 0, "XOFF never rose on the silent link");
  tb_check(watch_busy_first > 0, "BUSY never rose");
  tb_check(watch_free_min > reserve_pages, $sformatf(
           "free pages fell to %0d, the reserve is %0d", watch_free_min, reserve_pages));

  // Every event leaves once, on its timeout, with only the silent link missing
  tb_check(model.records.size() == events_n, $sformatf(
           "%0d records of %0d events", model.records.size(), events_n));
  foreach (model.records[i]) begin
    rec_info_t info;
    info = model.records[i];
    tb_check(info.tout && info.missing == MAX_LINKS'(1) << silent_link, $sformatf(
             "event 0x%08h: TOUT %0b missing 0x%04h", info.l1id, info.tout, info.missing));
  end
  for (int k = 0; k < LINKS; k++) begin
    tb_check(records_with(k, ES_DOFL) == 0, $sformatf(
             "%0d fragments of link %0d carry DOFL", records_with(k, ES_DOFL), k));
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_decision_flood
// ============================================================================

longint unsigned flood_valid_cycles = 0;
longint unsigned flood_cycles = 0;

always @(posedge clk) begin
  if (u_farm.flood && rst_n === 1'b1) begin
    flood_cycles++;
    if (dec_in_tvalid === 1'b1) flood_valid_cycles++;
  end
end

// The decision input is valid in every cycle with garbage, duplicates and
// stale words around the real answers. Two silent nodes keep the sweep busy
// with overdue events, which must still be reassigned or force-accepted in
// time while records keep leaving.
task automatic test_decision_flood();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  int unsigned events_n;
  longint unsigned period;
  longint unsigned start;
  longint unsigned flood_start;
  opts = default_opts();
  opts.max_data = 12;
  opts.skew = 4;
  events_n = 400;
  void'($value$plusargs("events=%d", events_n));
  period = 600;
  base   = 32'h0600_0000;
  reset_block();

  // Reassign mode, overdue after two units, nodes never declared dead. The
  // slack covers 16 cycles for each of at most eight reassignments in one
  // pass, the allocations of a pass and the wait of a notice or forced
  // accept for its port.
  apb_write(REG_DEC_CTRL, (32'd255 << 16) | (32'd2 << 12) | 32'd2);
  model.flood_slack = 16 * 8 + 256;
  u_farm.mode[0] = NODE_SILENT;
  u_farm.mode[1] = NODE_SILENT;
  u_farm.latency_mean = 3000;
  u_farm.latency_dist = LAT_EXP;
  u_rec_sink.ready_pct = 90;

  // The silent nodes carry the highest weight, so they fill their credits
  enable_nodes(2, 4, 0, 15);
  enable_nodes(6, 4, 2);
  u_farm.flood = 1'b1;
  flood_start = cycle;

  start = g_link[0].u_bfm.cycles + 100;
  for (int i = 0; i < events_n; i++) begin
    wait_queue_below(6);
    send_event_at(start + i * period, base + i, opts, ALL_LINKS);
  end
  wait_links();
  wait_records(events_n, 200000);

  // Entries of the silent nodes leave through the sweep alone
  wait_entries_free(8 * DEC_UNIT);
  u_farm.flood = 1'b0;
  $display(
      "tb: %0d cycles of flood, decision input valid in %0d, %0d filler words, %0d decisions in",
      flood_cycles, flood_valid_cycles, u_farm.flood_words, model.block_count[BC_DEC_IN]);
  $display("tb: %0d reassignments, %0d forced accepts", count_overdue(1'b0), count_overdue(1'b1));
  $display("LRB-FIGURE top_decision_flood_valid_pct %.2f",
           100.0 * flood_valid_cycles / (flood_cycles > 0 ? flood_cycles : 1));
  drain();

  tb_check(model.records.size() == events_n, $sformatf(
           "%0d records of %0d events under the flood", model.records.size(), events_n));
  tb_check(flood_valid_cycles + 64 >= flood_cycles, $sformatf(
           "decision input valid in %0d of %0d cycles", flood_valid_cycles, flood_cycles));
  tb_check(count_overdue(1'b0) > 0, "no reassignment under the flood");
  tb_check(count_overdue(1'b1) > 0, "no forced accept under the flood");
  tb_check(
      model.block_count[BC_DEC_UNKNOWN] > 0 && model.block_count[BC_DEC_STALE] > 0 &&
               model.block_count[BC_DEC_DUPLICATE] > 0,
      $sformatf(
      "flood discards: %0d unknown, %0d stale, %0d duplicate",
      model.block_count[BC_DEC_UNKNOWN],
      model.block_count[BC_DEC_STALE],
      model.block_count[BC_DEC_DUPLICATE]
      ));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_reassign_target
// ============================================================================

// Silent nodes make events overdue while the enables and credit limits of
// every node are rewritten at random. The model judges each record and
// notice against NODE_CFG, except within target_settle cycles of a write
// to that node, because the specification gives no bound from a pick to
// the packet's first beat.
task automatic test_reassign_target();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  int unsigned events_n;
  int unsigned writes;
  longint unsigned period;
  longint unsigned start;
  bit toggling;
  opts = default_opts();
  opts.max_data = 8;
  opts.max_status = 2;
  events_n = 300;
  void'($value$plusargs("events=%d", events_n));
  period = 700;
  base   = 32'h0700_0000;
  reset_block();
  model.target_settle = 64;

  // Reassign mode, overdue after two units, three reassignments. Answers
  // come within 4,000 cycles, well before an entry can be overdue, because
  // the model cannot tell the order of a decision and the sweep meeting on
  // one entry.
  apb_write(REG_DEC_CTRL, (32'd255 << 16) | (32'd3 << 12) | 32'd2);
  for (int n = 0; n < 4; n++) u_farm.mode[n] = NODE_SILENT;
  u_farm.latency_mean = 2000;
  u_farm.latency_dist = LAT_UNIFORM;
  enable_nodes(4, 2, 0, 15);
  enable_nodes(8, 3, 4);

  // The writer and the traffic are joined, not left running. A process
  // started by join_none gets its own copy of the task's automatic variables
  // in Verilator, so the writer there never saw toggling drop.
  toggling = 1'b1;
  writes   = 0;
  start    = g_link[0].u_bfm.cycles + 100;
  fork
    while (toggling) begin
      int unsigned n;
      logic [31:0] node_cfg;
      repeat ($urandom_range(1500, 100)) @(posedge clk);
      n = $urandom_range(11);
      node_cfg = (32'($urandom_range(9) < 7) << 16) | ((n < 4 ? 32'd15 : 32'd1) << 8) |
          32'($urandom_range(4));
      apb_write(REG_NODE_CFG + 16'(4 * n), node_cfg);
      writes++;
    end
    begin
      for (int i = 0; i < events_n; i++) begin
        wait_queue_below(6);
        send_event_at(start + i * period, base + i, opts, ALL_LINKS);
      end
      wait_links();
      toggling = 1'b0;
    end
  join

  // Every node back on, so the last events can leave
  enable_nodes(4, 2, 0, 15);
  enable_nodes(8, 3, 4);
  wait_records(events_n, 200000);
  wait_entries_free(12 * DEC_UNIT);
  drain();
  $display("tb: %0d NODE_CFG writes, %0d reassignments, %0d forced accepts", writes, count_overdue(
           1'b0), count_overdue(1'b1));
  $display("tb: %0d targets judged, %0d within %0d cycles of a NODE_CFG write",
           model.targets_checked, model.targets_unchecked, model.target_settle);
  tb_check(model.records.size() == events_n, $sformatf(
           "%0d records of %0d events", model.records.size(), events_n));
  tb_check(count_overdue(1'b0) > 0, "no reassignment");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_corner_test(string name);
  return name inside {"top_seq_backward", "top_seq_behind_last", "top_idle_gap", "top_vote_skew", "top_pages_exhausted",
                      "top_silent_link_pages", "top_decision_flood", "top_decision_flood_s2",
                      "top_decision_flood_s3", "top_decision_flood_s4", "top_reassign_target"};
endfunction

task automatic run_corner_test(string name);
  case (name)
    "top_seq_backward":      test_seq_backward();
    "top_seq_behind_last":   test_seq_behind_last();
    "top_idle_gap":          test_idle_gap();
    "top_vote_skew":         test_vote_skew();
    "top_pages_exhausted":   test_pages_exhausted();
    "top_silent_link_pages": test_silent_link_pages();
    "top_decision_flood":    test_decision_flood();
    "top_decision_flood_s2": test_decision_flood();
    "top_decision_flood_s3": test_decision_flood();
    "top_decision_flood_s4": test_decision_flood();
    "top_reassign_target":   test_reassign_target();
    default:                 $fatal(1, "tb: no corner test named %s", name);
  endcase
endtask
