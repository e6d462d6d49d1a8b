// ============================================================================
// lrb_tb_tests.svh
// Directed and random tests of the top-level testbench
// ============================================================================

// ============================================================================
// Common tasks
// ============================================================================

function automatic logic [DEC_DATA_W-1:0] decision_word(rec_info_t info,
                                                        logic [DECISION_W-1:0] bits);
  dec_word_t word;
  word.forced   = 1'b0;
  word.epoch    = EPOCH_W'(info.epoch);
  word.decision = bits;
  word.gen      = GEN_W'(info.gen);
  word.node     = NODE_W'(info.node);
  word.handle   = HANDLE_W'(info.handle);
  word.l1id     = info.l1id;
  return word;
endfunction

function automatic bit find_record(logic [L1ID_W-1:0] l1id, output rec_info_t info);
  foreach (model.records[i]) begin
    if (model.records[i].l1id == l1id) begin
      info = model.records[i];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic wait_records(longint unsigned count, longint unsigned limit = 100000);
  longint unsigned start;
  start = cycle;
  while (model.emitted < count) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      model.fail($sformatf(
                 "%0d records after %0d cycles, waiting for %0d", model.emitted, limit, count));
      break;
    end
  end
endtask

// Falling edge right after the datapath has left a reset or flush
task automatic wait_datapath_out(longint unsigned limit = 20000);
  longint unsigned start;
  start = cycle;
  do begin
    @(negedge clk);
    if (cycle - start > limit) begin
      model.fail("the datapath did not leave reset");
      break;
    end
  end while (!xoff_all(
      1'b0
  ) || (flush_active && !flush_xoff_seen));
endtask

function automatic void farm_silent();
  for (int n = 0; n < NODES; n++) u_farm.mode[n] = NODE_SILENT;
endfunction

function automatic void farm_forget();
  u_farm.pending.delete();
  u_farm.out_q.delete();
endfunction

