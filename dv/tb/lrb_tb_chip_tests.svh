// ============================================================================
// lrb_tb_chip_tests.svh
// Top-level tests of one chip of several
// ============================================================================

// ============================================================================
// Common tasks
// ============================================================================

function automatic logic [31:0] chip_word(int unsigned count, int unsigned index);
  return (32'(index) << CHIP_INDEX_LSB) | (32'(count) << CHIP_COUNT_LSB);
endfunction

function automatic logic [31:0] chip_read_value(int unsigned count, int unsigned index,
                                                int unsigned count_eff, int unsigned index_eff);
  return (32'(index_eff) << CHIP_INDEX_EFF_LSB) | (32'(count_eff) << CHIP_COUNT_EFF_LSB) |
      chip_word(count, index);
endfunction

// One CHIP write whose PSLVERR the test states as well as the model
task automatic chip_write(int unsigned count, int unsigned index, logic [3:0] strb, bit legal,
                          logic [31:0] extra = '0);
  bit err;
  u_apb.write(REG_CHIP, chip_word(count, index) | extra, strb, err);
  tb_check(err == !legal, $sformatf(
           "CHIP write N %0d, k %0d, PSTRB 0x%h: PSLVERR %0b, expected %0b",
           count,
           index,
           strb,
           err,
           !legal
           ));
endtask

// Pin reset that stops at the release, held or not
task automatic pin_reset_only();
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  if (model.hold_at_release()) wait_held();
  else @(dp_released);
  @(posedge clk);
endtask

task automatic expect_held(bit held, string what);
  logic [31:0] value;
  apb_read(REG_STATUS, value);
  tb_check(value[STATUS_HELD] == held, $sformatf(
           "STATUS 0x%08h %s, HELD expected %0b", value, what, held));
  if (held) begin
    tb_check(value[STATUS_BUSY] && busy === 1'b1, $sformatf(
             "BUSY low while held %s (STATUS 0x%08h)", what, value));
    tb_check(xoff_all(1'b1), $sformatf("XOFF 0x%h while held %s", link_xoff, what));
  end
endtask

// Consecutive events on every link, each chip's share and the rest
function automatic void send_events(logic [L1ID_W-1:0] first, int unsigned count,
                                    event_opts_t opts);
  for (int unsigned i = 0; i < count; i++) send_event(first + i, opts);
endfunction

function automatic int unsigned owned_in(logic [L1ID_W-1:0] first, int unsigned count,
                                         int unsigned chips, int unsigned index);
  int unsigned owned;
  owned = 0;
  for (int unsigned i = 0; i < count; i++) if ((first + 32'(i)) % chips == index) owned++;
  return owned;
endfunction

// Every record belongs to this chip, and their number is the share sent
function automatic void check_share(int unsigned chips, int unsigned index, int unsigned expected,
                                    string what);
  foreach (model.records[i]) begin
    tb_check(
        model.records[i].l1id % chips == index, $sformatf(
        "%s: record for L1ID 0x%08h on chip %0d of %0d", what, model.records[i].l1id, index, chips
        ));
  end
  tb_check(model.records.size() == expected, $sformatf(
           "%s: %0d records, %0d owned L1IDs sent", what, model.records.size(), expected));
endfunction

// Whole fragments driven on the links of mask with gaps between words,
// ignoring XOFF, so that they stay on the links for a long time
task automatic direct_slow(link_word_t words[LINKS][$], logic [LINKS-1:0] mask,
                           int unsigned spacing);
  int unsigned longest;
  longest = 0;
  for (int k = 0; k < LINKS; k++)
    if (mask[k] && words[k].size() > longest) longest = words[k].size();
  @(negedge clk);
  direct_sel = mask;
  for (int i = 0; i < longest; i++) begin
    for (int k = 0; k < LINKS; k++) begin
      direct_valid[k] = mask[k] && i < words[k].size();
      direct_data[k]  = direct_valid[k] ? words[k][i][WORD_W-1:0] : '0;
      direct_ctrl[k]  = direct_valid[k] ? words[k][i][WORD_W] : 1'b0;
    end
    @(negedge clk);
    direct_valid = '0;
    direct_ctrl  = '0;
    repeat (spacing) @(negedge clk);
  end
  direct_sel = '0;
endtask

// ============================================================================
// top_chip_reg
// ============================================================================

// Illegal straps: N 0, N 17, k not below N
int unsigned illegal_straps[3][2] = '{'{0, 0}, '{17, 0}, '{4, 5}};

task automatic test_chip_reg();
  event_opts_t opts;
  opts = default_opts();
  opts.max_data = 12;
  read_foreign = 1'b1;

  // Single-chip straps
  reset_block();
  expect_reg(REG_CHIP, chip_read_value(1, 0, 1, 0), '1, "after reset with straps N 1, k 0");
  expect_held(1'b0, "after reset with N 1");

  // Straps N 3, k 2
  set_straps(3, 2);
  pin_reset_only();
  expect_reg(REG_CHIP, chip_read_value(3, 2, 3, 2), '1, "after reset with straps N 3, k 2");
  expect_held(1'b1, "after reset with straps N 3");
  run_chip();
  enable_nodes(8);

  // Legal and illegal writes
  chip_write(5, 4, 4'hF, 1'b1);
  expect_reg(REG_CHIP, chip_read_value(5, 4, 3, 2), '1, "after writing N 5, k 4");
  chip_write(0, 0, 4'hF, 1'b0);
  chip_write(17, 0, 4'hF, 1'b0);
  chip_write(31, 3, 4'hF, 1'b0);
  chip_write(5, 5, 4'hF, 1'b0);
  chip_write(4, 9, 4'hF, 1'b0);
  chip_write(16, 15, 4'h1, 1'b0);
  chip_write(2, 1, 4'h2, 1'b0);
  chip_write(2, 1, 4'h0, 1'b0);
  chip_write(2, 1, 4'hC, 1'b0);
  expect_reg(REG_CHIP, chip_read_value(5, 4, 3, 2), '1, "after illegal writes");
  chip_write(16, 15, 4'hF, 1'b1);
  expect_reg(REG_CHIP, chip_read_value(16, 15, 3, 2), '1, "after writing N 16, k 15");

  // Reserved and read-only bits take no part
  chip_write(2, 1, 4'h3, 1'b1, 32'hFFFF_F0E0);
  expect_reg(REG_CHIP, chip_read_value(2, 1, 3, 2), '1, "after writing N 2, k 1 with PSTRB 0x3");

  // The copy in effect keeps N 3, k 2 through time, RUN and traffic
  repeat (2000) @(posedge clk);
  apb_write(REG_CTRL, 32'(1) << CTRL_RUN);
  expect_reg(REG_CHIP, chip_read_value(2, 1, 3, 2), '1, "2,000 cycles after the write");
  model.records.delete();
  send_events(32'h0000_0400, 12, opts);
  drain();
  check_share(3, 2, owned_in(32'h0000_0400, 12, 3, 2), "N 2, k 1 written, N 3, k 2 in effect");

  // Taken at the flush end, held until RUN
  flush_block(1'b0);
  expect_reg(REG_CHIP, chip_read_value(2, 1, 2, 1), '1, "after the flush");
  expect_held(1'b1, "after the flush with N 2");
  run_chip();
  model.records.delete();
  send_events(32'h0000_0800, 12, opts);
  drain();
  check_share(2, 1, owned_in(32'h0000_0800, 12, 2, 1), "N 2, k 1 after the flush");

  // Back to a single chip: the flush releases itself
  chip_write(1, 0, 4'h3, 1'b1);
  flush_block();
  expect_reg(REG_CHIP, chip_read_value(1, 0, 1, 0), '1, "after the flush to N 1");
  expect_held(1'b0, "after the flush to N 1");

  // A pin reset returns to the straps
  chip_write(4, 3, 4'hF, 1'b1);
  pin_reset_only();
  expect_reg(REG_CHIP, chip_read_value(3, 2, 3, 2), '1, "after a pin reset");
  expect_held(1'b1, "after a pin reset with straps N 3");
  run_chip();
  enable_nodes(8);
  model.records.delete();
  send_events(32'h0000_0C00, 9, opts);
  drain();
  check_share(3, 2, owned_in(32'h0000_0C00, 9, 3, 2), "N 3, k 2 after the pin reset");
  check_quiet_registers();

  // Illegal straps act as one chip, held, and RUN waits for a legal write
  foreach (illegal_straps[i]) begin
    set_straps(illegal_straps[i][0], illegal_straps[i][1]);
    pin_reset_only();
    expect_reg(REG_CHIP, chip_read_value(illegal_straps[i][0], illegal_straps[i][1], 1, 0), '1,
               "after reset with illegal straps");
    expect_held(1'b1, "with illegal straps");
    apb_write(REG_CTRL, 32'(1) << CTRL_RUN);
    repeat (16) @(posedge clk);
    expect_held(1'b1, "after RUN with illegal straps");
    chip_write(1, 0, 4'h3, 1'b1);
    expect_reg(REG_CHIP, chip_read_value(1, 0, 1, 0), '1,
               "after a legal write over illegal straps");
    run_chip();
    expect_held(1'b0, "after a legal write and RUN");
  end
  enable_nodes(8);
  model.records.delete();
  send_events(32'h0000_1000, 6, opts);
  drain();
  check_share(1, 0, 6, "N 1 after illegal straps");
  check_quiet_registers();
endtask

// ============================================================================
// top_chip_barrier
// ============================================================================

task automatic test_chip_barrier();
  event_opts_t opts;
  logic [31:0] value;
  opts = default_opts();
  opts.max_data = 12;
  read_foreign = 1'b1;

  // Held after the pin reset
  set_straps(2, 1);
  pin_reset_only();
  expect_held(1'b1, "after reset with N 2");
  enable_nodes(8);
  repeat (64) @(posedge clk);
  expect_held(1'b1, "with nodes enabled");

  // Words while held are discarded: a whole event of this chip, then a
  // fragment cut short, so a receiver that took them would report a
  // duplicate, a truncation or a short fragment
  @(negedge clk);
  direct_event(32'h0000_0201, fixed_opts(6, 1, 1));
  begin
    link_word_t words[LINKS][$];
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = new_frag(k, 32'h0000_0203, BCID_W'(3), TTYPE_W'(1), 6, 1, 1'b1);
      words[k] = frag.build();
      while (words[k].size() > 6) void'(words[k].pop_back());
    end
    direct_slow(words, ALL_LINKS, 0);
  end
  repeat (200) @(posedge clk);
  expect_reg(REG_SLOTS_USED, 32'h0, '1, "after words sent while held");
  expect_reg(REG_FREE_PAGES, 32'(CFG.pages), '1, "after words sent while held");

  // RUN releases, and every receiver hunts from the next word
  run_chip();
  expect_held(1'b0, "after RUN");
  model.records.delete();
  send_events(32'h0000_0200, 8, opts);
  drain();
  check_share(2, 1, 4, "after the first RUN");
  check_quiet_registers();

  // RUN in the same write as FLUSH is ignored
  apb_write(REG_CTRL, (32'(1) << CTRL_FLUSH) | (32'(1) << CTRL_RUN));
  wait_held(200000);
  expect_held(1'b1, "after a flush written with RUN");

  // RUN while the flush waits for a stalled record is ignored
  run_chip();
  model.records.delete();
  u_farm.latency_mean = 100;
  for (int i = 0; i < 4; i++) send_event(32'h0000_0300 + i, fixed_opts(48, 2, 1));
  while (!rec_in_packet) @(posedge clk);
  repeat (20) @(posedge clk);
  u_rec_sink.ready_pct = 0;
  u_farm.hold = 1'b1;
  while (dec_in_tvalid === 1'b1 || u_farm.out_q.size() > 0) @(posedge clk);
  repeat (10) @(posedge clk);
  tb_check(rec_in_packet, "no record in progress at the flush");
  apb_write(REG_CTRL, 32'(1) << CTRL_FLUSH);
  repeat (50) @(posedge clk);
  apb_read(REG_STATUS, value);
  tb_check(!value[STATUS_FLUSH_DONE], $sformatf("STATUS 0x%08h with a record stalled", value));
  apb_write(REG_CTRL, 32'(1) << CTRL_RUN);
  u_rec_sink.ready_pct = 100;
  wait_held(200000);
  farm_forget();
  u_farm.hold = 1'b0;
  repeat (64) @(posedge clk);
  expect_held(1'b1, "after RUN written during the flush");
  run_chip();
  model.records.delete();
  send_events(32'h0000_0400, 6, opts);
  drain();
  check_share(2, 1, 3, "after the flush and RUN");

  // With N 1 written, the flush releases itself
  apb_write(REG_CHIP, chip_word(1, 0));
  flush_block();
  expect_held(1'b0, "after the flush to N 1");
  model.records.delete();
  send_events(32'h0000_0500, 6, opts);
  drain();
  check_share(1, 0, 6, "N 1 after the flush");

  // Single-chip straps release themselves after the pin reset
  set_straps(1, 0);
  pin_reset_only();
  expect_held(1'b0, "after reset with N 1");
  enable_nodes(8);
  model.records.delete();
  send_events(32'h0000_0600, 6, opts);
  drain();
  check_share(1, 0, 6, "N 1 after the pin reset");
  check_quiet_registers();
  tb_check(held_cycles > 0, "no held cycle was watched");
  $display("tb: %0d held cycles watched", held_cycles);
endtask

// ============================================================================
// top_chip_foreign_n2, top_chip_foreign_n3
// ============================================================================

// Random traffic, two ECRs, and the 2^32 wrap after a pin reset, for k 0
// and the last k
task automatic test_chip_foreign(int unsigned chips);
  event_opts_t opts;
  int unsigned indices[2];
  opts = default_opts();
  opts.max_data = 16;
  opts.skew = 24;
  read_foreign = 1'b1;
  indices = '{0, chips - 1};
  foreach (indices[i]) begin
    int unsigned owned;
    logic [L1ID_W-1:0] first;
    set_straps(chips, indices[i]);
    reset_block();
    enable_nodes(8);
    u_farm.latency_mean  = 200;
    u_farm.latency_dist  = LAT_UNIFORM;
    u_rec_sink.ready_pct = 80;
    model.records.delete();
    owned = 0;

    // Run, then two ECRs
    first = 32'h0000_1000 + 32'($urandom_range(15));
    send_events(first, 10 * chips, opts);
    owned += owned_in(first, 10 * chips, chips, indices[i]);
    wait_queue_below(4);
    send_events(32'h0100_0000, 6 * chips, opts);
    owned += owned_in(32'h0100_0000, 6 * chips, chips, indices[i]);
    wait_queue_below(4);
    send_events(32'h0200_0000, 6 * chips, opts);
    owned += owned_in(32'h0200_0000, 6 * chips, chips, indices[i]);
    drain();
    check_share(chips, indices[i], owned, $sformatf("k %0d, run with ECRs", indices[i]));
    check_quiet_registers();

    // The 2^32 wrap, where the quotient restarts for N 3
    reset_block();
    enable_nodes(8);
    model.records.delete();
    first = 32'hFFFF_FFFF - 32'(4 * chips);
    send_events(first, 8 * chips, opts);
    drain();
    check_share(chips, indices[i], owned_in(first, 8 * chips, chips, indices[i]), $sformatf(
                "k %0d, across the 2^32 wrap", indices[i]));
    check_quiet_registers();
  end
endtask

// ============================================================================
// top_chip_latency_n3
// ============================================================================

// Latency of events of this chip at N 3, from the last end word to the first
// record beat, isolated and with every link ending in one cycle
task automatic test_chip_latency_n3();
  string names[3] = '{"empty", "average", "maximum"};
  int unsigned data_words[3] = '{0, 28, 48};
  int unsigned status_words[3] = '{0, 2, 2};
  logic [L1ID_W-1:0] l1id;
  int unsigned worst[2][3];
  read_foreign = 1'b1;
  set_straps(3, 1);
  reset_block();
  enable_nodes(NODES);
  u_farm.latency_dist = LAT_FIXED;
  u_farm.latency_mean = 100;
  u_rec_sink.ready_pct = 100;
  l1id = 32'h0000_0060;
  for (int together = 0; together < 2; together++) begin
    for (int size = 0; size < 3; size++) begin
      worst[together][size] = 0;
      for (int trial = 0; trial < 4; trial++) begin
        event_opts_t opts;
        longint unsigned start;
        int unsigned latency;
        opts = fixed_opts(data_words[size], status_words[size], 1);

        // Events of the other chips first, then this chip's one
        while (l1id % 3 != 1) begin
          send_event(l1id, fixed_opts(4, 1, 1));
          l1id++;
        end
        wait_links();
        repeat (100) @(posedge clk);
        tb_check(rec_tvalid !== 1'b1, "record stream busy before the event");
        if (together) begin
          @(negedge clk);
          direct_event(l1id, opts);
        end else begin
          int unsigned last_link;
          last_link = $urandom_range(LINKS - 1);
          push_gap(last_link, 400);
          send_event(l1id, opts);
        end
        start = cycle;
        while (!rec_first_valid.exists(l1id) && cycle - start < 5000) @(posedge clk);
        if (!rec_first_valid.exists(l1id) || !model.end_seen.exists(l1id)) begin
          model.fail($sformatf("no record for L1ID 0x%08h", l1id));
        end else begin
          latency = int'(rec_first_valid[l1id] - model.end_seen[l1id]);
          $display("tb: %s %s L1ID 0x%08h latency %0d", together ? "all links" : "isolated",
                   names[size], l1id, latency);
          if (latency > worst[together][size]) worst[together][size] = latency;
        end
        drain();
        l1id++;
      end
      $display("LRB-FIGURE top_chip_latency_n3_%s_%s %0d", together ? "all_links" : "isolated",
               names[size], worst[together][size]);
      tb_check(worst[together][size] <= 48, $sformatf(
               "%s %s latency %0d above 48 cycles",
               together ? "all links" : "isolated",
               names[size],
               worst[together][size]
               ));
    end
  end
  check_share(3, 1, 24, "latency events");
  check_quiet_registers();
endtask

// ============================================================================
// top_chip_reserve
// ============================================================================

// At N 2 the store is run down to the reserve by partial events of this
// chip. Fragments of the other chip must then get no page: FREE_PAGES stays
// at the reserve while fifteen of them are on the links, and the oldest event
// of this chip still gets whole fragments.
task automatic test_chip_reserve();
  logic [L1ID_W-1:0] base;
  logic [LINKS-1:0] early;
  link_word_q_t late_words[$];
  link_word_t slow_words[LINKS][$];
  logic [31:0] value;
  int unsigned reserve_pages;
  int unsigned late_link;
  int unsigned events_n;
  int unsigned dips;
  late_link = LINKS - 1;
  early = ALL_LINKS;
  early[late_link] = 1'b0;
  base = 32'h0300_0100;
  events_n = CFG.slots - 1;
  reserve_pages = CFG.pages / 8;
  read_foreign = 1'b1;
  set_straps(2, 0);
  reset_block();
  enable_nodes(16, 8);
  u_farm.latency_mean = 100;
  model.page_cut_allowed = 1'b1;
  apb_write(REG_SLOT_MARKS, 32'h01FE_01FF);
  apb_write(REG_PAGE_MARKS, 32'h0000_0000);
  apb_write(REG_RESERVE, (32'd8 << 16) | 32'(reserve_pages));

  // Events of this chip with maximum fragments on every link but the last,
  // those of the other chip empty
  for (int i = 0; i < events_n; i++) begin
    link_word_q_t words[LINKS];
    event_opts_t opts;
    bit mine;
    mine = (base + i) % 2 == 0;
    opts = mine ? fixed_opts(48, 2, 1) : fixed_opts(0, 0, 1);
    build_event(base + i, opts, words);
    for (int k = 0; k < LINKS; k++) if (early[k]) push_job(k, JOB_SEND, words[k]);
    late_words.push_back(words[late_link]);
  end
  wait_links();
  repeat (200) @(posedge clk);
  expect_reg(REG_FREE_PAGES, 32'(reserve_pages), '1, "once the store has run down");

  // Fragments of the other chip, one word every eight cycles, with FREE_PAGES
  // read while they arrive
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = new_frag(k, base + events_n, BCID_W'(5), TTYPE_W'(2), 48, 2, 1'b1);
    slow_words[k] = frag.build();
  end
  dips = 0;
  fork
    direct_slow(slow_words, early, 8);
    begin
      repeat (40) @(posedge clk);
      for (int i = 0; i < 40; i++) begin
        apb_read(REG_FREE_PAGES, value);
        if (value != reserve_pages) dips++;
        repeat (8) @(posedge clk);
      end
    end
  join
  tb_check(dips == 0, $sformatf(
           "FREE_PAGES left the reserve of %0d in %0d of 40 reads while fragments of the other chip arrived",
           reserve_pages,
           dips
           ));
  repeat (200) @(posedge clk);
  expect_reg(REG_FREE_PAGES, 32'(reserve_pages), '1, "after the fragments of the other chip");

  // The last link, oldest event first
  foreach (late_words[i]) push_job(late_link, JOB_SEND, late_words[i]);
  push_job(late_link, JOB_SEND, slow_words[late_link]);
  drain();
  foreach (model.records[i]) begin
    rec_info_t info;
    info = model.records[i];
    tb_check(!info.tout, $sformatf("event 0x%08h timed out", info.l1id));
    tb_check(info.present[late_link] && !info.summary[late_link][ES_DOFL], $sformatf(
             "event 0x%08h: last link present %0b summary 0x%02h",
             info.l1id,
             info.present[late_link],
             info.summary[late_link]
             ));
  end
  $display("tb: %0d records, %0d fragments cut", model.records.size(), model.page_cuts);
  check_share(2, 0, owned_in(base, events_n + 1, 2, 0), "store at the reserve");
  tb_check(model.page_cuts > 0, "no fragment was cut with the store run down");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_chip_hold_n3
// ============================================================================

localparam logic [31:0] CHIP_HOLD_TIMEOUT = 32'd3000;
localparam longint unsigned CHIP_HOLD_SPACING = 200;

// Commit after the end word, and first beat after the close, each within
// the latency target
localparam longint unsigned CHIP_HOLD_LATENCY = 48;

typedef struct {
  logic [L1ID_W-1:0] l1id;
  bit                none;
  bit                tout;
  logic [LINKS-1:0]  present;
  logic [LINKS-1:0]  evmm;
  longint unsigned   finish;
  int unsigned       holds;
} chip_hold_expect_t;

function automatic longint unsigned chip_hold_now();
  return g_link[0].u_bfm.cycles;
endfunction

// One event on the links of mask at link cycle at, with link 0 sent lead
// cycles ahead of the others
function automatic void chip_hold_event(logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask,
                                        longint unsigned at, int unsigned lead = 0);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    if (!mask[k]) continue;
    frag = event_frag(k, l1id, bcid, ttype, fixed_opts(8, 2, 0));
    push_plain(k, JOB_AT, int'((k == 0) ? at : at + lead));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

function automatic chip_hold_expect_t chip_hold_complete(logic [L1ID_W-1:0] l1id);
  chip_hold_expect_t e;
  e.l1id    = l1id;
  e.none    = 1'b0;
  e.tout    = 1'b0;
  e.present = ALL_LINKS;
  e.evmm    = '0;
  e.finish  = 0;
  e.holds   = 0;
  return e;
endfunction

function automatic chip_hold_expect_t chip_hold_tout(
    logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] present, logic [LINKS-1:0] evmm = '0,
    longint unsigned finish = 0, int unsigned holds = 0);
  chip_hold_expect_t e;
  e.l1id    = l1id;
  e.none    = 1'b0;
  e.tout    = 1'b1;
  e.present = present;
  e.evmm    = evmm;
  e.finish  = finish;
  e.holds   = holds;
  return e;
endfunction

// No record of l1id on any chip
function automatic chip_hold_expect_t chip_hold_none(logic [L1ID_W-1:0] l1id);
  chip_hold_expect_t e;
  e = chip_hold_complete(l1id);
  e.none = 1'b1;
  return e;
endfunction

// The record of an owned L1ID as expected, and none of another chip's.
// A record placed by a hold time-out starts no earlier than its slot's
// timeout after the hold, and within the closure bound and two latencies.
function automatic void chip_hold_check(chip_hold_expect_t e, int unsigned index, string what);
  rec_info_t   info;
  int unsigned count;
  count = 0;
  foreach (model.records[i]) if (model.records[i].l1id == e.l1id) count++;
  if (e.none || e.l1id % 3 != index) begin
    tb_check(count == 0, $sformatf("%s: record of 0x%08h on chip %0d", what, e.l1id, index));
    return;
  end
  if (count != 1 || !find_record(e.l1id, info)) begin
    model.fail($sformatf("%s: %0d records of 0x%08h on chip %0d", what, count, e.l1id, index));
    return;
  end
  $display("tb: %s: 0x%08h TOUT %0b present 0x%04h EVMM link 0 %0b", what, e.l1id, info.tout,
           info.present, info.summary[0][ES_EVMM]);
  tb_check(
      info.tout == e.tout && LINKS'(info.present) == e.present &&
               LINKS'(info.missing) == (e.tout ? ~e.present : '0),
      $sformatf(
      "%s: 0x%08h TOUT %0b present 0x%04h missing 0x%04h, expected TOUT %0b present 0x%04h",
      what,
      e.l1id,
      info.tout,
      info.present,
      info.missing,
      e.tout,
      e.present
      ));
  for (int k = 0; k < LINKS; k++) begin
    tb_check(info.summary[k] == (e.evmm[k] ? 8'(1 << ES_EVMM) : 8'h00), $sformatf(
             "%s: 0x%08h link %0d summary 0x%02h, EVMM expected %0b",
             what,
             e.l1id,
             k,
             info.summary[k],
             e.evmm[k]
             ));
  end
  if (e.holds > 0 && rec_first_valid.exists(e.l1id)) begin
    longint unsigned lower;
    longint unsigned upper;
    longint unsigned first;
    first = rec_first_valid[e.l1id];
    lower = e.finish + (e.holds + 1) * CHIP_HOLD_TIMEOUT + 2;
    upper = e.finish + CHIP_HOLD_LATENCY + (e.holds + 1) * CHIP_HOLD_TIMEOUT + 2 + 2 * CFG.slots +
        5 + CHIP_HOLD_LATENCY;
    tb_check(first >= lower && first <= upper, $sformatf(
             "%s: first beat of 0x%08h %0d cycles after the held end word, bounds %0d to %0d",
             what,
             e.l1id,
             first - e.finish,
             lower - e.finish,
             upper - e.finish
             ));
  end
endfunction

// Events 0 to 4, 1 to 4 once 0 has left its owner, which takes at most the
// latency target. Returns the link cycle of event 4.
task automatic chip_hold_prologue(logic [L1ID_W-1:0] base, output longint unsigned last);
  chip_hold_event(base, ALL_LINKS, chip_hold_now() + 10);
  wait_links();
  repeat (4 * CHIP_HOLD_LATENCY) @(posedge clk);
  last = chip_hold_now();
  for (int i = 1; i <= 4; i++) begin
    last += CHIP_HOLD_SPACING;
    chip_hold_event(base + 32'(i), ALL_LINKS, last);
  end
endtask

task automatic chip_hold_wait(longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

// At N 3 each chip runs both cases. Event 5 goes without link 0 and event 6
// on link 0 alone, which holds it with G newer than its L. Then event 6 goes
// without link 1, held on link 0 first, and link 1 sends 5, moving G, and 7,
// held with G at its L. The holds time out at 2 x TIMEOUT after G passed L
// and at TIMEOUT otherwise. A hold of an L1ID that no other link holds and
// that is newer than G is dropped into WINDOW on every chip, the owner
// having no open slot of it, so no chip records link 0's 6 in the first
// case or link 1's 7 in the second. The joint hold of 6 in the second case
// is placed without EVMM, and the links' next events leave complete.
task automatic test_chip_hold_n3();
  read_foreign = 1'b1;
  for (int index = 0; index < 3; index++) begin
    chip_hold_expect_t expected[$];
    logic [L1ID_W-1:0] base;
    longint unsigned at;
    longint unsigned finish_6;
    set_straps(3, index);
    reset_block();
    enable_nodes(8);
    apb_write(REG_TIMEOUT, CHIP_HOLD_TIMEOUT);
    model.records.delete();

    // G newer than L at the hold. Every run takes L1IDs of its own, because
    // the model keeps the end words of earlier runs.
    base = 32'h0000_3000 + 32'(index) * 32'h300;
    chip_hold_prologue(base, at);
    chip_hold_event(base + 5, ~LINKS'(1), at + CHIP_HOLD_SPACING);
    chip_hold_event(base + 6, LINKS'(1), at + 2 * CHIP_HOLD_SPACING);
    while (!model.end_seen.exists(base + 6)) @(posedge clk);
    finish_6 = model.end_seen[base+6];
    chip_hold_wait(finish_6 + 4 * CHIP_HOLD_TIMEOUT);
    for (int i = 0; i <= 4; i++) expected.push_back(chip_hold_complete(base + 32'(i)));
    expected.push_back(chip_hold_tout(base + 5, ~LINKS'(1)));
    expected.push_back(chip_hold_none(base + 6));
    at = chip_hold_now() + 10;
    for (int i = 7; i < 13; i++) begin
      chip_hold_event(base + 32'(i), ALL_LINKS, at);
      expected.push_back(chip_hold_complete(base + 32'(i)));
      at += CHIP_HOLD_SPACING;
    end
    drain();
    foreach (expected[i]) chip_hold_check(expected[i], index, "G newer");
    expected.delete();
    check_quiet_registers();

    // G moved after the hold
    base = 32'h0000_3C00 + 32'(index) * 32'h300;
    model.records.delete();
    chip_hold_prologue(base, at);
    chip_hold_event(base + 6, ~LINKS'(2), at + CHIP_HOLD_SPACING, 30);
    chip_hold_event(base + 5, LINKS'(2), at + CHIP_HOLD_SPACING + 300);
    chip_hold_event(base + 7, LINKS'(2), at + 2 * CHIP_HOLD_SPACING + 300);
    while (!model.end_seen.exists(base + 6)) @(posedge clk);
    finish_6 = model.end_seen[base+6];
    while (!model.end_seen.exists(base + 7)) @(posedge clk);
    chip_hold_wait(finish_6 + 4 * CHIP_HOLD_TIMEOUT);
    for (int i = 0; i <= 4; i++) expected.push_back(chip_hold_complete(base + 32'(i)));
    expected.push_back(chip_hold_tout(base + 5, LINKS'(2)));
    expected.push_back(chip_hold_tout(base + 6, ~LINKS'(2), '0, finish_6, 2));
    expected.push_back(chip_hold_none(base + 7));
    at = chip_hold_now() + 10;
    for (int i = 8; i < 14; i++) begin
      chip_hold_event(base + 32'(i), ALL_LINKS, at);
      expected.push_back(chip_hold_complete(base + 32'(i)));
      at += CHIP_HOLD_SPACING;
    end
    drain();
    foreach (expected[i]) chip_hold_check(expected[i], index, "G moved");
    check_quiet_registers();
  end
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_chip_test(string name);
  return name inside {"top_chip_reg", "top_chip_reg_r", "top_chip_barrier", "top_chip_barrier_r",
                      "top_chip_foreign_n2", "top_chip_foreign_n3", "top_chip_foreign_n3_r",
                      "top_chip_latency_n3", "top_chip_reserve", "top_chip_hold_n3"};
endfunction

task automatic run_chip_test(string name);
  case (name)
    "top_chip_reg", "top_chip_reg_r":               test_chip_reg();
    "top_chip_barrier", "top_chip_barrier_r":       test_chip_barrier();
    "top_chip_foreign_n2":                          test_chip_foreign(2);
    "top_chip_foreign_n3", "top_chip_foreign_n3_r": test_chip_foreign(3);
    "top_chip_latency_n3":                          test_chip_latency_n3();
    "top_chip_reserve":                             test_chip_reserve();
    "top_chip_hold_n3":                             test_chip_hold_n3();
    default:                                        $fatal(1, "tb: no chip test named %s", name);
  endcase
endtask
