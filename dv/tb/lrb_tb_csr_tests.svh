// ============================================================================
// lrb_tb_csr_tests.svh
// Error log, per-node counter and register map tests
// ============================================================================

import lrb_tb_log_pkg::*;

// ============================================================================
// Register access with wait-state count
// ============================================================================

// Access driven from the falling edge, so its setup phase is in the cycle the
// caller is in. Returns the access-phase cycles, one without wait states.
task automatic timed_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err, output int unsigned waited,
                            input int unsigned limit = 20000);
  direct_apb     = 1'b1;
  direct_psel    = 1'b1;
  direct_penable = 1'b0;
  direct_pwrite  = write;
  direct_paddr   = addr;
  direct_pwdata  = write ? data : '0;
  @(negedge clk);
  direct_penable = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (pready !== 1'b1 && waited < limit);
  rdata = prdata;
  err   = pslverr === 1'b1 || pready !== 1'b1;
  @(negedge clk);
  direct_psel    = 1'b0;
  direct_penable = 1'b0;
  direct_apb     = 1'b0;
  tb_check(waited < limit, $sformatf("no PREADY for the access to 0x%04h in %0d cycles", addr, limit
           ));
endtask

// ============================================================================
// Error log
// ============================================================================

log_entry_t popped[$];
longint unsigned log_checked = 0;
longint unsigned loose_popped = 0;

// L1IDs sent on the loose links, which their unpredicted entries must carry
logic [L1ID_W-1:0] loose_first = '0;
logic [L1ID_W-1:0] loose_last = '0;

// Cycle of the testbench at which TIME read zero
longint time_base = 0;

// TIME counts from the end of the pin reset, so it is read once after each
task automatic calibrate_time();
  logic [31:0] value;
  apb_read(REG_TIME, value);
  time_base = longint'(cycle) - longint'(value);
endtask

function automatic longint stamp_cycle(logic [31:0] stamp);
  return time_base + longint'(stamp);
endfunction

// Cycles that a report may lie before or after the model's cycle: the model
// sees link errors at the end word and record, sweep and node errors when
// their result leaves the block
function automatic bit stamp_plausible(int unsigned code, longint predicted, longint stamp_at);
  longint early;
  longint late;
  case (code_source(
      code, 0
  ))
    SOURCE_ASSEMBLER: begin
      early = 64;
      late  = 4096;
    end
    SOURCE_RECORD, SOURCE_DISPATCH: begin
      early = 4096;
      late  = 16;
    end
    SOURCE_DECIDE: begin
      early = (code >= ERR_FORCED) ? 4096 : 8;
      late  = 64;
    end
    default: begin
      early = 8;
      late  = 256;
    end
  endcase
  return stamp_at + early >= predicted && stamp_at <= predicted + late;
endfunction

// Oldest entry, removed by a write to LOG_POP. An empty log reads zero.
task automatic log_pop(output log_entry_t entry, output bit valid);
  logic [31:0] info;
  logic [31:0] l1id;
  logic [31:0] stamp;
  apb_read(REG_LOG_INFO, info);
  apb_read(REG_LOG_L1ID, l1id);
  apb_read(REG_LOG_TIME, stamp);
  entry.code   = info[7:0];
  entry.link   = info[11:8];
  entry.detail = info[31:16];
  entry.info   = info;
  entry.l1id   = l1id;
  entry.stamp  = stamp;
  entry.cycle  = cycle;
  valid        = info[7:0] != 0;
  if (!valid) begin
    tb_check(info == 0 && l1id == 0 && stamp == 0, $sformatf(
             "empty log reads INFO 0x%08h L1ID 0x%08h TIME 0x%08h", info, l1id, stamp));
    return;
  end
  tb_check(info[15:12] == 0, $sformatf("LOG_INFO 0x%08h has bits 15:12 set", info));
  apb_write(REG_LOG_POP, $urandom);
endtask

// Pops the log until it reads empty, or at most `limit` entries
task automatic log_drain(int unsigned limit = 100000);
  log_entry_t entry;
  bit valid;
  for (int unsigned i = 0; i < limit; i++) begin
    log_pop(entry, valid);
    if (!valid) break;
    popped.push_back(entry);
  end
  expect_reg(REG_LOG_STATUS, 32'd0, '1, "after popping every entry");
endtask

// Prediction that a popped entry fits: the earliest one, or with `nearest`
// the one closest in time, for entries that differ only in time
function automatic int find_entry(log_entry_t entry, longint at, bit nearest);
  int best;
  longint best_distance;
  if (!nearest) return model.log.find(entry);
  best = -1;
  best_distance = 0;
  foreach (model.log.expected[i]) begin
    log_expect_t want;
    longint distance;
    want = model.log.expected[i];
    if ((int'(want.code) != entry.code && int'(want.other_code) != entry.code) ||
        want.link != entry.link || want.l1id != entry.l1id ||
        want.detail != entry.detail) begin
      continue;
    end
    distance = at - longint'(want.cycle);
    if (distance < 0) distance = -distance;
    if (best < 0 || distance < best_distance) begin
      best = i;
      best_distance = distance;
    end
  end
  return best;
endfunction

// Popped entries against the predictions, as a set: each entry takes a
// prediction of the same code, link, L1ID and detail. Entries of one report
// must be adjacent and in code order, each source's reports in time order,
// and no report may wait much longer than one report of every other source.
// With `lossy`, predictions never popped are the entries lost, and their
// number must be `lost`.
task automatic log_compare(string where, bit lossy = 1'b0, longint unsigned lost = 0,
                           bit nearest = 1'b0);
  longint unsigned unpopped;
  longint previous_at[LOG_SOURCES];
  bit report_closed[string];
  string previous_key;
  longint newest;
  foreach (previous_at[i]) previous_at[i] = -1;
  previous_key = "";
  newest = 0;
  foreach (popped[i]) begin
    int index;
    int unsigned source;
    longint at;
    string key;
    log_expect_t want;
    source = code_source(popped[i].code, popped[i].link);
    at     = stamp_cycle(popped[i].stamp);
    key    = $sformatf("%0d/%0d", source, popped[i].stamp);

    // Report order
    if (key != previous_key) begin
      tb_check(!report_closed.exists(key), $sformatf(
               "%s: entry %s belongs to a report whose entries are not adjacent",
               where,
               model.log.entry_text(
                   popped[i]
               )
               ));
      if (previous_key != "") report_closed[previous_key] = 1'b1;
    end else begin
      tb_check(popped[i].code > popped[i-1].code, $sformatf(
               "%s: entry %s follows code 0x%02h in one report",
               where,
               model.log.entry_text(
                   popped[i]
               ),
               popped[i-1].code
               ));
    end
    previous_key = key;
    tb_check(at >= previous_at[source], $sformatf(
             "%s: entry %s is older than the entry before it from source %0d",
             where,
             model.log.entry_text(
                 popped[i]
             ),
             source
             ));
    previous_at[source] = at;
    tb_check(at + 32 * LOG_SOURCES >= newest, $sformatf(
             "%s: entry %s written %0d cycles after a newer one",
             where,
             model.log.entry_text(
                 popped[i]
             ),
             newest - at
             ));
    if (at > newest) newest = at;
    tb_check(at <= longint'(popped[i].cycle), $sformatf(
             "%s: entry %s has a time after it was popped at %0d",
             where,
             model.log.entry_text(
                 popped[i]
             ),
             popped[i].cycle
             ));

    // Content
    index = find_entry(popped[i], at, nearest);
    if (index < 0) begin
      if (model.log.loose_entry(popped[i].code, popped[i].link)) begin
        tb_check(popped[i].l1id - loose_first <= loose_last - loose_first, $sformatf(
                 "%s: entry %s of a link that lost words carries an L1ID never sent",
                 where,
                 model.log.entry_text(
                     popped[i]
                 )
                 ));
        loose_popped++;
        model.log.popped_code[popped[i].code[7:0]]++;
        continue;
      end
      model.fail($sformatf(
                 "%s: log entry %s was not predicted", where, model.log.entry_text(popped[i])));
      continue;
    end
    want = model.log.expected[index];
    model.log.expected.delete(index);
    if (want.choice != 0) model.settle_choice(want.choice, err_code_e'(popped[i].code), "the log");
    model.log.popped_code[popped[i].code[7:0]]++;
    log_checked++;
    tb_check(stamp_plausible(popped[i].code, longint'(want.cycle), at), $sformatf(
             "%s: entry %s written at cycle %0d, the model saw it at %0d",
             where,
             model.log.entry_text(
                 popped[i]
             ),
             at,
             want.cycle
             ));
  end
  unpopped = 0;
  foreach (model.log.expected[i]) begin
    if (!model.log.expected[i].optional && !model.log.loose_entry(
            model.log.expected[i].code, model.log.expected[i].link
        )) begin
      unpopped++;
      if (!lossy) begin
        model.fail($sformatf(
                   "%s: predicted entry %s never popped",
                   where,
                   model.log.expect_text(
                       model.log.expected[i]
                   )
                   ));
      end
    end
  end
  if (lossy) begin
    tb_check(unpopped == lost, $sformatf(
             "%s: %0d predicted entries never popped, LOG_LOST counts %0d", where, unpopped, lost));
  end
  $display("tb: %s: %0d entries popped, %0d matched", where, popped.size(), log_checked);
  model.log.expected.delete();
  popped.delete();
endtask

// ============================================================================
// Per-node counters
// ============================================================================

task automatic check_node_counters(string where, int unsigned nodes = NODES);
  longint unsigned total[NODE_COUNTERS];
  string text;
  foreach (total[c]) total[c] = 0;
  for (int n = 0; n < nodes; n++) begin
    for (int c = 0; c < NODE_COUNTERS; c++) total[c] += model.log.node_counter(n, c);
  end
  text = "";
  foreach (total[c]) text = {text, $sformatf(" %s %0d", node_counter_name(c), total[c])};
  $display("tb: %s: model totals%s", where, text);
  for (int n = 0; n < nodes; n++) begin
    for (int c = 0; c < NODE_COUNTERS; c++) begin
      logic [31:0] value;
      apb_read(node_counter_addr(n, c), value);
      tb_check(u_apb.access_cycles >= 4, $sformatf(
               "%s: read of node %0d counter %s took %0d access cycles, at least four expected",
               where,
               n,
               node_counter_name(
                   c
               ),
               u_apb.access_cycles
               ));
      tb_check(value === model.log.node_counter(n, c), $sformatf(
               "%s: node %0d counter %s reads %0d, model %0d",
               where,
               n,
               node_counter_name(
                   c
               ),
               value,
               model.log.node_counter(
                   n, c
               )
               ));
    end
  end
endtask

// ============================================================================
// top_csr_map
// ============================================================================

// Value of a read-only register right after a pin reset, with the bits that
// are defined
function automatic bit reset_value(logic [15:0] addr, output logic [31:0] value,
                                   output logic [31:0] care);
  care = '1;
  if (addr == REG_STATUS) begin
    value = 32'h4;
    care  = 32'h7;
    return 1'b1;
  end
  if (model.predict_config(addr, value, care)) return 1'b1;
  if (model.predict_quiet(addr, value)) return 1'b1;
  if (model.log.reset_value(addr, value)) return 1'b1;
  return 1'b0;
endfunction

// Registers that a write must not reach blindly: the flush, the revive and
// the log's own side effects
function automatic bit write_avoided(logic [15:0] addr);
  return addr == REG_CTRL || addr == REG_NODE_REVIVE || model.log.has_side_effect(addr);
endfunction

task automatic test_csr_map();
  logic [15:0] mapped[$];
  logic [31:0] value;
  logic [31:0] want;
  logic [31:0] care;
  bit err;
  int unsigned probes;
  reset_block();
  for (int a = 0; a < 32'h1_0000; a += 4) if (model.is_mapped(16'(a))) mapped.push_back(16'(a));
  $display("tb: %0d registers mapped in this build", mapped.size());

  // Reset values of every register
  foreach (mapped[i]) begin
    if (model.log.has_side_effect(mapped[i]) || mapped[i] == REG_NODE_REVIVE) continue;
    u_apb.read(mapped[i], value, err);
    if (reset_value(mapped[i], want, care)) begin
      tb_check((value & care) === (want & care), $sformatf(
               "register 0x%04h reads 0x%08h after reset, expected 0x%08h", mapped[i], value, want
               ));
    end
  end

  // Random data with random strobes; the model checks read-write registers
  // on every read, and read-only ones must keep their reset value
  for (int pass = 0; pass < 2; pass++) begin
    foreach (mapped[i]) begin
      logic [ 3:0] strb;
      logic [31:0] data;
      if (write_avoided(mapped[i]) || mapped[i] == REG_STATUS) continue;
      strb = (pass == 0) ? 4'hF : 4'($urandom);
      data = $urandom;

      // Bits above the TIMEOUT field are kept clear: whether they take part
      // in the saturation is an open question of the specification
      if (mapped[i] == REG_TIMEOUT) data[31:17] = '0;
      u_apb.write(mapped[i], data, strb, err);
      tb_check(u_apb.access_cycles == 1, $sformatf(
               "write to 0x%04h took %0d access cycles", mapped[i], u_apb.access_cycles));
      u_apb.read(mapped[i], value, err);
      if (model.log.is_node_counter(mapped[i])) begin
        tb_check(u_apb.access_cycles >= 4, $sformatf(
                 "read of node counter 0x%04h took %0d access cycles, at least four expected",
                 mapped[i],
                 u_apb.access_cycles
                 ));
      end else begin
        tb_check(u_apb.access_cycles == 2, $sformatf(
                 "read of 0x%04h took %0d access cycles, one wait state expected",
                 mapped[i],
                 u_apb.access_cycles
                 ));
      end
      if (model.rw_mask(mapped[i]) == 0 && reset_value(mapped[i], want, care)) begin
        tb_check((value & care) === (want & care), $sformatf(
                 "read-only register 0x%04h reads 0x%08h after a write of 0x%08h, expected 0x%08h",
                 mapped[i],
                 value,
                 data,
                 want
                 ));
      end
    end
  end

  // CTRL.MODE alone, STATUS write-one-to-clear with nothing to clear, and a
  // revival of a node that is alive
  for (int i = 0; i < 4; i++) begin
    logic [3:0] strb;
    strb = 4'($urandom);
    u_apb.write(REG_CTRL, 32'($urandom) & ~32'h1, strb, err);
    u_apb.read(REG_CTRL, value, err);
  end
  apb_write(REG_CTRL, 32'h0);
  u_apb.write(REG_STATUS, 32'hFFFF_FFFF, 4'hF, err);
  tb_check(!err, "write to STATUS completed with PSLVERR");
  expect_reg(REG_STATUS, 32'h0, 32'h3, "after writing ones");
  u_apb.write(REG_NODE_REVIVE, 32'd5, 4'hF, err);
  tb_check(!err, "write to NODE_REVIVE completed with PSLVERR");
  expect_reg(REG_NODE_STAT + 16'(4 * 5), 32'h0001_0000, '1, "NODE_STAT after reviving a live node");

  // Unmapped and misaligned addresses complete with PSLVERR, which the
  // model checks on every access
  probes = 0;
  for (int a = 0; a < 32'h1_0000; a += 4) begin
    // The request builder window of RoIB-R is checked by its own tests
    if (CFG.robreq && a >= 32'h3000 && a < 32'h4000) continue;
    if (!model.is_mapped(16'(a)) && (a < 32'h0200 || a % 64 == 0 || $urandom_range(63) == 0)) begin
      u_apb.read(16'(a), value, err);
      tb_check(err, $sformatf("read of unmapped 0x%04h completed without PSLVERR", a));
      u_apb.write(16'(a), $urandom, 4'($urandom), err);
      tb_check(err, $sformatf("write to unmapped 0x%04h completed without PSLVERR", a));
      probes++;
    end
  end
  for (int i = 0; i < 64; i++) begin
    logic [15:0] addr;
    addr = mapped[$urandom_range(mapped.size()-1)] + 16'($urandom_range(3, 1));
    u_apb.read(addr, value, err);
    tb_check(err, $sformatf("misaligned read of 0x%04h completed without PSLVERR", addr));
    probes++;
  end
  $display("tb: %0d unmapped or misaligned addresses probed", probes);

  // Read-only registers once more, after every write
  foreach (mapped[i]) begin
    if (model.rw_mask(mapped[i]) != 0 || write_avoided(mapped[i])) continue;
    u_apb.read(mapped[i], value, err);
    if (reset_value(mapped[i], want, care) && mapped[i] != REG_STATUS) begin
      tb_check((value & care) === (want & care), $sformatf(
               "read-only register 0x%04h reads 0x%08h at the end, expected 0x%08h",
               mapped[i],
               value,
               want
               ));
    end
  end
endtask

// ============================================================================
// top_log_codes
// ============================================================================

// One damage kind per event, each on its own link, then the late fragments
task automatic log_receive_errors(logic [L1ID_W-1:0] base);
  int unsigned events_n;
  events_n = 20;
  for (int i = 0; i < events_n; i++) begin
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      link_word_t words[$];
      frag = new_frag(k, base + i, bcid, ttype, 6, 2, 1'b1);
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
        {8'd2, 8'(2 % LINKS)} :   push_job(k, JOB_BAD_HEADER, words, 0);
        {8'd3, 8'(3 % LINKS)} :   push_job(k, JOB_BAD_HEADER, words, 1);
        {8'd4, 8'(4 % LINKS)} :   push_job(k, JOB_BAD_HEADER, words, 2);
        {8'd5, 8'(5 % LINKS)} :   push_job(k, JOB_BAD_HEADER, words, 3);
        {8'd6, 8'(6 % LINKS)} :   push_job(k, JOB_OVERSIZE, words, 3);
        {
          8'd7, 8'(7 % LINKS)
        } : begin
          words[words.size()-3] = words[words.size()-3] + 1;
          push_job(k, JOB_SEND, words);
        end
        {8'd8, 8'(8 % LINKS)} :   push_job(k, JOB_TRUNCATED, words, 9);
        {8'd9, 8'(9 % LINKS)} :   push_job(k, JOB_NO_END, words);
        {8'd11, 8'(10 % LINKS)} : push_job(k, JOB_TRUNCATED, words, 3);
        {8'd13, 8'(11 % LINKS)} : push_job(k, JOB_BAD_HEADER, words, 5);
        {8'd14, 8'(12 % LINKS)} : push_job(k, JOB_BAD_HEADER, words, 4, 32'h4000_0000);
        {8'd16, 8'(13 % LINKS)} : push_job(k, JOB_BAD_HEADER, words, 4, 32'h0000_0004);
        {8'd18, 8'(14 % LINKS)} : push_job(k, JOB_DUPLICATE, words);
        default:                  push_job(k, JOB_SEND, words);
      endcase
    end
    wait_queue_below(8);
  end
  drain();
endtask

// A link enabled again is fresh, and its first fragment in the window is
// placed at its own L1ID, so one for an event already out is late
task automatic log_late_fresh(logic [L1ID_W-1:0] next);
  int unsigned k;
  lrb_frag frag;
  k = 2 % LINKS;
  set_links(ALL_LINKS & ~(LINKS'(1) << k));
  repeat (GRACE) @(posedge clk);
  set_links(ALL_LINKS);
  repeat (GRACE) @(posedge clk);
  frag = new_frag(k, next - 1, 12'h0, 8'h0, 2, 0, 1'b1);
  push_job(k, JOB_SEND, frag.build());
  for (int j = 0; j < LINKS; j++) push_gap(j, 200);
  send_event(next, fixed_opts(6, 2, 1));
  drain();
  tb_check(model.link_count[k][LC_LATE] == 1, "no late fragment on the fresh link");
endtask

// After a flush, a link that has not sent yet has no L. Its first fragment,
// far outside the window that the other links set, waits for a vote that
// never comes and is dropped when the link's next fragment arrives.
task automatic log_window_drop(logic [L1ID_W-1:0] next);
  int unsigned k;
  lrb_frag frag;
  k = 3 % LINKS;
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  send_event(next, fixed_opts(6, 2, 1), ALL_LINKS & ~(LINKS'(1) << k));
  wait_links();
  repeat (200) @(posedge clk);
  frag = new_frag(k, next + 32'h0000_8000, 12'h0, 8'h0, 2, 0, 1'b1);
  push_job(k, JOB_SEND, frag.build());
  for (int j = 0; j < LINKS; j++) push_gap(j, 200);
  send_event(next + 1, fixed_opts(6, 2, 1));
  drain();
  tb_check(model.link_count[k][LC_WINDOW] == 1, "no fragment dropped outside the window");
endtask

// Each discard reason, as in top_discards
task automatic log_decision_errors(logic [L1ID_W-1:0] l1id);
  rec_info_t info;
  logic [DEC_DATA_W-1:0] good;
  dec_word_t word;
  farm_silent();
  send_event(l1id, fixed_opts(4, 1, 1));
  wait_records(model.emitted + 1);
  info = model.records[$];
  good = decision_word(info, 4'b1011);
  word = dec_word_t'(good);
  word.handle = HANDLE_W'(model.issued + 7);
  u_farm.send_decision(word);
  word = dec_word_t'(good);
  word.gen = GEN_W'(1);
  u_farm.send_decision(word);
  word = dec_word_t'(good);
  word.node = NODE_W'(info.node + 1);
  u_farm.send_decision(word);
  u_farm.send_decision(good);
  u_farm.send_decision(good);
  repeat (100) @(posedge clk);
  for (int n = 0; n < NODES; n++) u_farm.mode[n] = NODE_ANSWER;
  drain();
endtask

// Two reassignments away from a silent node, which then dies, and a forced
// accept in force-accept mode
task automatic log_overdue_errors(logic [L1ID_W-1:0] l1id);
  event_opts_t opts;
  opts = fixed_opts(6, 2, 1);
  for (int n = 0; n < NODES; n++) begin
    if (n < 8) apb_write(REG_NODE_CFG + 16'(4 * n), 32'h0);
    u_farm.mode[n] = NODE_ANSWER;
  end
  apb_write(REG_DEC_CTRL, (32'd2 << 16) | (32'd2 << 12) | 32'd2);
  u_farm.latency_mean = 500;
  u_farm.latency_dist = LAT_FIXED;

  // Reassign mode: node 0 takes two records and misses both
  u_farm.mode[0] = NODE_SILENT;
  enable_nodes(1, 4, 0);
  for (int i = 0; i < 2; i++) send_event(l1id + i, opts);
  wait_records(model.emitted + 2);
  enable_nodes(2, 3, 1);
  wait_entries_free(6 * DEC_UNIT);
  drain();
  tb_check(!model.node_alive[0], "node 0 not declared dead after two misses");

  // Force-accept mode: node 3 takes one record and misses it
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  apb_write(REG_NODE_CFG + 16'(4 * 1), 32'h0);
  apb_write(REG_NODE_CFG + 16'(4 * 2), 32'h0);
  u_farm.mode[3] = NODE_SILENT;
  enable_nodes(1, 3, 3);
  send_event(l1id + 2, opts);
  wait_records(model.emitted + 1);
  enable_nodes(2, 3, 1);
  wait_entries_free(6 * DEC_UNIT);
  drain();
  apb_write(REG_CTRL, 32'd0);
  apb_write(REG_DEC_CTRL,
            (32'(RST_DEAD_MISSES) << 16) | (32'(RST_MAX_REASSIGN) << 12) | 32'(RST_OVERDUE));
  u_farm.mode[3] = NODE_ANSWER;
  tb_check(count_overdue(1'b0) == 2 && count_overdue(1'b1) == 1, $sformatf(
           "%0d reassignments and %0d forced accepts, expected 2 and 1",
           count_overdue(
               1'b0
           ),
           count_overdue(
               1'b1
           )
           ));
endtask

// Every kind the model predicts must be popped at least once
task automatic check_codes_seen(err_code_e codes[$]);
  foreach (codes[i]) begin
    tb_check(model.log.popped_code[codes[i]] > 0, $sformatf(
             "no log entry of code %s was popped", codes[i].name()));
  end
endtask

task automatic test_log_codes();
  reset_block();
  order_reset();
  calibrate_time();
  enable_nodes(8);
  apb_write(REG_TIMEOUT, 32'd3000);

  log_receive_errors(32'h0000_0300);
  log_drain();
  log_order("receive and assembly errors");
  log_compare("receive and assembly errors");

  log_late_fresh(32'h0000_0314);
  log_drain();
  log_order("late fragment");
  log_compare("late fragment");

  log_window_drop(32'h0500_0100);
  log_drain();
  log_order("window drop");
  log_compare("window drop");

  log_decision_errors(32'h0500_0102);
  log_drain();
  log_order("decision discards");
  log_compare("decision discards");

  log_overdue_errors(32'h0500_0103);
  log_drain();
  log_order("overdue events");
  log_compare("overdue events");

  check_codes_seen('{ERR_GARBAGE, ERR_SHORT, ERR_MARKER, ERR_HDR_SIZE, ERR_VERSION, ERR_SRC_ID,
                   ERR_COUNT, ERR_TRUNCATED, ERR_GARBAGE_BEFORE, ERR_OVERSIZE, ERR_DOFL_STATUS,
                   ERR_EVMM, ERR_DUPLICATE, ERR_LATE, ERR_WINDOW, ERR_TOUT, ERR_BCMM,
                   ERR_DEC_UNKNOWN, ERR_DEC_STALE, ERR_DEC_DUPLICATE, ERR_DEC_WRONG_NODE,
                   ERR_FORCED, ERR_REASSIGNED, ERR_NODE_DEAD});
  log_fifo_overflow(32'h0500_0106);
endtask

// Words of a fragment cut by a full link FIFO: the entries of link 0 that
// the model cannot predict are accepted, and the FIFO codes must be among them
task automatic log_fifo_overflow(logic [L1ID_W-1:0] first);
  model.log.loose_links = 1;
  loose_first = first;
  loose_last = first + CFG.slots + 51;
  fifo_overflow(first);
  log_drain();
  log_order("FIFO overrun");
  log_compare("FIFO overrun");
  $display("tb: %0d entries of the overrun link accepted unpredicted", loose_popped);
  check_codes_seen('{ERR_FIFO_FULL, ERR_FIFO_OVF});
endtask

// ============================================================================
// top_log_page_dofl
// ============================================================================

// With the record stream stalled, 127 maximum events leave 64 of the 8,192
// pages free, and link 0 alone then sends maximum fragments of four pages
// each. The record builder may have freed a few pages of the stalled record,
// so the fragments around the 16th are allowed either way.
task automatic test_log_page_dofl();
  logic [L1ID_W-1:0] l1id;
  int unsigned full_events;
  int unsigned extra;
  int unsigned pages_per_event;
  int unsigned pages_free;
  logic [31:0] value;
  pages_per_event = 4 * LINKS;
  full_events = (CFG.pages - 64) / pages_per_event;
  pages_free = CFG.pages - full_events * pages_per_event;
  extra = pages_free / 4 + 8;
  l1id = 32'h0600_0000;
  reset_block();
  calibrate_time();
  enable_nodes(4);
  apb_write(REG_RESERVE, 32'd8 << 16);
  apb_write(REG_PAGE_MARKS, 32'h0);
  apb_write(REG_SLOT_MARKS, 32'h01FF_01FF);
  u_rec_sink.ready_pct = 0;

  for (int i = 0; i < full_events; i++) begin
    wait_queue_below(4);
    send_event(l1id + i, fixed_opts(50, 0, 1));
  end
  wait_links();
  repeat (500) @(posedge clk);
  apb_read(REG_FREE_PAGES, value);
  $display("tb: %0d pages free after %0d maximum events", value, full_events);

  // Link 0 alone, so each fragment closes its own event
  set_links(1);
  model.loose_mode  = 1'b1;
  model.loose_links = 1;
  for (int c = 0; c < LINK_COUNTERS; c++) skip_counter[0][c] = 1'b1;
  for (int i = 0; i < extra; i++) begin
    lrb_frag frag;
    logic [L1ID_W-1:0] id;
    id   = l1id + full_events + i;
    frag = new_frag(0, id, BCID_W'($urandom), TTYPE_W'($urandom), 50, 0, 1'b1);
    push_job(0, JOB_SEND, frag.build());
    wait_links();
    if (4 * (i + 1) > pages_free) begin
      model.log.add(ERR_DOFL, 0, id, '0, cycle, 4 * (i + 1) <= pages_free + 16);
    end
  end
  repeat (500) @(posedge clk);
  u_rec_sink.ready_pct = 100;
  drain();

  // Loose events do not hold up the drain, so every event is waited for here
  wait_records(full_events + extra, 200000);
  drain();
  tb_check(model.emitted == full_events + extra, $sformatf(
           "%0d records after page exhaustion, %0d events sent", model.emitted, full_events + extra
           ));
  expect_reg(REG_SLOTS_USED, 32'd0, '1, "after page exhaustion");
  log_drain();
  log_compare("page exhaustion");
  check_codes_seen('{ERR_DOFL});
  set_links(ALL_LINKS);
  expect_reg(REG_FREE_PAGES, 32'(CFG.pages), '1, "after the records left");
endtask

// ============================================================================
// top_log_overflow
// ============================================================================

// The same words on every link from the next edge, ignoring XOFF
task automatic direct_all(link_word_t words[$]);
  direct_sel = '1;
  foreach (words[i]) begin
    for (int k = 0; k < LINKS; k++) begin
      direct_data[k]  = words[i][WORD_W-1:0];
      direct_ctrl[k]  = words[i][CTRL_BIT];
      direct_valid[k] = 1'b1;
    end
    @(negedge clk);
  end
  direct_valid = '0;
  direct_ctrl  = '0;
  direct_sel   = '0;
endtask

// One garbage word, then a fragment of three stored words
function automatic link_word_q_t garbage_then_short();
  link_word_q_t words;
  words.push_back(data_word(32'h0BAD_0000 | 32'($urandom_range(16'hFFFF))));
  words.push_back(ctrl_word(model.reg_value(REG_START_WORD)));
  repeat (3) words.push_back(data_word($urandom));
  words.push_back(ctrl_word(model.reg_value(REG_END_WORD)));
  return words;
endfunction

task automatic read_log_counts(output logic [31:0] entries, output logic [31:0] lost);
  apb_read(REG_LOG_STATUS, entries);
  apb_read(REG_LOG_LOST, lost);
endtask

// Unknown-handle decision, logged by the decision table alone
task automatic unknown_decision(logic [L1ID_W-1:0] l1id);
  dec_word_t word;
  word = '0;
  word.l1id = l1id;
  word.handle = HANDLE_W'(CFG.handles - 1);
  word.node = NODE_W'($urandom_range(NODES - 1));
  u_farm.send_decision(word);
  repeat (64) @(posedge clk);
endtask

task automatic test_log_overflow();
  logic [31:0] entries;
  logic [31:0] lost;
  logic [31:0] lost_before;
  longint unsigned full_cycle;
  longint unsigned predicted_before;
  int unsigned short_kept[LINKS];
  bit range_broken;
  reset_block();
  order_reset();
  calibrate_time();
  enable_nodes(4);
  u_farm.latency_mean = 100;

  // Every link reports garbage in one cycle, then a short fragment. The
  // sixteen garbage reports are written in link order from source 0, and a
  // short report that finds its link's garbage still held is lost whole.
  @(negedge clk);
  direct_all(garbage_then_short());
  repeat (200) @(posedge clk);
  read_log_counts(entries, lost);
  tb_check(entries + lost == model.log.predicted, $sformatf(
           "one burst: %0d entries and %0d lost, %0d predicted", entries, lost, model.log.predicted
           ));
  log_drain();
  foreach (short_kept[k]) short_kept[k] = 0;
  for (int i = 0; i < popped.size(); i++) begin
    if (i < LINKS) begin
      tb_check(
          popped[i].code == ERR_GARBAGE && popped[i].link == i && popped[i].stamp ==
               popped[0].stamp,
          $sformatf(
          "entry %0d of the burst is %s, expected GARBAGE of link %0d with the time of the first",
          i,
          model.log.entry_text(
              popped[i]
          ),
          i
          ));
    end else if (popped[i].code == ERR_SHORT && popped[i].link < LINKS) begin
      short_kept[popped[i].link]++;
    end
  end
  range_broken = 1'b0;
  for (int k = 1; k < LINKS; k++) if (short_kept[k] > short_kept[k-1]) range_broken = 1'b1;
  tb_check(!range_broken, "a short report was kept on a link above one whose report was lost");
  $display("tb: one burst: %0d entries written, %0d lost", entries, lost);
  log_order("one burst");
  log_compare("one burst", 1'b1, lost);

  // Many bursts: the log fills and keeps its oldest entries
  lost_before = lost;
  predicted_before = model.log.predicted;
  full_cycle = 0;
  fork
    begin
      @(negedge clk);
      for (int i = 0; i < 100; i++) direct_all(garbage_then_short());
    end
    begin
      do begin
        apb_read(REG_LOG_STATUS, entries);
      end while (entries < LOG_DEPTH && cycle < dp_release_cycle + 100000);
      full_cycle = cycle;
    end
  join
  repeat (200) @(posedge clk);
  read_log_counts(entries, lost);
  tb_check(entries == LOG_DEPTH, $sformatf("%0d entries after the bursts", entries));
  tb_check(entries + (lost - lost_before) == model.log.predicted - predicted_before, $sformatf(
           "bursts: %0d entries and %0d lost, %0d predicted",
           entries,
           lost - lost_before,
           model.log.predicted - predicted_before
           ));

  // Errors with the log full: the units go on, and each entry is lost
  for (int i = 0; i < 8; i++) send_event(32'h0000_0020 + i, fixed_opts(4, 1, 1));
  drain();
  unknown_decision(32'hDEC0_0001);
  read_log_counts(entries, lost);
  tb_check(
      entries == LOG_DEPTH &&
               lost - lost_before == model.log.predicted - predicted_before - LOG_DEPTH,
      $sformatf("full log: %0d entries and %0d lost after one more error", entries, lost));

  // One entry popped makes room for exactly one more
  begin
    log_entry_t entry;
    bit valid;
    log_pop(entry, valid);
    popped.push_back(entry);
  end
  unknown_decision(32'hDEC0_0002);
  unknown_decision(32'hDEC0_0003);
  read_log_counts(entries, lost);
  tb_check(entries == LOG_DEPTH, $sformatf("%0d entries after one pop and two errors", entries));
  log_drain();
  tb_check(
      popped.size() == LOG_DEPTH + 1 && popped[$].code == ERR_DEC_UNKNOWN &&
           popped[$].l1id == 32'hDEC0_0002,
      $sformatf(
      "last entry of the full log is %s, expected the unknown decision 0xDEC00002",
      model.log.entry_text(
          popped[$]
      )
      ));
  foreach (popped[i]) begin
    if (full_cycle != 0) begin
      tb_check(i == LOG_DEPTH || stamp_cycle(popped[i].stamp) <= longint'(full_cycle), $sformatf(
               "entry %s written after the log read full at cycle %0d",
               model.log.entry_text(
                   popped[i]
               ),
               full_cycle
               ));
    end
  end
  apb_read(REG_LOG_LOST, lost);
  log_compare("full log", 1'b1, lost - lost_before, 1'b1);
endtask

// ============================================================================
// top_log_reset_flush
// ============================================================================

task automatic log_some_errors(logic [L1ID_W-1:0] l1id);
  lrb_frag frag;
  send_event(l1id, fixed_opts(4, 1, 1));
  wait_links();
  for (int k = 0; k < 4; k++) push_plain(k, JOB_GARBAGE, 2);

  // A run of garbage with idle cycles inside it is still one run
  push_gap(0, 5);
  push_plain(0, JOB_GARBAGE, 2);
  for (int k = 0; k < LINKS; k++) begin
    frag = new_frag(k, l1id + 1, 12'h5, 8'h1, 4, 1, 1'b1);
    if (k == 5 % LINKS) push_job(k, JOB_BAD_HEADER, frag.build(), 0);
    else push_job(k, JOB_SEND, frag.build());
  end
  drain();
endtask

task automatic test_log_reset_flush();
  logic [31:0] value;
  logic [31:0] entries;
  logic [31:0] lost;
  logic [31:0] time_before;
  log_entry_t oldest;
  int unsigned waited;
  bit err;
  bit valid;
  reset_block();
  calibrate_time();
  enable_nodes(4);
  u_farm.latency_mean = 100;

  // Log partly popped before the flush
  log_some_errors(32'h0000_0040);
  for (int i = 0; i < 2; i++) begin
    log_pop(oldest, valid);
    popped.push_back(oldest);
  end
  read_log_counts(entries, lost);
  tb_check(entries > 0 && lost == 0, $sformatf(
           "%0d entries and %0d lost before the flush", entries, lost));
  apb_read(REG_LOG_INFO, oldest.info);
  apb_read(REG_LOG_L1ID, oldest.l1id);
  apb_read(REG_LOG_TIME, oldest.stamp);
  oldest.code   = oldest.info[7:0];
  oldest.link   = oldest.info[11:8];
  oldest.detail = oldest.info[31:16];
  oldest.cycle  = cycle;
  apb_read(REG_TIME, time_before);

  // Flush alone, then a pop in the first cycle after it
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  timed_access(1'b1, REG_LOG_POP, $urandom, value, err, waited);
  tb_check(!err && waited == 1, $sformatf(
           "LOG_POP in the first cycle after the flush: PSLVERR %0b, %0d access cycles", err, waited
           ));
  popped.push_back(oldest);
  expect_reg(REG_LOG_STATUS, entries - 1, '1, "after the flush and one pop");
  expect_reg(REG_LOG_LOST, 32'd0, '1, "after the flush");
  apb_read(REG_TIME, value);
  tb_check(value > time_before, $sformatf(
           "TIME went from %0d to %0d over the flush", time_before, value));

  // The last header is zero after the flush
  push_plain(2 % LINKS, JOB_GARBAGE, 1);
  wait_links();
  repeat (32) @(posedge clk);
  log_drain();
  log_compare("flush");

  // Pin reset alone with entries left, then a read in the first cycle after it
  log_some_errors(32'h0000_0050);
  read_log_counts(entries, lost);
  tb_check(entries > 0, "no entry left before the pin reset");
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  timed_access(1'b0, REG_LOG_STATUS, '0, value, err, waited);
  tb_check(!err && value == 0, $sformatf(
           "LOG_STATUS in the first cycle after the pin reset reads %0d, PSLVERR %0b", value, err));
  tb_check(waited >= 2, $sformatf(
           "access right after the pin reset took %0d cycles, the registers leave reset after two",
           waited
           ));
  timed_access(1'b1, REG_LOG_POP, $urandom, value, err, waited);
  tb_check(!err, "LOG_POP with the log empty completed with PSLVERR");
  expect_reg(REG_LOG_LOST, 32'd0, '1, "after the pin reset");
  expect_reg(REG_LOG_INFO, 32'd0, '1, "after the pin reset");
  apb_read(REG_TIME, value);
  tb_check(value < 1000, $sformatf("TIME reads %0d soon after the pin reset", value));
  while (model.in_reset) @(posedge clk);
  calibrate_time();

  // Logging goes on after the pin reset
  enable_nodes(4);
  log_some_errors(32'h0000_0060);
  log_drain();
  log_compare("pin reset");
endtask

// ============================================================================
// top_node_counters
// ============================================================================

// One node per cycle in each counter group
function automatic int unsigned node_clear_cycles();
  return NODES;
endfunction

// Nodes that never answer, answer with another node or generation, or
// answer twice, so every per-node counter moves
task automatic test_node_counters();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  int unsigned events_n;
  int unsigned unknown_sent;
  events_n = 300;
  void'($value$plusargs("events=%d", events_n));
  opts = default_opts();
  opts.max_data = 8;
  opts.skew = 4;
  reset_block();

  // Reassign mode, overdue after two units, one reassignment, dead after
  // two misses. Long answers spread the records over every node.
  apb_write(REG_DEC_CTRL, (32'd2 << 16) | (32'd1 << 12) | 32'd2);
  u_farm.latency_mean = 1000 + $urandom_range(1000);
  u_farm.latency_dist = LAT_EXP;
  u_farm.mode[1] = NODE_SILENT;
  u_farm.mode[6] = NODE_SILENT;
  u_farm.mode[9] = NODE_WRONG_NODE;
  u_farm.mode[12] = NODE_WRONG_GEN;
  u_farm.mode[3] = NODE_TWICE;
  u_rec_sink.ready_pct = 70 + $urandom_range(30);
  u_dec_sink.ready_pct = 50 + $urandom_range(50);
  for (int n = 0; n < 16; n++) enable_nodes(1, 2 + $urandom_range(3), n, 1 + $urandom_range(3));

  // Random traffic, with decisions of unknown handles now and then
  l1id = {8'($urandom), 24'($urandom_range(1000))};
  unknown_sent = 0;
  for (int i = 0; i < events_n; i++) begin
    wait_queue_below(6);
    send_event(l1id + i, opts);
    if (i % 50 == 25) begin
      dec_word_t word;
      word = '0;
      word.l1id = $urandom;
      word.handle = HANDLE_W'(CFG.handles - 1 - unknown_sent);
      word.node = NODE_W'($urandom_range(NODES - 1));
      u_farm.send_decision(word);
      unknown_sent++;
    end
  end
  wait_entries_free(12 * DEC_UNIT);
  drain();

  // Force-accept mode with one silent node left enabled, then every dead
  // node revived and answering
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  for (int n = 0; n < 16; n++) if (n != 2) apb_write(REG_NODE_CFG + 16'(4 * n), 32'h0);
  u_farm.mode[2] = NODE_SILENT;
  for (int i = 0; i < 2; i++) send_event(l1id + events_n + i, opts);
  wait_records(model.emitted + 2);
  wait_entries_free(6 * DEC_UNIT);
  apb_write(REG_CTRL, 32'd0);
  for (int n = 0; n < 16; n++) begin
    u_farm.mode[n] = NODE_ANSWER;
    if (!model.node_alive[n]) apb_write(REG_NODE_REVIVE, 32'(n));
  end
  enable_nodes(16, 3);
  for (int i = 2; i < 40; i++) begin
    wait_queue_below(6);
    send_event(l1id + events_n + i, opts);
  end
  drain();
  $display("tb: %0d records, %0d reassignments, %0d forced accepts", model.emitted, count_overdue(
           1'b0), count_overdue(1'b1));
  tb_check(count_overdue(1'b0) > 0 && count_overdue(1'b1) > 0,
           "no reassignment or no forced accept in the run");
  for (int n = 0; n < NODES; n++) begin
    if (model.log.node_counter(n, NC_MISSES) >= 2)
      $display("tb: node %0d missed %0d times", n, model.log.node_counter(n, NC_MISSES));
  end

  // Every counter of every node
  check_node_counters("after random traffic");
  check_quiet_registers(1'b1);
  node_counter_burst(l1id + events_n + 40);
endtask

// One node takes every record and answers each twice at once, so its
// counters are updated in consecutive cycles and several in one cycle.
// Reads under this traffic must lie between the model's counts before and
// after the read, give or take the records and decisions still in flight.
task automatic node_counter_burst(logic [L1ID_W-1:0] first);
  int unsigned node;
  int unsigned reads;
  node  = 5;
  reads = 0;
  for (int n = 0; n < 16; n++) apb_write(REG_NODE_CFG + 16'(4 * n), 32'h0);
  enable_nodes(1, 200, node);
  u_farm.mode[node]    = NODE_TWICE;
  u_farm.latency_mean  = 10;
  u_farm.latency_dist  = LAT_UNIFORM;
  u_rec_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;
  fork
    for (int i = 0; i < 200; i++) begin
      wait_queue_below(4);
      send_event(first + i, fixed_opts(0, 0, 1));
    end
    while (links_busy()) begin
      longint unsigned records_before;
      longint unsigned forwarded_before;
      logic [31:0] value;
      records_before = model.log.node_counter(node, NC_RECORDS);
      apb_read(node_counter_addr(node, NC_RECORDS), value);
      tb_check(value + 4 >= records_before && value <= model.log.node_counter(node, NC_RECORDS) + 4,
               $sformatf(
               "RECORDS of node %0d reads %0d under traffic, model %0d to %0d",
               node,
               value,
               records_before,
               model.log.node_counter(
                   node, NC_RECORDS
               )
               ));
      reads += 2;
      forwarded_before = model.log.node_counter(node, NC_FORWARDED);
      apb_read(node_counter_addr(node, NC_FORWARDED), value);
      tb_check(value + 4 >= forwarded_before && value <= model.log.node_counter(node, NC_FORWARDED
               ) + 4, $sformatf(
               "FORWARDED of node %0d reads %0d under traffic, model %0d to %0d",
               node,
               value,
               forwarded_before,
               model.log.node_counter(
                   node, NC_FORWARDED
               )
               ));
    end
  join
  $display("tb: %0d counter reads under traffic", reads);
  tb_check(reads >= 20, $sformatf("only %0d counter reads under traffic", reads));
  drain();
  u_farm.mode[node] = NODE_ANSWER;
  check_node_counters("after one node took every record", 16);
endtask

// ============================================================================
// top_node_clear
// ============================================================================

// Some records and decisions on the first nodes, so the counters are not zero
task automatic node_traffic(logic [L1ID_W-1:0] first, int unsigned count);
  enable_nodes(4);
  u_farm.latency_mean = 100;
  for (int i = 0; i < count; i++) begin
    wait_queue_below(4);
    send_event(first + i, fixed_opts(4, 1, 1));
  end
  drain();
  tb_check(model.log.node_counter(0, NC_RECORDS) > 0, "no record counted on node 0");
endtask

// Counter read started in the caller's cycle: PREADY must stay low until the
// clearing pass ends, and the counter must then read zero
task automatic read_during_clear(int unsigned node, int unsigned counter, string where,
                                 output int unsigned waited);
  logic [31:0] value;
  bit err;
  timed_access(1'b0, node_counter_addr(node, counter), '0, value, err, waited);
  tb_check(!err, $sformatf("%s: counter read completed with PSLVERR", where));
  tb_check(value === model.log.node_counter(node, counter), $sformatf(
           "%s: node %0d counter %s reads %0d, model %0d",
           where,
           node,
           node_counter_name(
               counter
           ),
           value,
           model.log.node_counter(
               node, counter
           )
           ));
  $display("tb: %s: node %0d counter %s read took %0d cycles", where, node, node_counter_name(
           counter), waited);
endtask

task automatic test_node_clear();
  int unsigned waited;
  int unsigned node;
  int unsigned first_wait;
  reset_block();
  node_traffic(32'h0000_0100, 12);
  check_node_counters("before the reset", 8);

  // Pin reset, then a counter read set up in the first cycle after it
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  read_during_clear(0, NC_RECORDS, "first cycle after the pin reset", first_wait);
  tb_check(first_wait >= node_clear_cycles(), $sformatf(
           "read after the pin reset took %0d cycles, the clearing pass %0d",
           first_wait,
           node_clear_cycles()
           ));
  check_node_counters("after the pin reset");

  // Flush, then a read of the last node in the first cycle after it
  while (model.in_reset) @(posedge clk);
  node_traffic(32'h0000_0200, 12);
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  read_during_clear(NODES - 1, NC_FORWARDED, "first cycle after the flush", first_wait);
  tb_check(
      first_wait >= node_clear_cycles(), $sformatf(
      "read after the flush took %0d cycles, the clearing pass %0d", first_wait, node_clear_cycles()
      ));
  check_node_counters("after the flush");

  // Flush again, then a read started part way through the pass
  node_traffic(32'h0000_0300, 12);
  apb_write(REG_CTRL, 32'h1);
  wait_datapath_out();
  repeat (node_clear_cycles() / 2) @(negedge clk);
  node = $urandom_range(NODES - 1);
  read_during_clear(node, NC_RECORDS, "half way through the pass", waited);
  tb_check(waited < first_wait && waited + 8 >= first_wait - node_clear_cycles() / 2, $sformatf(
           "read half way through the pass took %0d cycles, %0d from its start", waited, first_wait
           ));
  check_node_counters("after the second flush");

  // Traffic counts again from zero
  node_traffic(32'h0000_0400, 6);
  check_node_counters("after traffic", 8);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_id_revision
// ============================================================================

function automatic void check_id(logic [31:0] value, string where);
  tb_check(value[31:8] === ID_BLOCK, $sformatf(
           "ID BLOCK %s reads 0x%06h, expected 0x%06h", where, value[31:8], ID_BLOCK));
  tb_check(value[7:4] === ID_MAJOR, $sformatf(
           "ID MAJOR %s reads %0d, expected %0d", where, value[7:4], ID_MAJOR));
  tb_check(value[3:0] === ID_MINOR, $sformatf(
           "ID MINOR %s reads %0d, expected %0d", where, value[3:0], ID_MINOR));
endfunction

task automatic test_id_revision();
  logic [31:0] value;
  int unsigned waited;
  bit err;
  reset_block();
  u_apb.read(REG_ID, value, err);
  tb_check(!err, "read of ID completed with PSLVERR");
  check_id(value, "after reset");
  $display("tb: ID 0x%08h, block %s, release %0d.%0d", value, value[31:8], value[7:4], value[3:0]);

  // Writes are ignored
  u_apb.write(REG_ID, ~value, 4'hF, err);
  tb_check(!err, "write to ID completed with PSLVERR");
  u_apb.read(REG_ID, value, err);
  check_id(value, "after a write");

  // Pin reset alone, then a read set up in the first cycle after it
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  timed_access(1'b0, REG_ID, '0, value, err, waited);
  tb_check(!err, "ID read in the first cycle after the pin reset completed with PSLVERR");
  tb_check(waited >= 2, $sformatf(
           "ID read right after the pin reset took %0d cycles, the registers leave reset after two",
           waited
           ));
  check_id(value, "in the first cycle after the pin reset");
  while (model.in_reset) @(posedge clk);

  // Flush, read while the datapath is in reset and in the first cycle after
  apb_write(REG_CTRL, 32'h1);
  u_apb.read(REG_ID, value, err);
  tb_check(!err, "ID read during the flush completed with PSLVERR");
  check_id(value, "during the flush");
  wait_datapath_out();
  timed_access(1'b0, REG_ID, '0, value, err, waited);
  tb_check(!err && waited == 2, $sformatf(
           "ID read in the first cycle after the flush: PSLVERR %0b, %0d access cycles", err, waited
           ));
  check_id(value, "in the first cycle after the flush");
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_csr_test(string name);
  return name inside {"top_csr_map", "top_csr_map_r", "top_log_codes", "top_log_page_dofl",
                      "top_log_overflow", "top_node_counters", "top_node_clear",
                      "top_log_reset_flush", "top_id_revision", "top_id_revision_r"};
endfunction

task automatic run_csr_test(string name);
  u_apb.ready_limit = 20000;
  case (name)
    "top_csr_map":         test_csr_map();
    "top_csr_map_r":       test_csr_map();
    "top_log_codes":       test_log_codes();
    "top_log_page_dofl":   test_log_page_dofl();
    "top_log_overflow":    test_log_overflow();
    "top_node_counters":   test_node_counters();
    "top_node_clear":      test_node_clear();
    "top_log_reset_flush": test_log_reset_flush();
    "top_id_revision":     test_id_revision();
    "top_id_revision_r":   test_id_revision();
    default:               $fatal(1, "tb: no test named %s", name);
  endcase
endtask