// Reads that the model checks against its register values
task automatic read_settings();
  logic [31:0] value;
  logic [15:0] addr  [$];
  addr = '{
      REG_ID,
      REG_BUILD,
      REG_CTRL,
      REG_LINK_EN,
      REG_EPOCH,
      REG_START_WORD,
      REG_END_WORD,
      REG_HDR_MARKER,
      REG_HDR_SIZE,
      REG_FMT_VERSION,
      REG_SKID_MARGIN,
      REG_TIMEOUT,
      REG_SLOT_MARKS,
      REG_PAGE_MARKS,
      REG_DEC_MARKS,
      REG_RESERVE,
      REG_DEC_CTRL
  };
  for (int k = 0; k < LINKS; k++) addr.push_back(REG_SRC_ID + 16'(4 * k));
  for (int n = 0; n < 4; n++) addr.push_back(REG_NODE_CFG + 16'(4 * n));
  addr.push_back(REG_NODE_CFG + 16'(4 * (NODES - 1)));
  foreach (addr[i]) apb_read(addr[i], value);
endtask

// ============================================================================
// top_single_event
// ============================================================================

task automatic test_single_event();
  logic [31:0] value;
  bit err;
  reset_block();

  // Reset values, unmapped address, saturating timeout
  read_settings();
  expect_reg(REG_STATUS, 32'h4, 32'h7, "STATUS after reset with every node disabled");
  u_apb.read(16'h005C, value, err);
  u_apb.read(16'h0FFC, value, err);
  apb_write(REG_TIMEOUT, 32'h0001_FFFF);
  apb_read(REG_TIMEOUT, value);
  apb_write(REG_TIMEOUT, 32'(RST_TIMEOUT));
  apb_write(REG_SRC_ID, 32'h0000_0000);

  // BUSY follows node eligibility
  repeat (8) @(posedge clk);
  tb_check(busy === 1'b1, "BUSY low with every node disabled");
  enable_nodes(1);
  repeat (32) @(posedge clk);
  tb_check(busy === 1'b0, "BUSY high with a node eligible and the block idle");

  send_event(32'h0000_0001, fixed_opts(8, 2, 1));
  drain();
  tb_check(model.records.size() == 1, $sformatf("%0d records", model.records.size()));
  tb_check(model.block_count[BC_DEC_FORWARDED] == 1, $sformatf(
           "%0d decisions forwarded", model.block_count[BC_DEC_FORWARDED]));
  check_quiet_registers();
endtask

// ============================================================================
// top_link_masked
// ============================================================================

task automatic test_link_masked();
  event_opts_t opts;
  logic [LINKS-1:0] mask;
  int unsigned late_link;
  int unsigned cut_link;
  opts = default_opts();
  opts.max_data = 16;
  cut_link = (LINKS > 5) ? 5 : 1;
  late_link = (LINKS > 6) ? 6 : 2;
  reset_block();
  enable_nodes(8);

  // Link 3 disabled while its source keeps sending
  mask = ALL_LINKS;
  mask[3%LINKS] = 1'b0;
  set_links(mask);
  for (int i = 0; i < 4; i++) send_event(32'h100 + i, opts);
  wait_links();
  set_links(ALL_LINKS);
  for (int i = 4; i < 6; i++) send_event(32'h100 + i, opts);
  wait_links();
  wait_records(6);

  // Disabled in the middle of its maximum fragment: the fragment is received
  // whole. The other links come later so the slot is still open.
  begin
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = new_frag(k, 32'h106, bcid, ttype, (k == cut_link) ? 48 : 4, 2, 1'b1);
      if (k != cut_link) push_gap(k, 80);
      push_job(k, JOB_SEND, frag.build());
    end
    while (!(link_valid[cut_link] === 1'b1 && link_ctrl[cut_link] === 1'b1 &&
             link_data[cut_link] == model.reg_value(
        REG_START_WORD
    ))) begin
      @(posedge clk);
    end
    repeat (18) @(posedge clk);
    mask = ALL_LINKS;
    mask[cut_link] = 1'b0;
    set_links(mask);
  end
  wait_links();
  wait_records(7);

  // A slot completed by disabling the link it waits for
  push_gap(late_link, 600);
  send_event(32'h107, opts);
  for (int k = 0; k < LINKS; k++) begin
    while (k != late_link && (job_q[k].size() > 0 || link_active[k])) @(posedge clk);
  end
  repeat (100) @(posedge clk);
  mask[late_link] = 1'b0;
  set_links(mask);
  wait_links();
  for (int i = 8; i < 12; i++) send_event(32'h100 + i, opts);
  wait_links();

  // Both links back
  set_links(ALL_LINKS);
  for (int i = 12; i < 14; i++) send_event(32'h100 + i, opts);
  drain();
  begin
    rec_info_t info;
    tb_check(find_record(32'h101, info) && !info.tout && !info.present[3%LINKS],
             "event with link 3 disabled did not leave complete without it");
    tb_check(find_record(32'h106, info) && !info.tout && info.present[cut_link],
             "fragment in flight when its link was disabled is not in its record");
    tb_check(find_record(32'h107, info
             ) && !info.tout && !info.present[late_link] && info.missing == '0,
             "slot waiting for a disabled link did not close complete");
    tb_check(find_record(32'h10C, info) && info.present == 16'(ALL_LINKS),
             "links enabled again are not in the next record");
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_empty_then_max
// ============================================================================

task automatic test_empty_then_max();
  logic [ BCID_W-1:0] bcid [4];
  logic [TTYPE_W-1:0] ttype[4];
  reset_block();
  enable_nodes(4);
  foreach (bcid[i]) begin
    bcid[i]  = BCID_W'($urandom);
    ttype[i] = TTYPE_W'($urandom);
  end

  // Empty then maximum, and maximum then empty, back to back on every link
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = new_frag(k, 32'h0000_2000, bcid[0], ttype[0], 0, 0, 1'b1);
    push_job(k, JOB_SEND, frag.build());
    frag = new_frag(k, 32'h0000_2001, bcid[1], ttype[1], 48, 2, 1'b1);
    push_job(k, JOB_SEND, frag.build());
    frag = new_frag(k, 32'h0000_2002, bcid[2], ttype[2], 46, 4, 1'b0);
    push_job(k, JOB_SEND, frag.build());
    frag = new_frag(k, 32'h0000_2003, bcid[3], ttype[3], 0, 0, 1'b0);
    push_job(k, JOB_SEND, frag.build());
  end
  wait_links();

  // Data only and status only at the maximum
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = new_frag(k, 32'h0000_2004, bcid[0], ttype[0], 50, 0, 1'b1);
    push_job(k, JOB_SEND, frag.build());
    frag = new_frag(k, 32'h0000_2005, bcid[1], ttype[1], 0, 0, 1'b0);
    push_job(k, JOB_SEND, frag.build());
    frag = new_frag(k, 32'h0000_2006, bcid[2], ttype[2], 0, 50, 1'b0);
    push_job(k, JOB_SEND, frag.build());
  end
  drain();
  begin
    rec_info_t info;
    tb_check(model.records.size() == 7, $sformatf("%0d records", model.records.size()));
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_l1id_wrap
// ============================================================================

task automatic test_l1id_wrap();
  event_opts_t opts;
  opts = default_opts();
  opts.max_data = 16;
  opts.skew = 4;
  reset_block();
  enable_nodes(8);
  for (int i = 0; i < 12; i++) send_event(32'hFFFF_FFFA + i, opts);
  drain();
  tb_check(model.records.size() == 12, $sformatf("%0d records", model.records.size()));
  begin
    rec_info_t info;
    tb_check(find_record(32'h0000_0000, info) && !info.tout, "L1ID 0 did not leave complete");
    tb_check(find_record(32'hFFFF_FFFF, info) && !info.tout,
             "L1ID 0xFFFFFFFF did not leave complete");
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_discards
// ============================================================================

task automatic test_discards();
  rec_info_t info;
  logic [DEC_DATA_W-1:0] good;
  dec_word_t word;
  logic [31:0] value;
  bit err;
  reset_block();
  farm_silent();
  enable_nodes(2);

  send_event(32'h0000_0020, fixed_opts(4, 1, 1));
  wait_records(1);
  info = model.records[0];
  good = decision_word(info, 4'b1011);

  // Each discard reason, then the decision that is forwarded, then its copy
  word = dec_word_t'(good);
  word.handle = HANDLE_W'(model.issued + 7);
  u_farm.send_decision(word);
  word = dec_word_t'(good);
  word.gen = GEN_W'(1);
  u_farm.send_decision(word);
  word = dec_word_t'(good);
  word.l1id = word.l1id + 1;
  u_farm.send_decision(word);
  word = dec_word_t'(good);
  word.node = NODE_W'(info.node + 1);
  u_farm.send_decision(word);
  u_farm.send_decision(good);
  u_farm.send_decision(good);
  repeat (100) @(posedge clk);
  tb_check(
      model.block_count[BC_DEC_UNKNOWN] == 1 && model.block_count[BC_DEC_STALE] == 2 &&
           model.block_count[BC_DEC_WRONG_NODE] == 1 && model.block_count[BC_DEC_DUPLICATE] == 1 &&
           model.block_count[BC_DEC_FORWARDED] == 1,
      "discard sequence did not run as built");

  // A decision of the run before a flush
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  repeat (4) @(posedge clk);
  apb_read(REG_EPOCH, value);
  expect_reg(REG_STATUS, 32'h1, 32'h3, "STATUS after the flush");
  apb_write(REG_STATUS, 32'h1);
  expect_reg(REG_STATUS, 32'h0, 32'h1, "STATUS.FLUSH_DONE after W1C");

  send_event(32'h0000_0020, fixed_opts(4, 1, 1));
  wait_records(2);
  info = model.records[1];
  tb_check(info.epoch == 1, $sformatf("record epoch %0d after one flush", info.epoch));
  word = dec_word_t'(decision_word(info, 4'b0001));
  word.epoch = word.epoch - 1;
  u_farm.send_decision(word);
  word = dec_word_t'(decision_word(info, 4'b0001));
  word.handle = HANDLE_W'(model.issued + 2);
  u_farm.send_decision(word);
  u_farm.send_decision(decision_word(info, 4'b0001));
  repeat (100) @(posedge clk);
  tb_check(
      model.block_count[BC_DEC_UNKNOWN] == 2 && model.block_count[BC_DEC_STALE] == 3 &&
           model.block_count[BC_DEC_FORWARDED] == 2,
      "epoch sequence did not run as built");
  drain();
  check_quiet_registers();
endtask

// ============================================================================
// top_errors
// ============================================================================

task automatic test_errors();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  int unsigned events_n;
  lrb_frag withheld[$];
  opts = fixed_opts(6, 2, 1);
  base = 32'h0000_0300;
  events_n = 24;
  reset_block();
  enable_nodes(8);
  apb_write(REG_TIMEOUT, 32'd3000);

  for (int i = 0; i < events_n; i++) begin
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    logic [ L1ID_W-1:0] l1id;
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    l1id  = base + i;
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      link_word_t words[$];
      frag = new_frag(k, l1id, bcid, ttype, 6, 2, 1'b1);
      if (i == 19 && k == 15 % LINKS) begin
        frag.status[0][STATUS0_ERR_W-1:0] = '1;
        frag.status[1][STATUS1_LRS_BIT]   = 1'b1;
      end
      words = frag.build();
      push_gap(k, 20);
      case ({
        i[7:0], k[7:0]
      })
        {
          8'd1, 8'(1 % LINKS)
        } : begin
          push_plain(k, JOB_GARBAGE, 3);
          push_job(k, JOB_SEND, words);
        end
        {8'd2, 8'(2 % LINKS)} :              push_job(k, JOB_BAD_HEADER, words, 0);
        {8'd3, 8'(3 % LINKS)} :              push_job(k, JOB_BAD_HEADER, words, 1);
        {8'd4, 8'(4 % LINKS)} :              push_job(k, JOB_BAD_HEADER, words, 2);
        {8'd5, 8'(5 % LINKS)} :              push_job(k, JOB_BAD_HEADER, words, 3);
        {8'd6, 8'(6 % LINKS)} :              push_job(k, JOB_OVERSIZE, words, 3);
        {
          8'd7, 8'(7 % LINKS)
        } : begin
          words[words.size()-3] = words[words.size()-3] + 1;
          push_job(k, JOB_SEND, words);
        end
        {8'd8, 8'(8 % LINKS)} :              push_job(k, JOB_TRUNCATED, words, 9);
        {8'd9, 8'(9 % LINKS)} :              push_job(k, JOB_NO_END, words);
        {8'd11, 8'(10 % LINKS)} :            push_job(k, JOB_TRUNCATED, words, 3);
        {8'd13, 8'(11 % LINKS)} :            push_job(k, JOB_BAD_HEADER, words, 5);
        {8'd14, 8'(12 % LINKS)} :            push_job(k, JOB_BAD_HEADER, words, 4, 32'h4000_0000);
        {8'd16, 8'(13 % LINKS)} :            push_job(k, JOB_BAD_HEADER, words, 4, 32'h0000_0004);
        {8'd18, 8'(14 % LINKS)} :            push_job(k, JOB_DUPLICATE, words);
        {8'(events_n - 1), 8'(10 % LINKS)} : withheld.push_back(frag);
        {8'(events_n - 1), 8'd0} :           withheld.push_back(frag);
        default:                             push_job(k, JOB_SEND, words);
      endcase
    end
    wait_queue_below(8);
  end
  wait_links();

  // Late fragments: the last event times out without links 0 and 10, whose
  // fragments then arrive in sequence but after the close
  repeat (5000) @(posedge clk);
  foreach (withheld[j]) push_job(withheld[j].link, JOB_SEND, withheld[j].build());
  drain();

  // Each check fired as built
  tb_check(model.link_count[1%LINKS][LC_GARBAGE] == 3, "garbage words not counted as sent");
  for (int k = 1; k <= 9; k++) begin
    if (k == 6) continue;
    tb_check(model.link_count[k%LINKS][LC_IDTE] >= 1, $sformatf("no IDTE built on link %0d", k));
  end
  tb_check(model.link_count[6%LINKS][LC_DOFL] == 1, "no DOFL built");
  tb_check(model.link_count[10%LINKS][LC_SHORT] == 1, "no short fragment built");
  tb_check(model.link_count[10%LINKS][LC_LATE] == 1, "no late fragment built on link 10");
  tb_check(model.link_count[0][LC_LATE] == 1, "no late fragment built on link 0");
  tb_check(model.link_count[12%LINKS][LC_EVMM] == 1, "no EVMM built on link 12");
  tb_check(model.link_count[13%LINKS][LC_EVMM] == 1, "no EVMM built on link 13");
  tb_check(model.link_count[11%LINKS][LC_BCMM] == 1, "no BCMM built on link 11");
  tb_check(model.link_count[14%LINKS][LC_DUP] == 1, "no duplicate built on link 14");
  tb_check(model.block_count[BC_TOUT_RECORDS] == 2, "timed-out records not as built");
  check_quiet_registers();
  fifo_overflow(base + events_n);
endtask

// Words arriving with the FIFO full: one link on, the record stream stalled,
// no water mark and no skid margin, so the slots fill and the link's
// fragments wait while its source keeps sending
task automatic fifo_overflow(logic [L1ID_W-1:0] first);
  logic [31:0] overflow;
  int unsigned dofl_records;
  int unsigned records_before;
  for (int c = 0; c < LINK_COUNTERS; c++) skip_counter[0][c] = 1'b1;
  model.loose_mode  = 1'b1;
  model.loose_links = 1;
  set_links(1);
  apb_write(REG_SKID_MARGIN, 32'd0);
  apb_write(REG_SLOT_MARKS, 32'h01FE_01FF);
  apb_write(REG_PAGE_MARKS, 32'h0000_0000);
  u_rec_sink.ready_pct = 0;
  records_before = model.records.size();
  for (int i = 0; i < CFG.slots + 48; i++) begin
    lrb_frag frag;
    frag = new_frag(0, first + i, BCID_W'($urandom), TTYPE_W'($urandom), 50, 0, 1'b1);
    push_job(0, JOB_SEND, frag.build());
  end
  wait_links();
  apb_read(REG_LINK_CNT + 16'(4 * LC_FIFO_OVF), overflow);
  tb_check(overflow > 0, "no word counted in FIFO_OVF with the FIFO overrun");
  u_rec_sink.ready_pct = 100;
  drain();

  // The fragment cut by the full FIFO lost its end word, so the next start
  // word ends it
  for (int i = 0; i < 4; i++) begin
    lrb_frag frag;
    frag =
        new_frag(0, first + CFG.slots + 48 + i, BCID_W'($urandom), TTYPE_W'($urandom), 2, 0, 1'b1);
    push_job(0, JOB_SEND, frag.build());
  end
  drain();
  repeat (3 * 3000) @(posedge clk);
  dofl_records = 0;
  for (int i = records_before; i < model.records.size(); i++) begin
    if (model.records[i].summary[0][ES_DOFL]) dofl_records++;
  end
  $display("tb: %0d words lost to the full FIFO, %0d records carry DOFL, %0d of unknown events",
           overflow, dofl_records, model.loose_records);
  for (int c = 0; c < LINK_COUNTERS; c++) begin
    logic [31:0] value;
    if (c == LC_FOREIGN && !read_foreign) continue;
    apb_read(REG_LINK_CNT + 16'(4 * c), value);
    $display("tb: link 0 %s %0d", link_counter_name(c), value);
  end
  tb_check(dofl_records > 0, "no record carries DOFL for a fragment cut by the full FIFO");
  expect_reg(REG_SLOTS_USED, 32'd0, '1, "after the overrun");
  expect_reg(REG_FREE_PAGES, 32'(CFG.pages), '1, "after the overrun");
  set_links(ALL_LINKS);
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  repeat (8) @(posedge clk);
  check_quiet_registers();
endtask

// ============================================================================
// top_random_d, top_random_r
// ============================================================================

task automatic test_random();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  int unsigned events_n;
  events_n = 400;
  void'($value$plusargs("events=%d", events_n));
  opts = default_opts();
  opts.skew = 6;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean  = 50 + $urandom_range(250);
  u_farm.latency_dist  = LAT_EXP;
  u_rec_sink.ready_pct = 60 + $urandom_range(30);
  u_mon_sink.ready_pct = 50;
  u_req_sink.ready_pct = 50;
  u_dec_sink.ready_pct = 40 + $urandom_range(50);
  $display("tb: node latency %0d, record ready %0d%%, decision ready %0d%%", u_farm.latency_mean,
           u_rec_sink.ready_pct, u_dec_sink.ready_pct);

  // One ECR half way
  l1id = {8'($urandom), 24'($urandom_range(1000))};
  for (int i = 0; i < events_n; i++) begin
    wait_queue_below(6);
    send_event(l1id, opts);
    l1id = (i == events_n / 2) ? {l1id[31:24] + 8'd1, 24'h0} : l1id + 1;
  end
  drain();
  tb_check(model.records.size() == events_n, $sformatf(
           "%0d records of %0d events", model.records.size(), events_n));
  check_quiet_registers();
endtask

// ============================================================================
// top_reset_mid_traffic
// ============================================================================

task automatic test_reset_mid_traffic();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  logic [31:0] value;
  bit err;
  opts = default_opts();
  opts.skew = 4;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean = 3000;
  u_farm.latency_dist = LAT_UNIFORM;
  u_rec_sink.ready_pct = 80;
  l1id = 32'h0300_0100;
  for (int i = 0; i < 40; i++) send_event(l1id + i, opts);
  wait_records(8);
  repeat ($urandom_range(40)) @(posedge clk);
  tb_check(model.entries_in_use() > 0, "no decision outstanding at the reset");
  $display("tb: reset at cycle %0d with %0d decisions outstanding, %0d records out", cycle,
           model.entries_in_use(), model.emitted);

  // Links finish their current fragments inside the reset
  clear_jobs();
  rst_n <= 1'b0;
  repeat (100) @(posedge clk);
  clear_jobs();
  rst_n <= 1'b1;
  reset_release_cycle = cycle + 1;
  fork
    begin
      @(negedge clk);
      direct_access(1'b1, REG_EPOCH, 32'h2, value, err);
      tb_check(!err, "write in the first cycle after the reset failed");
    end
    begin
      wait_datapath_out();
      direct_event(32'h0700_0000, fixed_opts(5, 1, 1));
    end
  join
  $display("tb: datapath left reset %0d cycles after the pin, longest APB wait %0d",
           dp_release_cycle - reset_release_cycle, apb_wait_max);

  // A lost write shows here once, and is made again so that the traffic
  // below is still checked
  apb_read(REG_EPOCH, value);
  if (value != 32'h2) apb_write(REG_EPOCH, 32'h2);

  // The block starts clean: nodes disabled, handles fresh
  enable_nodes(16, 3);
  u_farm.latency_mean = 100;
  for (int i = 1; i < 20; i++) begin
    wait_queue_below(6);
    send_event(32'h0700_0000 + i, opts);
  end
  drain();
  begin
    rec_info_t info;
    tb_check(find_record(32'h0700_0000, info) && info.handle == 0 && info.epoch == 2,
             "first record after the reset lacks handle 0 or epoch 2");
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_flush_mid_record
// ============================================================================

task automatic test_flush_mid_record();
  logic [31:0] value;
  bit err;
  reset_block();
  enable_nodes(4);
  u_farm.latency_mean = 100;

  // Maximum records, the first stalled at beat 40
  for (int i = 0; i < 3; i++) send_event(32'h0000_0500 + i, fixed_opts(48, 2, 1));
  while (rec_beats < 40) @(posedge clk);
  u_rec_sink.ready_pct = 0;
  u_farm.hold = 1'b1;
  while (dec_in_tvalid === 1'b1 || u_farm.out_q.size() > 0) @(posedge clk);
  repeat (10) @(posedge clk);
  tb_check(rec_in_packet, "no record in progress at the flush");
  apb_write(REG_CTRL, 32'h1);
  repeat (200) @(posedge clk);
  tb_check(rec_tvalid === 1'b1, "stalled record withdrawn during the flush");
  expect_reg(REG_STATUS, 32'h0, 32'h1, "FLUSH_DONE with a record stalled");
  expect_reg(REG_CTRL, 32'h1, 32'h1, "CTRL.FLUSH while the flush waits");
  u_rec_sink.ready_pct = 70;

  // The flush ends with STATUS.FLUSH_DONE, then traffic and a register
  // access follow in the next cycle
  wait_datapath_out();
  farm_forget();
  u_farm.hold = 1'b0;
  begin
    longint unsigned polls;
    polls = 0;
    do begin
      u_apb.read(REG_STATUS, value, err);
      polls++;
    end while (!value[STATUS_FLUSH_DONE] && polls < 1000);
    tb_check(value[STATUS_FLUSH_DONE] && !value[STATUS_DP_RESET], $sformatf(
             "STATUS 0x%08h after the flush", value));
    $display("tb: XOFF fell %0d cycles after CTRL.FLUSH, FLUSH_DONE seen %0d cycles later",
             flush_release_cycle - flush_write_cycle, cycle - flush_release_cycle);
  end
  @(negedge clk);
  fork
    begin
      direct_access(1'b0, REG_EPOCH, '0, value, err);
      tb_check(!err, "read in the first cycle after the flush failed");
    end
    direct_event(32'h0000_0600, fixed_opts(8, 1, 1));
  join
  tb_check(!rec_in_packet, "the stalled record did not run to TLAST");
  apb_read(REG_EPOCH, value);
  expect_reg(REG_CTRL, 32'h0, 32'h1, "CTRL.FLUSH after the flush");
  apb_write(REG_STATUS, 32'h1);
  expect_reg(REG_STATUS, 32'h0, 32'h1, "STATUS.FLUSH_DONE after W1C");

  for (int i = 1; i < 6; i++) send_event(32'h0000_0600 + i, default_opts());
  drain();
  begin
    rec_info_t info;
    tb_check(find_record(32'h0000_0600, info) && info.epoch == 1 && info.handle == 0,
             "first record after the flush lacks epoch 1 or handle 0");
    tb_check(!find_record(32'h0000_0502, info), "a record queued before the flush left");
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_flush_frag_end
// ============================================================================

// A fragment whose end word arrives two cycles after CTRL.FLUSH is written,
// inside the skid margin, is placed during the quiesce and counted in FRAGS.
// A second flush meets a fragment still on its way to the assembler.
task automatic test_flush_frag_end();
  int unsigned link;
  lrb_frag frag;
  logic [31:0] value;
  logic [31:0] frags;
  bit err;
  int unsigned words;
  longint unsigned end_cycle;
  link = 5 % LINKS;
  reset_block();
  enable_nodes(4);
  u_farm.latency_mean = 100;

  // A stalled record holds the quiesce open
  for (int i = 0; i < 3; i++) send_event(32'h0000_0700 + i, fixed_opts(48, 2, 1));
  while (rec_beats < 40) @(posedge clk);
  u_rec_sink.ready_pct = 0;
  u_farm.hold = 1'b1;
  wait_links();
  while (dec_in_tvalid === 1'b1 || u_farm.out_q.size() > 0) @(posedge clk);
  repeat (100) @(posedge clk);
  tb_check(rec_in_packet, "no record in progress at the flush");

  // Flush write completes two cycles before the end word
  frag  = new_frag(link, 32'h0000_0703, '0, '0, 4, 1, 1);
  words = frag.build().size();
  @(negedge clk);
  fork
    begin
      direct_event(32'h0000_0703, fixed_opts(4, 1, 1), LINKS'(1) << link);
      end_cycle = cycle - 1;
    end
    begin
      repeat (words - 4) @(negedge clk);
      direct_access(1'b1, REG_CTRL, 32'h1, value, err);
      tb_check(!err, "CTRL.FLUSH write failed");
    end
  join
  tb_check(flush_active && end_cycle == flush_write_cycle + 2, $sformatf(
           "end word at cycle %0d, flush written at %0d", end_cycle, flush_write_cycle));
  repeat (200) @(posedge clk);
  tb_check(flush_active, "flush ended with a record stalled");
  u_rec_sink.ready_pct = 100;
  wait_datapath_out();
  farm_forget();
  u_farm.hold = 1'b0;

  // Counters survive the flush and hold the fragment
  apb_read(REG_LINK_CNT + 16'(64 * link), frags);
  tb_check(frags == 32'd4, $sformatf("link %0d FRAGS reads %0d after the flush, sent 4", link, frags
           ));
  apb_read(REG_LINK_CNT + 16'(64 * ((link + 1) % LINKS)), frags);
  tb_check(frags == 32'd3, $sformatf(
           "link %0d FRAGS reads %0d after the flush, sent 3", (link + 1) % LINKS, frags));

  for (int i = 0; i < 5; i++) send_event(32'h0000_0800 + i, default_opts());
  drain();
  check_quiet_registers();

  // With the outputs idle the datapath reset follows within a few cycles, so
  // a fragment that ended two cycles before the write may be placed or lost
  frag  = new_frag(link, 32'h0000_0805, '0, '0, 4, 1, 1);
  words = frag.build().size();
  @(negedge clk);
  fork
    begin
      direct_event(32'h0000_0805, fixed_opts(4, 1, 1), LINKS'(1) << link);
      end_cycle = cycle - 1;
    end
    begin
      repeat (words) @(negedge clk);
      direct_access(1'b1, REG_CTRL, 32'h1, value, err);
      tb_check(!err, "CTRL.FLUSH write failed");
    end
  join
  tb_check(end_cycle + 2 == flush_write_cycle, $sformatf(
           "end word at cycle %0d, flush written at %0d", end_cycle, flush_write_cycle));
  wait_datapath_out();
  apb_read(REG_LINK_CNT + 16'(64 * link), frags);
  tb_check(model.link_slack[link][LC_FRAGS] == 1, "fragment not taken as placed at the flush edge");
  tb_check(
      frags == 32'd9 || frags == 32'd10, $sformatf(
      "link %0d FRAGS reads %0d after the second flush, sent 9 and one at the edge", link, frags));

  for (int i = 0; i < 5; i++) send_event(32'h0000_0900 + i, default_opts());
  drain();
  check_quiet_registers();
endtask

// ============================================================================
// top_ecr_stale_tags
// ============================================================================

task automatic test_ecr_stale_tags();
  event_opts_t opts;
  logic [LINKS-1:0] mask;
  int unsigned sent;
  opts = default_opts();
  opts.max_data = 2;
  opts.max_status = 1;
  mask = '0;
  mask[0] = 1'b1;
  mask[1%LINKS] = 1'b1;
  reset_block();
  set_links(mask);
  enable_nodes(16, 3);
  u_farm.latency_mean = 30;
  u_farm.latency_dist = LAT_UNIFORM;
  sent = 0;

  // Every slot touched at ECR 0x05
  for (int i = 0; i < CFG.slots; i++) begin
    wait_queue_below(6);
    send_event({8'h05, 24'(i)}, opts, mask);
    sent++;
  end

  // 140 ECRs of ten events
  for (int ecr = 8'h06; ecr <= 8'h91; ecr++) begin
    for (int i = 0; i < 10; i++) begin
      wait_queue_below(6);
      send_event({8'(ecr), 24'(i)}, opts, mask);
      sent++;
    end
  end

  // Every slot touched again at ECR 0x91
  for (int i = 10; i < 10 + CFG.slots; i++) begin
    wait_queue_below(6);
    send_event({8'h91, 24'(i)}, opts, mask);
    sent++;
  end
  drain();
  tb_check(model.records.size() == sent, $sformatf(
           "%0d records of %0d events", model.records.size(), sent));
  foreach (model.records[i]) begin
    if (model.records[i].tout) begin
      model.fail($sformatf("L1ID 0x%08h left with TOUT", model.records[i].l1id));
      break;
    end
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_double_ecr
// ============================================================================

task automatic test_seq_double_ecr();
  event_opts_t opts;
  opts = default_opts();
  opts.max_data = 8;
  opts.skew = 2;
  reset_block();
  enable_nodes(8);
  for (int i = 0; i < 10; i++) send_event(32'h0500_0000 + i, opts);
  wait_links();

  // Two ECRs without a trigger
  for (int i = 0; i < 10; i++) send_event(32'h0700_0000 + i, opts);
  drain();
  tb_check(model.records.size() == 20, $sformatf("%0d records", model.records.size()));
  foreach (model.records[i]) begin
    rec_info_t info;
    info = model.records[i];
    tb_check(!info.tout && info.l1id[23:0] < 10, $sformatf(
             "record 0x%08h tout %0b", info.l1id, info.tout));
    for (int k = 0; k < LINKS; k++) begin
      tb_check(!info.summary[k][ES_EVMM], $sformatf("record 0x%08h link %0d EVMM", info.l1id, k));
    end
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_seq_hold_lowrate
// ============================================================================

task automatic test_seq_hold_lowrate();
  event_opts_t opts;
  logic [LINKS-1:0] mask;
  int unsigned skip_link;
  skip_link = 3 % LINKS;
  opts = default_opts();
  opts.max_data = 8;
  reset_block();
  enable_nodes(8);
  apb_write(REG_TIMEOUT, 32'd4000);

  // One event every 6,000 cycles, one of them skipped on one link
  for (int i = 0; i < 6; i++) begin
    mask = ALL_LINKS;
    if (i == 2) mask[skip_link] = 1'b0;
    send_event(32'h0000_0040 + i, opts, mask);
    repeat (6000) @(posedge clk);
  end
  drain();
  begin
    rec_info_t info;
    tb_check(find_record(32'h42, info) && info.tout && info.missing[skip_link],
             "the skipped event did not time out without its link");
    tb_check(find_record(32'h43, info) && !info.tout && info.present[skip_link],
             "the event after the skip did not leave complete");
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic run_test(string name);
  case (name)
    "top_single_event":      test_single_event();
    "top_link_masked":       test_link_masked();
    "top_empty_then_max":    test_empty_then_max();
    "top_l1id_wrap":         test_l1id_wrap();
    "top_discards":          test_discards();
    "top_errors":            test_errors();
    "top_random_d":          test_random();
    "top_random_r":          test_random();
    "top_reset_mid_traffic": test_reset_mid_traffic();
    "top_flush_mid_record":  test_flush_mid_record();
    "top_flush_frag_end":    test_flush_frag_end();
    "top_ecr_stale_tags":    test_ecr_stale_tags();
    "top_seq_double_ecr":    test_seq_double_ecr();
    "top_seq_hold_lowrate":  test_seq_hold_lowrate();
    "top_robustness":        test_robustness();
    "top_monitor":           test_monitor();
    "top_node_death":        test_node_death();
    "top_force_accept":      test_force_accept();
    "top_vote_sixteen":      test_vote_sixteen();
    default:                 $fatal(1, "tb: no test named %s", name);
  endcase
endtask
