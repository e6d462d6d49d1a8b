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
// Hold time-out after G passed L
// ============================================================================

localparam int unsigned HOLD_TIMEOUT = 3000;
localparam int unsigned HOLD_SPACING = 200;

// Bound on the commit of a fragment after its end word, and on the first
// beat after a slot closes, both inside the latency target
localparam int unsigned HOLD_LATENCY = 48;

// Base L1ID with remainder 0 at N = 2 and N = 3
localparam logic [L1ID_W-1:0] HOLD_BASE = 32'h0004_2000;

function automatic logic [LINKS-1:0] links_but(int unsigned k);
  return ~(LINKS'(1) << k);
endfunction

// One event on the links of mask, the n-th of them from cycle at + n x
// stagger. The damaged link, if any, carries the L1ID wrong instead. With
// data_words given, every fragment has that many data words and one status
// word, so the links end together.
function automatic void send_links(
    logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask, longint unsigned at, int unsigned stagger = 0,
    int damaged_link = -1, logic [L1ID_W-1:0] wrong = '0, int data_words = -1);
  logic [BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  int unsigned order;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  order = 0;
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    if (!mask[k]) continue;
    if (data_words >= 0) frag = make_frag(k, l1id, bcid, ttype, data_words, 1);
    else frag = make_frag(k, l1id, bcid, ttype, $urandom_range(12, 2), $urandom_range(2));
    push_job(k, SJ_AT, no_words, at + order * stagger);
    if (k == damaged_link) push_job(k, SJ_BAD_HEADER, frag.build(), 4, l1id ^ wrong);
    else push_job(k, SJ_SEND, frag.build());
    order++;
  end
endfunction

task automatic wait_cycle(longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

task automatic wait_record(logic [L1ID_W-1:0] l1id, longint unsigned limit);
  while (board.records_of(l1id) == 0 && cycle < limit) @(posedge clk);
endtask

// Latest first beat of a record whose fragment ended at finish, was held
// for holds x TIMEOUT + 2 cycles and then opened a slot that timed out
function automatic longint unsigned hold_upper(longint unsigned finish, int unsigned holds);
  return finish + HOLD_LATENCY + holds * HOLD_TIMEOUT + 2 + HOLD_TIMEOUT + 2 * CFG.slots + 5 +
      HOLD_LATENCY;
endfunction

function automatic longint unsigned hold_lower(longint unsigned finish, int unsigned holds);
  return finish + holds * HOLD_TIMEOUT + 2 + HOLD_TIMEOUT;
endfunction

// One record from the owner with the TOUT, present links and EVMM links
// given, and no other error bit outside the loose links
function automatic void expect_record(logic [L1ID_W-1:0] l1id, bit tout, logic [LINKS-1:0] present,
                                      logic [LINKS-1:0] evmm, string what,
                                      logic [LINKS-1:0] loose = '0);
  sys_record_t entry;
  logic [LINKS-1:0] evmm_seen;
  logic [15:0] missing;
  bit other_bits;
  if (board.records_of(l1id) != 1) begin
    board.fail($sformatf("%s: L1ID 0x%08h left %0d records", what, l1id, board.records_of(l1id)));
    return;
  end
  entry = board.records[l1id][0];
  evmm_seen = '0;
  other_bits = 1'b0;
  for (int k = 0; k < LINKS; k++) begin
    logic [7:0] summary;
    summary = entry.summary[8*k+:8];
    evmm_seen[k] = summary[SYS_ES_EVMM];
    if (!loose[k] && (summary & ~(8'd1 << SYS_ES_EVMM)) != 0) other_bits = 1'b1;
  end
  missing = tout ? board.link_mask & ~16'(present) : '0;
  $display(
      "sys: %s: L1ID 0x%08h from chip %0d, TOUT %0b, present 0x%0h, EVMM 0x%0h, first beat %0d",
      what, l1id, entry.chip, entry.header.tout, entry.header.present, evmm_seen,
      entry.first_valid);
  board.check(entry.chip == owner_of(l1id, CHIPS), $sformatf(
              "%s: L1ID 0x%08h from chip %0d", what, l1id, entry.chip));
  board.check(
      entry.header.tout == tout && entry.header.present == 16'(present) &&
          entry.header.missing == missing && evmm_seen == evmm && !other_bits,
      $sformatf(
      "%s: L1ID 0x%08h TOUT %0b present 0x%0h missing 0x%0h EVMM 0x%0h summary 0x%08h, expected TOUT %0b present 0x%0h EVMM 0x%0h",
      what,
      l1id,
      entry.header.tout,
      entry.header.present,
      entry.header.missing,
      evmm_seen,
      entry.summary[31:0],
      tout,
      present,
      evmm
      ));
endfunction

function automatic void expect_hold_time(logic [L1ID_W-1:0] l1id, longint unsigned finish,
                                         int unsigned holds, string what);
  longint unsigned first;
  if (board.records_of(l1id) == 0) return;
  first = board.records[l1id][0].first_valid;
  figure($sformatf("%s_cycles", what), $sformatf("%0d", first - finish));
  board.check(first >= hold_lower(finish, holds) && first <= hold_upper(finish, holds), $sformatf(
              "%s: first beat of L1ID 0x%08h %0d cycles after the held end word, bounds %0d to %0d",
              what,
              l1id,
              first - finish,
              hold_lower(
                  finish, holds
              ) - finish,
              hold_upper(
                  finish, holds
              ) - finish
              ));
endfunction

// FOREIGN of the holding links on every chip that does not own l1id
task automatic hold_foreign_read(logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] holders,
                                 output logic [31:0] counts[CHIPS][LINKS]);
  for (int c = 0; c < CHIPS; c++) begin
    for (int k = 0; k < LINKS; k++) begin
      counts[c][k] = '0;
      if (c == owner_of(l1id, CHIPS) || !holders[k]) continue;
      read_reg(c, SYS_REG_LINK_CNT + 16'(64 * k + 4 * SYS_LC_FOREIGN), counts[c][k]);
    end
  end
endtask

// One TIMEOUT after a hold that must last 2 x TIMEOUT, the chips that do
// not own l1id still hold it, so their FOREIGN counts have not moved
task automatic hold_foreign_same(logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] holders,
                                 logic [31:0] counts_before[CHIPS][LINKS], string what);
  logic [31:0] counts_now[CHIPS][LINKS];
  hold_foreign_read(l1id, holders, counts_now);
  for (int c = 0; c < CHIPS; c++) begin
    for (int k = 0; k < LINKS; k++) begin
      if (c == owner_of(l1id, CHIPS) || !holders[k]) continue;
      board.check(counts_now[c][k] == counts_before[c][k], $sformatf(
                  "%s: chip %0d link %0d FOREIGN rose from %0d to %0d before 2 x TIMEOUT",
                  what,
                  c,
                  k,
                  counts_before[c][k],
                  counts_now[c][k]
                  ));
    end
  end
endtask

// Event 0 on every link, and once it has left events 1 to 4. Returns the
// cycle at which event 4 was sent.
task automatic hold_prologue(logic [L1ID_W-1:0] base, output longint unsigned last);
  timeout_cycles = HOLD_TIMEOUT;
  board.strict   = 1'b0;
  bring_up();
  send_links(base, '1, cycle + 10);
  wait_record(base, cycle + 20_000);
  board.check(board.records_of(base) == 1, "event 0 never left");
  last = cycle;
  for (int i = 1; i <= 4; i++) begin
    last += HOLD_SPACING;
    send_links(base + 32'(i), '1, last);
  end
endtask

// Complete events after the silence leave complete from their owners only
// if every chip judged the links' fragments alike
task automatic hold_epilogue(logic [L1ID_W-1:0] first);
  longint unsigned at;
  at = cycle + 10;
  for (int i = 0; i < 3 * CHIPS; i++) begin
    send_links(first + 32'(i), '1, at);
    at += HOLD_SPACING;
  end
  drain();
  for (int i = 0; i < 3 * CHIPS; i++)
    expect_record(first + 32'(i), 1'b0, '1, '0, "after the holds");
endtask

task automatic expect_link_counter(int unsigned c, int unsigned k, int unsigned index,
                                   int unsigned expected, string name);
  logic [31:0] value;
  read_reg(c, SYS_REG_LINK_CNT + 16'(64 * k + 4 * index), value);
  $display("sys: chip %0d link %0d %s reads %0d", c, k, name, value);
  board.check(value == 32'(expected), $sformatf(
              "chip %0d link %0d: %s reads %0d, expected %0d", c, k, name, value, expected));
endtask

// WINDOW counts in the sequence rules, so it reads alike on every chip
task automatic expect_window(int unsigned k, int unsigned expected, string what);
  for (int c = 0; c < CHIPS; c++) expect_link_counter(c, k, SYS_LC_WINDOW, expected, what);
endtask

// The hold time-out of a fragment that ended at finish and was held for
// holds x TIMEOUT: WINDOW of link k unchanged before it can act, and one
// higher once it must have acted
task automatic expect_hold_drop(int unsigned k, longint unsigned finish, int unsigned holds,
                                int unsigned window_before, string what);
  wait_cycle(finish + holds * HOLD_TIMEOUT - HOLD_SPACING / 2);
  expect_window(k, window_before, $sformatf("WINDOW before the hold time-out of %s", what));
  wait_cycle(finish + HOLD_LATENCY + holds * HOLD_TIMEOUT + 2 + HOLD_SPACING);
  expect_window(k, window_before + 1, $sformatf("WINDOW after the hold time-out of %s", what));
endtask

// Event 5 without link 0, then event 6 on link 0 alone, which is held
// while G is newer than its L. No other link and no slot holds 6, so every
// chip drops it into WINDOW at 2 x TIMEOUT and event 6 leaves no record.
task automatic test_hold_g_newer();
  longint unsigned at;
  longint unsigned finish;
  logic [31:0] foreign_before[CHIPS][LINKS];
  hold_prologue(HOLD_BASE, at);
  board.expect_drop(HOLD_BASE + 6, 0);
  send_links(HOLD_BASE + 5, links_but(0), at + HOLD_SPACING);
  send_links(HOLD_BASE + 6, LINKS'(1), at + 2 * HOLD_SPACING);
  while (links_busy()) @(posedge clk);
  finish = board.dropped[HOLD_BASE+6];
  repeat (HOLD_LATENCY) @(posedge clk);
  hold_foreign_read(HOLD_BASE + 6, LINKS'(1), foreign_before);
  wait_cycle(finish + HOLD_LATENCY + HOLD_TIMEOUT + HOLD_SPACING);
  hold_foreign_same(HOLD_BASE + 6, LINKS'(1), foreign_before, "event 6");
  expect_window(0, 0, "WINDOW one TIMEOUT after the hold of event 6");
  expect_hold_drop(0, finish, 2, 0, "event 6");
  wait_cycle(hold_upper(finish, 2) + HOLD_SPACING);
  expect_record(HOLD_BASE + 5, 1'b1, links_but(0), '0, "event 5");
  board.check(board.records_of(HOLD_BASE + 6) == 0, "event 6 left a record");
  hold_epilogue(HOLD_BASE + 7);
  system_checks(1'b1);
endtask

// Event 6 on links 0, 2 and 3, 30 cycles apart, then link 1's 5, which
// moves G under their holds, and its 7, held with G at its L. No other
// link and no slot holds 7, so every chip drops it into WINDOW at TIMEOUT.
// Link 0's hold time-out sends 6 at 2 x TIMEOUT while links 2 and 3 still
// hold it, so 6 opens its slot and all three are placed without EVMM.
task automatic test_hold_g_moved();
  longint unsigned at;
  longint unsigned finish_6;
  longint unsigned finish_7;
  logic [31:0] foreign_before[CHIPS][LINKS];
  hold_prologue(HOLD_BASE, at);
  board.expect_drop(HOLD_BASE + 7, 1);
  send_links(HOLD_BASE + 6, links_but(1), at + HOLD_SPACING, 30);
  send_links(HOLD_BASE + 5, LINKS'(2), at + HOLD_SPACING + 300);
  send_links(HOLD_BASE + 7, LINKS'(2), at + 2 * HOLD_SPACING + 300);
  while (links_busy()) @(posedge clk);
  finish_6 = board.frags[HOLD_BASE+6][0].finish;
  finish_7 = board.dropped[HOLD_BASE+7];
  repeat (HOLD_LATENCY) @(posedge clk);
  hold_foreign_read(HOLD_BASE + 6, links_but(1), foreign_before);
  expect_hold_drop(1, finish_7, 1, 0, "event 7");
  hold_foreign_same(HOLD_BASE + 6, links_but(1), foreign_before, "event 6");
  wait_cycle(hold_upper(finish_6, 2) + HOLD_SPACING);
  expect_record(HOLD_BASE + 5, 1'b1, LINKS'(2), '0, "event 5");
  board.check(board.records_of(HOLD_BASE + 7) == 0, "event 7 left a record");
  expect_record(HOLD_BASE + 6, 1'b1, links_but(1), '0, "event 6");
  expect_hold_time(HOLD_BASE + 6, finish_6, 2, "event6");
  hold_epilogue(HOLD_BASE + 8);
  system_checks(1'b1);
endtask

// ============================================================================
// Mark of L after a three-quarter release on the owner only
// ============================================================================

// Link 0 loses event lost and sends lost + 1 with the other links, which
// it holds while G is newer than its L. Every link then pauses. The owner
// of lost + 1 places it by the three-quarter release. Every other chip
// places it as foreign by the hold time-out at 2 x TIMEOUT, because lost + 1
// is not newer than G, and no chip marks L.
task automatic hold_lost_pause(logic [L1ID_W-1:0] lost, longint unsigned at);
  longint unsigned finish;
  longint unsigned opened;
  logic [31:0] foreign_before[CHIPS];
  send_links(lost, links_but(0), at);
  send_links(lost + 1, '1, at + HOLD_SPACING);
  while (links_busy()) @(posedge clk);
  finish = board.frags[lost+1][0].finish;
  opened = board.frags[lost+1][1].finish;
  for (int k = 2; k < LINKS; k++)
    if (board.frags[lost+1][k].finish < opened) opened = board.frags[lost+1][k].finish;
  repeat (HOLD_LATENCY) @(posedge clk);
  for (int c = 0; c < CHIPS; c++)
    read_reg(c, SYS_REG_LINK_CNT + 16'(4 * SYS_LC_FOREIGN), foreign_before[c]);

  // Still held on the other chips after one TIMEOUT
  wait_cycle(finish + HOLD_LATENCY + HOLD_TIMEOUT + HOLD_SPACING);
  for (int c = 0; c < CHIPS; c++) begin
    if (c != owner_of(lost + 1, CHIPS)) begin
      expect_link_counter(c, 0, SYS_LC_FOREIGN, foreign_before[c], "FOREIGN after one TIMEOUT");
    end
  end
  wait_cycle(finish + HOLD_LATENCY + 2 * HOLD_TIMEOUT + 2 + HOLD_SPACING);
  expect_record(lost, 1'b1, links_but(0), '0, "lost event");
  expect_record(lost + 1, 1'b0, '1, '0, "event after the lost one");
  if (board.records_of(lost + 1) == 1) begin
    board.check(board.records[lost+1][0].first_valid >= opened + 3 * HOLD_TIMEOUT / 4, $sformatf(
                "L1ID 0x%08h left %0d cycles after its slot opened, before three quarters of TIMEOUT",
                lost + 1,
                board.records[lost+1][0].first_valid - opened
                ));
  end

  // The other chips placed link 0's fragment as foreign during the pause
  for (int c = 0; c < CHIPS; c++) begin
    if (c != owner_of(lost + 1, CHIPS)) begin
      expect_link_counter(c, 0, SYS_LC_FOREIGN, foreign_before[c] + 1, "FOREIGN after the pause");
    end
  end
endtask

// After each pause, link 0 sends a fragment behind its L: a late copy of
// the lost event followed by L + 1, and then a copy of L + 1 damaged to
// name an L1ID before the run, followed by L + 2. L is unmarked on every
// chip, so every chip holds them as damage: the first is dropped in WINDOW
// and the second placed at L + 1 with EVMM, at every N as on a single chip.
task automatic test_hold_mark();
  longint unsigned at;
  logic [L1ID_W-1:0] wrong;
  hold_prologue(HOLD_BASE, at);
  wrong = HOLD_BASE - 1;

  // Late copy of event 5
  hold_lost_pause(HOLD_BASE + 5, at + HOLD_SPACING);
  board.expect_drop(HOLD_BASE + 5, 0);
  at = cycle + 10;
  send_links(HOLD_BASE + 5, LINKS'(1), at);
  send_links(HOLD_BASE + 7, '1, at + HOLD_SPACING);
  send_links(HOLD_BASE + 8, '1, at + 2 * HOLD_SPACING);
  while (links_busy()) @(posedge clk);
  wait_record(HOLD_BASE + 8, cycle + 2 * HOLD_TIMEOUT);
  expect_record(HOLD_BASE + 7, 1'b0, '1, '0, "after the late copy");
  expect_record(HOLD_BASE + 8, 1'b0, '1, '0, "after the late copy");

  // Copy of event 13 damaged to name an L1ID that no event carries
  at = cycle + 10;
  send_links(HOLD_BASE + 9, '1, at);
  send_links(HOLD_BASE + 10, '1, at + HOLD_SPACING);
  hold_lost_pause(HOLD_BASE + 11, at + 2 * HOLD_SPACING);
  board.expect_placed(wrong, 0, HOLD_BASE + 13);
  at = cycle + 10;
  send_links(HOLD_BASE + 13, '1, at, 0, 0, wrong);
  send_links(HOLD_BASE + 14, '1, at + HOLD_SPACING);
  send_links(HOLD_BASE + 15, '1, at + 2 * HOLD_SPACING);
  while (links_busy()) @(posedge clk);
  wait_cycle(cycle + 2 * HOLD_TIMEOUT);
  expect_record(HOLD_BASE + 13, 1'b0, '1, LINKS'(1), "damaged copy");
  board.check(board.records_of(wrong) == 0, "a record of the damaged L1ID");
  expect_record(HOLD_BASE + 14, 1'b0, '1, '0, "after the damaged copy");
  expect_record(HOLD_BASE + 15, 1'b0, '1, '0, "after the damaged copy");
  hold_epilogue(HOLD_BASE + 16);

  // Link 0 alike on every chip
  for (int c = 0; c < CHIPS; c++) begin
    expect_link_counter(c, 0, SYS_LC_WINDOW, 1, "WINDOW");
    expect_link_counter(c, 0, SYS_LC_LATE, 0, "LATE");
    expect_link_counter(c, 0, SYS_LC_EVMM, owner_of(HOLD_BASE + 13, CHIPS) == c, "EVMM");
    expect_link_counter(c, 0, SYS_LC_DUP, 0, "DUP");
  end
  system_checks(1'b1);
endtask

// Link 0 sends event 5 damaged to name 6 and then pauses while the other
// links send 5 and 6. The owner of 6 places the copy there by the
// three-quarter release. Link 0's real 6 follows after that release but
// before any hold time-out, so every other chip still holds the copy and
// places it at L + 1 with EVMM, where the owner of 5 takes it into event 5.
// A single chip drops the real 6 as a duplicate of L and leaves event 5
// without link 0.
//
// Then the same copy with link 0 silent past 2 x TIMEOUT. Every other chip
// now places it at its own L1ID as foreign by the hold time-out, because G
// has reached that L1ID, so the copy is in one record, event 5 leaves
// without link 0 and no chip marks L. Link 0's real fragment is then a
// duplicate of L on every chip, and a late copy of the event before it is
// held behind L and dropped in WINDOW on every chip.
task automatic test_hold_two_records();
  longint unsigned at;
  longint unsigned opened;
  longint unsigned finish;
  int unsigned released_by;
  logic [L1ID_W-1:0] base;
  hold_prologue(HOLD_BASE, at);
  released_by = owner_of(HOLD_BASE + 6, CHIPS);
  board.mark_damaged(HOLD_BASE + 6, 0);
  at += HOLD_SPACING;
  send_links(HOLD_BASE + 5, '1, at, 0, 0, HOLD_BASE + 6);
  send_links(HOLD_BASE + 6, links_but(0), at + HOLD_SPACING);
  opened = at + HOLD_SPACING;
  send_links(HOLD_BASE + 6, LINKS'(1), opened + 3 * HOLD_TIMEOUT / 4 + 3 * HOLD_SPACING / 2);
  send_links(HOLD_BASE + 7, '1, opened + 3 * HOLD_TIMEOUT / 4 + 5 * HOLD_SPACING / 2);
  send_links(HOLD_BASE + 8, '1, opened + 3 * HOLD_TIMEOUT / 4 + 7 * HOLD_SPACING / 2);
  while (links_busy()) @(posedge clk);
  wait_cycle(cycle + 2 * HOLD_TIMEOUT);
  expect_record(HOLD_BASE + 6, 1'b0, '1, '0, "copy of 5 named 6", LINKS'(1));
  if (CHIPS == 1) expect_record(HOLD_BASE + 5, 1'b1, links_but(0), '0, "event 5");
  else expect_record(HOLD_BASE + 5, 1'b0, '1, LINKS'(1), "event 5");
  expect_record(HOLD_BASE + 7, 1'b0, '1, '0, "after the copy");
  expect_record(HOLD_BASE + 8, 1'b0, '1, '0, "after the copy");
  hold_epilogue(HOLD_BASE + 9);
  for (int c = 0; c < CHIPS; c++) begin
    expect_link_counter(c, 0, SYS_LC_DUP, c == released_by, "DUP");
    expect_link_counter(c, 0, SYS_LC_WINDOW, 0, "WINDOW");
  end

  // The copy with link 0 silent past its hold time-out
  base = HOLD_BASE + 9 + 3 * CHIPS;
  board.expect_placed(base + 1, 0, base + 1);
  board.expect_drop(base + 1, 0);
  board.expect_drop(base, 0);
  at = cycle + 10;
  send_links(base, '1, at, 0, 0, base + 1);
  send_links(base + 1, links_but(0), at + HOLD_SPACING);
  while (links_busy()) @(posedge clk);
  finish = board.frags[base+1][0].finish;
  wait_cycle(finish + HOLD_LATENCY + 2 * HOLD_TIMEOUT + 2 + HOLD_SPACING);
  at = cycle + 10;
  send_links(base + 1, LINKS'(1), at);
  send_links(base, LINKS'(1), at + HOLD_SPACING);
  send_links(base + 2, '1, at + 2 * HOLD_SPACING);
  send_links(base + 3, '1, at + 3 * HOLD_SPACING);
  drain();
  expect_record(base, 1'b1, links_but(0), '0, "event before a silent copy");
  expect_record(base + 1, 1'b0, '1, '0, "silent copy", LINKS'(1));
  expect_record(base + 2, 1'b0, '1, '0, "after the silent copy");
  expect_record(base + 3, 1'b0, '1, '0, "after the silent copy");
  for (int c = 0; c < CHIPS; c++) begin
    expect_link_counter(c, 0, SYS_LC_DUP, (c == released_by) + 1, "DUP after the silent copy");
    expect_link_counter(c, 0, SYS_LC_WINDOW, 1, "WINDOW after the silent copy");
  end
  system_checks(1'b0);
endtask

// ============================================================================
// Forward-damaged L1ID on a silent link
// ============================================================================

localparam int unsigned SILENT_CYCLES = 10_000;

// Event 5 on every link, the last link's copy carrying 9, then no link
// word for 10,000 cycles. No other link and no slot holds 9, so every chip
// drops the copy into WINDOW at its hold time-out, and L stays at 4. The
// last link's 6 is then held and placed as a skip by its 7, and the real
// event 9 leaves once, complete, from its owner.
task automatic test_hold_silent();
  longint unsigned at;
  longint unsigned finish;
  int unsigned link;
  link = LINKS - 1;
  hold_prologue(HOLD_BASE, at);
  board.expect_drop(HOLD_BASE + 9, link);
  send_links(HOLD_BASE + 5, '1, at + HOLD_SPACING + 10, 0, link, HOLD_BASE + 9);
  while (links_busy()) @(posedge clk);
  finish = board.dropped[HOLD_BASE+9];
  wait_cycle(finish + HOLD_LATENCY + HOLD_TIMEOUT + HOLD_SPACING);
  expect_window(link, 0, "WINDOW one TIMEOUT after the hold of the copy named 9");
  expect_hold_drop(link, finish, 2, 0, "the copy named 9");
  wait_cycle(finish + SILENT_CYCLES);
  expect_record(HOLD_BASE + 5, 1'b1, links_but(link), '0, "event 5");
  board.check(board.records_of(HOLD_BASE + 9) == 0,
              "L1ID 9 left a record before its real event was sent");

  at = cycle + 10;
  for (int i = 6; i <= 10; i++) begin
    send_links(HOLD_BASE + 32'(i), '1, at);
    at += HOLD_SPACING;
  end
  drain();
  for (int i = 6; i <= 10; i++)
    expect_record(HOLD_BASE + 32'(i), 1'b0, '1, '0, "after the silence");
  for (int c = 0; c < CHIPS; c++) begin
    expect_link_counter(c, link, SYS_LC_WINDOW, 1, "WINDOW");
    expect_link_counter(c, link, SYS_LC_EVMM, 0, "EVMM");
    expect_link_counter(c, link, SYS_LC_LATE, 0, "LATE");
    expect_link_counter(c, link, SYS_LC_DUP, 0, "DUP");
  end
  system_checks(1'b1);
endtask

// ============================================================================
// Hold time-out at the shortest TIMEOUTs
// ============================================================================

localparam int unsigned JOIN_ROUNDS = 24;
localparam int unsigned JOIN_WORDS = 6;

// Event e goes on every link but link j, then event e + 1 on every link,
// 50 to 300 cycles apart, with TIMEOUT at 20 and then at a quarter of the
// slot count. Link j holds e + 1 while G is newer than its L. With TIMEOUT
// at most the slot count the open slot of e + 1 lets it go at once, so it
// joins that slot without EVMM in every round and LATE stays at zero on
// every chip. A late copy of e on link j follows,
// which is held behind an unmarked L and dropped into WINDOW after TIMEOUT
// on every chip.
task automatic test_hold_join();
  longint unsigned at;
  logic [L1ID_W-1:0] l1id;
  int unsigned timeouts[2];
  int unsigned joined[2];
  int unsigned probes[LINKS];
  logic [L1ID_W-1:0] lost_q[$];
  int unsigned holder_q[$];
  logic [L1ID_W-1:0] complete_q[$];
  hold_prologue(HOLD_BASE, at);
  wait_record(HOLD_BASE + 4, at + 20_000);
  timeouts = '{20, CFG.slots / 4};
  foreach (probes[k]) probes[k] = 0;
  l1id = HOLD_BASE + 5;

  foreach (timeouts[t]) begin
    for (int c = 0; c < CHIPS; c++) write_reg(c, SYS_REG_TIMEOUT, 32'(timeouts[t]));
    repeat (2 * CFG.slots) @(posedge clk);
    lost_q.delete();
    holder_q.delete();
    complete_q.delete();
    at = cycle + 10;
    for (int i = 0; i < JOIN_ROUNDS; i++) begin
      int unsigned j;
      j = i % LINKS;

      // Every other round starts with a complete event, so the held event
      // falls to every chip in turn at N = 2 as at N = 3
      if (i % 2 == 1) begin
        send_links(l1id, '1, at, 0, -1, '0, JOIN_WORDS);
        at += $urandom_range(300, 100);
        complete_q.push_back(l1id);
        l1id++;
      end
      send_links(l1id, links_but(j), at, 0, -1, '0, JOIN_WORDS);
      at += $urandom_range(300, 50);
      send_links(l1id + 1, '1, at, 0, -1, '0, JOIN_WORDS);
      at += $urandom_range(300, 100);
      board.expect_drop(l1id, j);
      send_links(l1id, LINKS'(1) << j, at, 0, -1, '0, JOIN_WORDS);
      at += $urandom_range(300, 100);
      probes[j]++;
      lost_q.push_back(l1id);
      holder_q.push_back(j);
      l1id += 2;
    end
    while (links_busy()) @(posedge clk);
    wait_record(l1id - 1, cycle + 4 * CFG.slots + 200);
    repeat (4 * CFG.slots) @(posedge clk);

    // Event e without link j, and e + 1 with it
    foreach (complete_q[i]) begin
      expect_record(complete_q[i], 1'b0, '1, '0, $sformatf("TIMEOUT %0d complete event", timeouts[t]
                    ));
    end
    joined[t] = 0;
    foreach (lost_q[i]) begin
      logic [L1ID_W-1:0] lost;
      int unsigned j;
      string what;
      lost = lost_q[i];
      j = holder_q[i];
      what = $sformatf("TIMEOUT %0d link %0d", timeouts[t], j);
      expect_record(lost, 1'b1, links_but(j), '0, {what, " lost event"});
      expect_record(lost + 1, 1'b0, '1, '0, {what, " held event"});
      if (board.records_of(lost + 1) == 1 && board.records[lost+1][0].header.present[j]) begin
        joined[t]++;
      end
    end
    figure($sformatf("joined_timeout%0d", timeouts[t]), $sformatf("%0d", joined[t]));
    board.check(joined[t] == JOIN_ROUNDS, $sformatf(
                "TIMEOUT %0d: %0d of %0d held fragments joined their open slot",
                timeouts[t],
                joined[t],
                JOIN_ROUNDS
                ));
  end

  // Complete events again at the longer TIMEOUT
  for (int c = 0; c < CHIPS; c++) write_reg(c, SYS_REG_TIMEOUT, 32'(HOLD_TIMEOUT));
  repeat (2 * CFG.slots) @(posedge clk);
  hold_epilogue(l1id);

  for (int c = 0; c < CHIPS; c++) begin
    for (int k = 0; k < LINKS; k++) begin
      expect_link_counter(c, k, SYS_LC_WINDOW, probes[k], "WINDOW");
      expect_link_counter(c, k, SYS_LC_LATE, 0, "LATE");
      expect_link_counter(c, k, SYS_LC_EVMM, 0, "EVMM");
      expect_link_counter(c, k, SYS_LC_DUP, 0, "DUP");
    end
  end
  system_checks(1'b1);
endtask

`include "lrb_sys_behind_tests.svh"

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(string name);
  case (name)
    "sys_harness_n1":          test_harness();
    "sys_model_n1":            test_harness();
    "sys_basic_n2":            test_basic(300);
    "sys_basic_n3":            test_basic(300);
    "sys_basic_n16":           test_basic(320);
    "sys_ecr_wrap_n3":         test_ecr_wrap();
    "sys_ecr_wrap_n16":        test_ecr_wrap();
    "sys_change_n":            test_change_n();
    "sys_reset_one_n3":        test_reset_one();
    "sys_throughput_n3":       test_throughput();
    "sys_throughput_n3_long":  test_throughput();
    "sys_robust_n3":           test_robust();
    "sys_robust_n3_long":      test_robust();
    "sys_damage_first_n16":    test_damage_first();
    "sys_latency_n3":          test_latency();
    "sys_timed_out_n2":        test_corner_timed_out();
    "sys_pages_n2":            test_corner_pages();
    "sys_empty_max_n2":        test_corner_empty_max();
    "sys_link_masked_n2":      test_corner_mask();
    "sys_l1id_wrap_n2":        test_corner_wrap();
    "sys_hold_g_newer_n2":     test_hold_g_newer();
    "sys_hold_g_newer_n3":     test_hold_g_newer();
    "sys_hold_g_moved_n2":     test_hold_g_moved();
    "sys_hold_g_moved_n3":     test_hold_g_moved();
    "sys_hold_mark_n1":        test_hold_mark();
    "sys_hold_mark_n2":        test_hold_mark();
    "sys_hold_mark_n3":        test_hold_mark();
    "sys_hold_two_records_n1": test_hold_two_records();
    "sys_hold_two_records_n2": test_hold_two_records();
    "sys_hold_two_records_n3": test_hold_two_records();
    "sys_hold_silent_n2":      test_hold_silent();
    "sys_hold_silent_n3":      test_hold_silent();
    "sys_hold_join_n2":        test_hold_join();
    "sys_hold_join_n3":        test_hold_join();
    "sys_hold_behind_open_n2": test_hold_behind_open();
    "sys_hold_behind_open_n3": test_hold_behind_open();
    default:                   board.fail($sformatf("no test %s", name));
  endcase
endtask
