// ============================================================================
// lrb_sys_tests.svh
// System tests of the split by L1ID
// ============================================================================

// ============================================================================
// Common traffic
// ============================================================================

// Events back to back from base, with no gaps beyond the skew. With 48 data
// words a fragment takes at most two status words, or it exceeds the 63-word
// limit and is cut with DOFL.
task automatic stream_events(logic [L1ID_W-1:0] base, int unsigned count, traffic_t t);
  for (int unsigned i = 0; i < count; i++) begin
    wait_queue_below(8);
    send_event(base + i, t);
  end
endtask

function automatic void figure(string name, string value);
  $display("LRB-FIGURE %s_%s %s", test_name, name, value);
endfunction

// ============================================================================
// sys_basic, sys_harness_n1
// ============================================================================

task automatic test_basic(int unsigned events);
  bring_up();
  stream_events(32'h0000_1000 + $urandom_range(255), events, default_traffic());
  drain();
  system_checks();
  for (int c = 0; c < CHIPS; c++) check_records_counter(c);
endtask

// Harness alone: one chip at N = 1 needs neither CHIP, RUN nor FOREIGN
task automatic test_harness();
  board.check(CHIPS == 1, "the harness test runs one chip");
  chip_rst_n <= '0;
  repeat (20) @(posedge clk);
  link_rst_n <= 1'b1;
  chip_rst_n <= '1;
  wait_links_open("the reset");
  configure(0);
  stream_events(32'h0000_2000, 300, default_traffic());
  drain();
  system_checks(1'b0);
  check_records_counter(0);
endtask

// ============================================================================
// sys_ecr_wrap
// ============================================================================

task automatic test_ecr_wrap();
  traffic_t t;
  t = default_traffic();
  t.max_data = 12;
  bring_up();

  // The 2^32 wrap, then ECRs
  stream_events(32'hFFFF_FFC0, 128, t);
  stream_events(32'h0100_0000, 64, t);
  stream_events(32'h0200_0000, 32, t);
  drain();

  // After a flush barrier at the same N, an ECR across the serial midpoint
  change_count(count_now, '1);
  stream_events(32'h7F00_0000, 48, t);
  stream_events(32'h8000_0000, 48, t);
  drain();
  system_checks(1'b0);
  for (int c = 0; c < CHIPS; c++) check_records_counter(c);
  board.check(board.records_of(32'h0100_0000
              ) == 1 && board.records[32'h0100_0000][0].chip == owner_of(32'h0100_0000, CHIPS),
              "L1ID 0x01000000 left from chip L1ID mod N");
endtask

// ============================================================================
// sys_change_n
// ============================================================================

task automatic test_change_n();
  traffic_t t;
  t = default_traffic();
  t.max_data = 16;
  board.check(CHIPS == 3, "the change test runs three chips");

  // Two chips at N = 2, the third out of the system and in reset
  set_chip_straps(0, 2, 0);
  set_chip_straps(1, 2, 1);
  attached[2] = 1'b0;
  count_now = 2;
  board.count_value[0] = 2;
  bring_up();

  fork
    stream_events(32'h0004_0000, 600, t);
    begin
      while (board.chip_records[0] + board.chip_records[1] < 150) @(posedge clk);

      // The third chip joins: reset with straps N = 3, held until RUN
      attached[2] = 1'b1;
      repeat (10) @(posedge clk);
      chip_rst_n[2] <= 1'b1;
      repeat (20) @(posedge clk);
      check_held(2, 3);
      configure(2);

      // Chip 1 drains slowly, so its flush ends last
      rec_ready_pct[1] = 5;
      fork
        begin
          repeat (400) @(posedge clk);
          rec_ready_pct[1] = 100;
        end
      join_none
      change_count(3, '1);
    end
  join
  drain();
  system_checks(1'b0);
endtask

// ============================================================================
// sys_reset_one_n3
// ============================================================================

task automatic test_reset_one();
  traffic_t t;
  longint unsigned reset_cycle;
  t = default_traffic();
  t.max_data = 16;
  bring_up();
  fork
    stream_events(32'h0009_0000, 600, t);
    begin
      while (board.chip_records[0] < 60) @(posedge clk);
      reset_cycle = cycle;
      chip_rst_n[1] <= 1'b0;
      repeat (20) @(posedge clk);
      chip_rst_n[1] <= 1'b1;
      repeat (20) @(posedge clk);

      // Its straps give back its share, and it holds every link
      check_held(1, 3);
      check_chip_reg(1, 3, 1);
      repeat (300) @(posedge clk);
      board.check(link_xoff == '1, "links moved while chip 1 was held");
      configure(1);
      run_chip(1);
      wait_links_open("RUN on chip 1");
      board.chip_pin_reset(1);
      board.add_barrier(reset_cycle, cycle, 3, 3, 16'b10);
    end
  join
  drain();
  system_checks(1'b1);
endtask

// ============================================================================
// sys_throughput_n3
// ============================================================================

task automatic test_throughput();
  int unsigned events;
  real next_time;
  longint unsigned traffic_start;
  longint unsigned traffic_end;
  int unsigned busy_rises;
  logic busy_seen;
  traffic_t t;
  events = 600;
  void'($value$plusargs("events=%d", events));
  t.min_data = 8;
  t.max_data = 48;
  t.max_status = 2;
  t.skew = 9_600;
  nodes_per_chip = NODES;
  node_credit = 64;
  foreach (node_latency[c]) node_latency[c] = 20_000;
  bring_up();
  repeat (100) @(posedge clk);
  board.check(!busy, "BUSY low once every chip runs");

  busy_rises = 0;
  busy_seen  = busy;
  fork
    begin : watch_busy
      forever begin
        @(posedge clk);
        if (busy && !busy_seen) busy_rises++;
        busy_seen = busy;
      end
    end
  join_none
  measuring = 1'b1;
  traffic_start = cycle;
  next_time = real'(cycle + 100);
  for (int unsigned e = 0; e < events; e++) begin
    real uniform;
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    next_time += -480.0 * $ln(uniform);
    while (real'(cycle) + 2.0 * t.skew < next_time) @(posedge clk);
    send_event(32'h0010_0000 + e, t, longint'(next_time));
  end
  while (links_busy()) @(posedge clk);
  traffic_end = cycle;
  measuring   = 1'b0;
  disable watch_busy;
  drain();

  figure("events", $sformatf("%0d", events));
  figure("event_rate_mhz", $sformatf("%0.3f", 480.0 * events / real'(traffic_end - traffic_start)));
  figure("busy_rises", $sformatf("%0d", busy_rises));
  for (int c = 0; c < CHIPS; c++) begin
    real pct;
    pct = 100.0 * real'(chip_xoff_cycles[c]) / real'(chip_link_cycles[c]);
    figure($sformatf("xoff_pct_chip%0d", c), $sformatf("%0.4f", pct));
    board.check(pct < 1.0, $sformatf(
                "chip %0d: XOFF on %0.4f%% of link cycles, target under 1%%", c, pct));
  end
  board.check(busy_rises == 0, $sformatf("BUSY rose %0d times under traffic", busy_rises));
  system_checks(1'b1);
endtask

// ============================================================================
// sys_robust_n3
// ============================================================================

typedef enum int {
  SD_MARKER,
  SD_SIZE,
  SD_VERSION,
  SD_SRC_ID,
  SD_L1ID,
  SD_BCID,
  SD_TRUNCATED,
  SD_OVERSIZE,
  SD_NO_END,
  SD_GARBAGE,
  SD_SKIPPED,
  SD_SILENT
} sys_damage_e;

localparam int unsigned SYS_DAMAGE_KINDS = 12;

typedef struct {
  logic [L1ID_W-1:0] l1id;
  int unsigned       link;
  sys_damage_e       kind;
} sys_damage_t;

task automatic test_robust();
  int unsigned events;
  int unsigned fragments;
  int unsigned planned;
  int unsigned cool[LINKS];
  int unsigned total[SYS_DAMAGE_KINDS];
  int unsigned flagged[SYS_DAMAGE_KINDS];
  int unsigned hits;
  int unsigned counted;
  sys_damage_t damage_q[$];
  int unsigned damage_bit_lo;
  longint unsigned start;
  longint unsigned period;
  traffic_t t;
  events = 1000;
  void'($value$plusargs("events=%d", events));
  t = default_traffic();
  t.max_data = 24;
  t.skew = 3;
  period = 80;
  timeout_cycles = 64 * period / 2;
  nodes_per_chip = 16;
  board.strict = 1'b0;
  foreach (cool[k]) cool[k] = 0;
  foreach (total[d]) begin
    total[d]   = 0;
    flagged[d] = 0;
  end
  fragments = 0;
  planned = 0;

  // A corrupted L1ID must stay clear of every L1ID of the run
  damage_bit_lo = events <= 1024 ? 10 : $clog2(events) + 1;
  bring_up();
  start = cycle + 100;

  for (int unsigned i = 0; i < events; i++) begin
    logic [L1ID_W-1:0] l1id;
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bit in_event;
    wait_queue_below(6);
    l1id = 32'h0200_0400 + i;
    bcid = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    in_event = 1'b0;
    for (int j = 0; j < LINKS; j++) begin
      int k;
      lrb_frag frag;
      link_word_t words[$];
      sys_damage_e kind;
      bit hit;
      k = (j + i) % LINKS;
      fragments++;
      frag  = make_frag(k, l1id, bcid, ttype, $urandom_range(t.max_data), $urandom_range(3));
      words = frag.build();
      push_job(k, SJ_AT, no_words, start + i * period + $urandom_range(t.skew));
      if (cool[k] > 0) cool[k]--;
      hit = i >= 8 && i + 8 < events && cool[k] == 0 && !in_event && planned < fragments / 20 &&
          $urandom_range(3) == 0;
      if (!hit) begin
        push_job(k, SJ_SEND, words);
        continue;
      end
      kind = sys_damage_e'($urandom_range(SYS_DAMAGE_KINDS - 1));
      in_event = 1'b1;
      planned++;
      cool[k] = 4;
      damage_q.push_back('{l1id: l1id, link: k, kind: kind});
      board.mark_damaged(l1id, k);
      case (kind)
        SD_MARKER: push_job(k, SJ_BAD_HEADER, words, 0);
        SD_SIZE: push_job(k, SJ_BAD_HEADER, words, 1);
        SD_VERSION: push_job(k, SJ_BAD_HEADER, words, 2);
        SD_SRC_ID: push_job(k, SJ_BAD_HEADER, words, 3);
        SD_L1ID: begin
          logic [WORD_W-1:0] mask;
          mask = WORD_W'(1) << $urandom_range(31, damage_bit_lo);
          board.ignore(l1id ^ mask);
          push_job(k, SJ_BAD_HEADER, words, 4, mask);
        end
        SD_BCID: push_job(k, SJ_BAD_HEADER, words, 5);
        SD_TRUNCATED: push_job(k, SJ_TRUNCATED, words, $urandom_range(frag.stored_words() - 1, 5));
        SD_OVERSIZE: push_job(k, SJ_OVERSIZE, words, $urandom_range(8, 1));
        SD_NO_END: push_job(k, SJ_NO_END, words);
        SD_GARBAGE: begin
          push_job(k, SJ_GARBAGE, no_words, $urandom_range(6, 1));
          push_job(k, SJ_SEND, words);
        end
        SD_SKIPPED: ;
        SD_SILENT: begin
          push_job(k, SJ_SILENT, no_words, 1_000_000_000);
          push_job(k, SJ_SEND, words);
          push_job(k, SJ_SILENT, no_words, 0);
        end
        default: push_job(k, SJ_SEND, words);
      endcase
    end
  end
  drain(600_000);

  // Verdict of each damaged fragment at the chip that owns its event
  hits = 0;
  counted = 0;
  foreach (damage_q[i]) begin
    sys_damage_t d;
    sys_record_t entry;
    bit ok;
    string why;
    int unsigned flag;
    d = damage_q[i];
    total[d.kind]++;
    counted++;
    ok  = 1'b0;
    why = "no record";
    if (board.records_of(d.l1id) == 1) begin
      entry = board.records[d.l1id][0];
      case (d.kind)
        SD_SKIPPED, SD_SILENT: begin
          ok  = entry.header.tout && entry.header.missing[d.link];
          why = $sformatf("TOUT %0b missing 0x%04h", entry.header.tout, entry.header.missing);
        end
        default: begin
          case (d.kind)
            SD_L1ID: flag = SYS_ES_EVMM;
            SD_BCID: flag = SYS_ES_BCMM;
            SD_OVERSIZE: flag = SYS_ES_DOFL;
            default: flag = SYS_ES_IDTE;
          endcase
          ok = entry.header.present[d.link] && entry.summary[8*d.link+flag];
          why = $sformatf(
              "chip %0d present %0b summary 0x%02h",
              entry.chip,
              entry.header.present[d.link],
              entry.summary[8*d.link+:8]
          );
        end
      endcase
    end
    if (ok) begin
      flagged[d.kind]++;
      hits++;
    end else begin
      $display("sys: miss: event 0x%08h link %0d kind %0d (%s)", d.l1id, d.link, d.kind, why);
    end
  end
  for (int d = 0; d < SYS_DAMAGE_KINDS; d++) begin
    $display("sys: damage kind %0d: %0d of %0d flagged", d, flagged[d], total[d]);
  end
  figure("damaged_pct", $sformatf("%0.2f", 100.0 * counted / fragments));
  figure("flagged_pct", $sformatf("%0.2f", counted > 0 ? 100.0 * hits / counted : 0.0));
  board.check(100 * counted >= 4 * fragments, $sformatf(
              "%0d of %0d fragments damaged, target 5%%", counted, fragments));
  board.check(100 * hits >= 99 * counted, $sformatf(
              "%0d of %0d damaged fragments flagged, target 99%%", hits, counted));
  system_checks(1'b0);
endtask

// ============================================================================
// sys_damage_first_n16
// ============================================================================

task automatic test_damage_first();
  traffic_t t;
  logic [L1ID_W-1:0] base;
  t = default_traffic();
  t.max_data = 8;
  timeout_cycles = 8000;
  bring_up();
  stream_events(32'h0000_C350, 48, t);
  drain();

  // After each flush barrier, one link's first fragment carries an L1ID
  // inside the chips' reach but outside the slot count
  base = 32'h0000_C400;
  for (int round = 0; round < 2; round++) begin
    int unsigned link;
    logic [L1ID_W-1:0] wrong;
    change_count(count_now, '1);
    link  = round == 0 ? 1 : 3;
    wrong = round == 0 ? base + CFG.slots * 8 : base - CFG.slots * 8;
    board.mark_damaged(base, link);
    board.ignore(wrong);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = make_frag(k, base, 12'h123, 8'h45, 4, 1);
      if (k == link) push_job(k, SJ_BAD_HEADER, frag.build(), 4, base ^ wrong);
      else push_job(k, SJ_SEND, frag.build());
    end
    stream_events(base + 1, 150, t);
    drain();
    if (board.records_of(base) > 0) begin
      $display("sys: damaged first event 0x%08h: present 0x%04h summary 0x%08h", base,
               board.records[base][0].header.present, board.records[base][0].summary[31:0]);
    end
    base += 32'h0000_1000;
  end
  system_checks(1'b0);
endtask

// ============================================================================
// sys_latency_n3
// ============================================================================

task automatic test_latency();
  traffic_t t;
  int unsigned worst;
  longint unsigned sum;
  int unsigned count;
  t = default_traffic();
  t.skew = 0;
  t.max_status = 2;
  bring_up();
  worst = 0;
  sum   = 0;
  count = 0;
  for (int i = 0; i < 8 * CHIPS; i++) begin
    logic [L1ID_W-1:0] l1id;
    l1id = 32'h0030_0000 + i;
    t.min_data = (i % 2 == 0) ? 0 : 40;
    t.max_data = (i % 2 == 0) ? 0 : 48;
    send_event(l1id, t);
    while (board.records_of(l1id) == 0 && links_busy()) @(posedge clk);
    repeat (1500) @(posedge clk);
    if (board.records_of(l1id) == 1) begin
      int unsigned latency;
      latency = int'(board.records[l1id][0].first_valid - board.last_finish[l1id]);
      sum += latency;
      count++;
      if (latency > worst) worst = latency;
      board.check(
          latency <= 48, $sformatf(
          "L1ID 0x%08h: first beat %0d cycles after the last end word, target 48", l1id, latency));
    end
  end
  figure("latency_max", $sformatf("%0d", worst));
  figure("latency_mean", $sformatf("%0.1f", count > 0 ? real'(sum) / count : 0.0));
  board.check(count == 8 * CHIPS, $sformatf("%0d of %0d latencies measured", count, 8 * CHIPS));
  drain();
  system_checks(1'b1);
endtask

// ============================================================================
// Corner cases at N = 2
// ============================================================================

// A fragment for an event that has just timed out is dropped
task automatic test_corner_timed_out();
  traffic_t t;
  logic [L1ID_W-1:0] late;
  lrb_frag frag;
  t = default_traffic();
  t.max_data = 8;
  timeout_cycles = 3000;
  bring_up();
  late = 32'h0005_0004;
  for (int i = 0; i < 10; i++) begin
    if (32'h0005_0000 + i == late) send_event(late, t, 0, 4'b1011);
    else send_event(32'h0005_0000 + i, t);
  end
  board.mark_damaged(late, 2);
  while (board.records_of(late) == 0 && cycle < 200_000) @(posedge clk);
  frag = make_frag(2, late, 12'h0, 8'h0, 4, 1);
  push_job(2, SJ_SEND, frag.build());
  stream_events(32'h0005_000A, 40, t);
  drain();
  board.check(
      board.records_of(late
      ) == 1 && board.records[late][0].header.tout && board.records[late][0].header.missing[2],
      "timed-out event left once with link 2 missing");
  system_checks(1'b0);
endtask

// The store runs down to its reserve with events of both chips partial, and
// the last link then completes them oldest first. The last link may lag G by
// less than the slot count only, or its first fragment is outside the
// sequence window and goes to a vote that it cannot win. At N = 2 this opens
// 32 of the 64 slots of each chip, so RESERVE_PAGES is raised to run the
// store down.
task automatic test_corner_pages();
  lrb_frag late_frags[$];
  int unsigned cut;
  int unsigned events_n;
  int unsigned reserve_pages;
  logic [L1ID_W-1:0] base;
  base = 32'h0300_0100;
  events_n = CFG.slots - 1;
  reserve_pages = CFG.pages * 3 / 4;
  timeout_cycles = 130_000;
  board.strict = 1'b0;
  bring_up();

  // Which fragments the reserve cuts depends on timing
`ifdef LRB_SYS_MODEL
  for (int c = 0; c < CHIPS; c++) begin
    lrb_tb_pkg::lrb_model model;
    model = chip_model(c);
    if (model != null) model.page_cut_allowed = 1'b1;
  end
`endif

  // Water marks out of reach
  for (int c = 0; c < CHIPS; c++) begin
    write_reg(c, 16'h0034, 32'h01FE_01FF);
    write_reg(c, 16'h0038, 32'h0000_0000);
    write_reg(c, 16'h0040, (32'd8 << 16) | 32'(reserve_pages));
  end

  // Every link but the last
  for (int i = 0; i < events_n; i++) begin
    logic [BCID_W-1:0] bcid;
    bcid = BCID_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = make_frag(k, base + i, bcid, 8'h11, 48, 2);
      if (k == LINKS - 1) late_frags.push_back(frag);
      else push_job(k, SJ_SEND, frag.build());
    end
  end
  while (links_busy()) @(posedge clk);
  repeat (300) @(posedge clk);
  board.check(board.chip_records[0] + board.chip_records[1] == 0,
              "records left before the last link sent");
  for (int c = 0; c < CHIPS; c++) begin
    logic [31:0] value;
    int unsigned owned;
    owned = 0;
    for (int i = 0; i < events_n; i++) if (owner_of(base + i, CHIPS) == c) owned++;
    read_reg(c, 16'h0050, value);
    board.check(value == owned, $sformatf(
                "chip %0d: SLOTS_USED reads %0d with %0d partial events", c, value, owned));
    read_reg(c, 16'h0054, value);
    board.check(value == reserve_pages, $sformatf(
                "chip %0d: FREE_PAGES reads %0d once the store has run down, reserve %0d",
                c,
                value,
                reserve_pages
                ));
  end

  // The last link, oldest event first
  foreach (late_frags[i]) push_job(LINKS - 1, SJ_SEND, late_frags[i].build());
  drain(300_000);
  cut = 0;
  foreach (board.records[l1id]) begin
    sys_record_t entry;
    if (board.records[l1id].size() == 0) continue;
    entry = board.records[l1id][0];
    for (int k = 0; k < LINKS; k++) if (entry.summary[8*k+SYS_ES_DOFL]) cut++;
    board.check(
        !entry.header.tout && entry.header.present[LINKS-1] &&
                !entry.summary[8*(LINKS-1)+SYS_ES_DOFL],
        $sformatf(
        "L1ID 0x%08h: TOUT %0b, last link present %0b summary 0x%02h",
        l1id,
        entry.header.tout,
        entry.header.present[LINKS-1],
        entry.summary[8*(LINKS-1)+:8]
        ));
  end
  figure("cut_fragments", $sformatf("%0d", cut));
  board.check(cut > 0, "no fragment was cut with the store at its reserve");
  system_checks(1'b1);
endtask

// An empty fragment right behind a 63-word one, and the reverse
task automatic test_corner_empty_max();
  traffic_t empty;
  traffic_t full;
  empty = default_traffic();
  empty.min_data = 0;
  empty.max_data = 0;
  empty.max_status = 0;
  empty.skew = 0;
  full = empty;
  full.min_data = 48;
  full.max_data = 48;
  bring_up();
  for (int i = 0; i < 40; i++) begin
    wait_queue_below(8);
    send_event(32'h0006_0000 + i, (i % 2 == 0) ? full : empty);
  end
  drain();
  system_checks(1'b1);
endtask

// LINK_EN drops a link in the middle of one of its fragments
task automatic test_corner_mask();
  traffic_t t;
  logic [L1ID_W-1:0] cut_l1id;
  t = default_traffic();
  t.min_data = 40;
  t.max_data = 48;
  t.max_status = 2;
  t.skew = 0;
  timeout_cycles = 4000;
  bring_up();
  stream_events(32'h0007_0000, 20, t);
  while (links_busy()) @(posedge clk);
  cut_l1id = 32'h0007_0014;
  send_event(cut_l1id, t);
  while (!(board.in_frag[2] && board.open_frag[2].words.size() > 20)) @(posedge clk);
  fork
    for (int c = 0; c < CHIPS; c++) write_reg(c, SYS_REG_LINK_EN, 32'b1011);
  join
  board.mark_damaged(cut_l1id, 2);
  while (links_busy()) @(posedge clk);
  repeat (100) @(posedge clk);
  board.link_mask = 16'b1011;
  stream_events(cut_l1id + 1, 30, t);
  drain();
  system_checks(1'b0);
endtask

// L1ID wraparound with N a power of two
task automatic test_corner_wrap();
  traffic_t t;
  t = default_traffic();
  t.max_data = 12;
  bring_up();
  stream_events(32'hFFFF_FFD0, 96, t);
  drain();
  system_checks(1'b1);
  board.check(board.records_of(32'h0000_0000
              ) == 1 && board.records[0][0].chip == 0 && board.records_of(32'hFFFF_FFFF
              ) == 1 && board.records[32'hFFFF_FFFF][0].chip == 1,
              "L1IDs 0xFFFFFFFF and 0 left from chips 1 and 0");
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(string name);
  case (name)
    "sys_harness_n1":         test_harness();
    "sys_model_n1":           test_harness();
    "sys_basic_n2":           test_basic(300);
    "sys_basic_n3":           test_basic(300);
    "sys_basic_n16":          test_basic(320);
    "sys_ecr_wrap_n3":        test_ecr_wrap();
    "sys_ecr_wrap_n16":       test_ecr_wrap();
    "sys_change_n":           test_change_n();
    "sys_reset_one_n3":       test_reset_one();
    "sys_throughput_n3":      test_throughput();
    "sys_throughput_n3_long": test_throughput();
    "sys_robust_n3":          test_robust();
    "sys_robust_n3_long":     test_robust();
    "sys_damage_first_n16":   test_damage_first();
    "sys_latency_n3":         test_latency();
    "sys_timed_out_n2":       test_corner_timed_out();
    "sys_pages_n2":           test_corner_pages();
    "sys_empty_max_n2":       test_corner_empty_max();
    "sys_link_masked_n2":     test_corner_mask();
    "sys_l1id_wrap_n2":       test_corner_wrap();
    default:                  board.fail($sformatf("no test %s", name));
  endcase
endtask
