// ============================================================================
// lrb_tb_decide_tests.svh
// Decision table under full load and flush
// ============================================================================

// ============================================================================
// top_sweep_force_all_overdue
// ============================================================================

// As top_sweep_all_overdue, in force-accept mode. Every node is silent and
// dies at its first miss, and a forced accept needs no candidates, so the
// retries take every third table cycle while the sweep is timed.
task automatic test_sweep_force_all_overdue();
  logic [31:0] value;
  longint unsigned start;
  int unsigned alive;
  reset_block();
  set_links(LINKS'(2'b11));
  farm_silent();

  // Force-accept mode, overdue after 40 units while the table fills, dead
  // at the first miss
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  apb_write(REG_DEC_CTRL, (32'd1 << 16) | (32'd2 << 12) | 32'd40);
  enable_nodes(NODES, CFG.handles / NODES);
  send_small_events(CFG.handles, 32'h0530_0000, 8'h54);
  wait_records(CFG.handles, 40 * CFG.handles);
  apb_read(REG_DEC_USED, value);
  tb_check(value == CFG.handles, $sformatf(
           "%0d decision entries in use, expected %0d", value, CFG.handles));
  repeat (DEC_UNIT) @(posedge clk);

  // Every entry overdue from here
  sweep_starts.delete();
  sweep_timing = 1'b1;
  start = cycle;
  apb_write(REG_DEC_CTRL, (32'd1 << 16) | (32'd2 << 12) | 32'd1);
  wait_entries_free(16 * CFG.handles);
  sweep_timing = 1'b0;
  $display("tb: %0d entries forced in %0d cycles", count_overdue(1'b1), cycle - start);
  drain();
  check_sweep_passes("every entry overdue, force-accept mode", 2);
  tb_check(count_overdue(1'b1) == CFG.handles, $sformatf(
           "%0d forced accepts, expected %0d", count_overdue(1'b1), CFG.handles));
  tb_check(count_overdue(1'b0) == 0, $sformatf(
           "%0d reassignments in force-accept mode", count_overdue(1'b0)));
  alive = 0;
  for (int n = 0; n < NODES; n++) if (model.node_alive[n]) alive++;
  tb_check(alive == 0, $sformatf("%0d nodes alive after their forced accepts", alive));
  check_quiet_registers(1'b1);
endtask

// ============================================================================
// top_fwd_handle_reuse
// ============================================================================

// Events beyond twice the table, so that every handle of the first round
// is freed while records still wait
localparam int unsigned REUSE_EXTRA = 1024;

// Node latency above the time to fill the table (picks at most once every
// 22 cycles at full size, section 7.2), so the table fills before the first
// answer and every freed handle goes to a waiting record, whatever order the
// free list keeps
localparam int unsigned REUSE_LATENCY = 400_000;

// Short events on two links at full rate into a table kept full. Every
// handle is issued at least twice, as seen in the handle field of the
// record headers, and every decision is checked by the model.
task automatic test_fwd_handle_reuse(string name);
  int unsigned events_n;
  int unsigned issues[];
  int unsigned fewest;
  int unsigned fewest_handle;
  int unsigned in_use;
  int unsigned full_seen;
  bit full_now;
  events_n = 2 * CFG.handles + REUSE_EXTRA;
  void'($value$plusargs("events=%d", events_n));
  load_setup(1'b0);
  set_links(LINKS'(2'b11));
  u_farm.latency_dist = LAT_FIXED;
  u_farm.latency_min = 0;
  u_farm.latency_mean = REUSE_LATENCY;

  // Traffic, with the table filling counted as it happens
  full_seen = 0;
  full_now = 1'b0;
  fork
    send_small_events(events_n, 32'h0C00_0000, 8'h5C);
    while (model.emitted < events_n) begin
      repeat (16) @(posedge clk);
      in_use = model.entries_in_use();
      if (in_use > fwd_in_use_max) fwd_in_use_max = in_use;
      if (in_use == CFG.handles && !full_now) full_seen++;
      full_now = in_use == CFG.handles;
    end
  join
  wait_records(events_n, 200000);
  drain(2 * REUSE_LATENCY);
  fwd_watch = 1'b0;
  fwd_figures(name);
  fwd_check_decisions(events_n);
  tb_check(fwd_in_use_max == CFG.handles, $sformatf(
           "at most %0d decision entries in use, the test needs the full table of %0d",
           fwd_in_use_max,
           CFG.handles
           ));

  // Issues per handle from the record headers
  issues = new[CFG.handles];
  foreach (issues[h]) issues[h] = 0;
  foreach (model.records[i]) begin
    if (model.records[i].handle < CFG.handles) issues[model.records[i].handle]++;
  end
  fewest = issues[0];
  fewest_handle = 0;
  foreach (issues[h]) begin
    if (issues[h] < fewest) begin
      fewest = issues[h];
      fewest_handle = h;
    end
  end
  $display("tb: table full %0d times, every handle issued at least %0d times (handle %0d)",
           full_seen, fewest, fewest_handle);
  $display("LRB-FIGURE %s.fewest_issues %0d", name, fewest);
  tb_check(fewest >= 2, $sformatf(
           "handle %0d issued %0d times in %0d records, at least 2 expected",
           fewest_handle,
           fewest,
           model.records.size()
           ));
  check_quiet_registers();
endtask

// ============================================================================
// top_flush_dec_stage
// ============================================================================

// Output FIFO beats that the table fills before it leaves decisions in the
// input stage, and the stage depth
localparam int unsigned STAGE_FIFO_BEATS = 6;
localparam int unsigned STAGE_DEPTH = 2;

longint unsigned stage_out_beats = 0;

always @(posedge clk) begin
  if (dec_out_tvalid === 1'b1 && dec_out_tready === 1'b1) stage_out_beats++;
end

// Block counters of the decision input against the model
task automatic check_decision_counters(string where);
  int unsigned index[5];
  index = '{BC_DEC_IN, BC_DEC_FORWARDED, BC_DEC_STALE, BC_DEC_DUPLICATE, BC_DEC_WRONG_NODE};
  foreach (index[i]) begin
    logic [31:0] value;
    apb_read(REG_BLOCK_CNT + 16'(4 * index[i]), value);
    tb_check(value == model.block_count[index[i]], $sformatf(
             "%s: %s reads %0d, model %0d",
             where,
             block_counter_name(
                 index[i]
             ),
             value,
             model.block_count[index[i]]
             ));
  end
endtask

// Results the model gave the decisions of one case, so that a case that
// misses its stimulus fails
function automatic void check_case_results(string where, longint unsigned counts_at_start[],
                                           int unsigned forwarded, int unsigned stale,
                                           int unsigned duplicate);
  longint unsigned seen[3];
  seen[0] = model.block_count[BC_DEC_FORWARDED] - counts_at_start[BC_DEC_FORWARDED];
  seen[1] = model.block_count[BC_DEC_STALE] - counts_at_start[BC_DEC_STALE];
  seen[2] = model.block_count[BC_DEC_DUPLICATE] - counts_at_start[BC_DEC_DUPLICATE];
  tb_check(seen[0] == forwarded && seen[1] == stale && seen[2] == duplicate, $sformatf(
           "%s: %0d forwarded, %0d stale and %0d duplicate, the case sends %0d, %0d and %0d",
           where,
           seen[0],
           seen[1],
           seen[2],
           forwarded,
           stale,
           duplicate
           ));
endfunction

function automatic void snapshot_counts(ref longint unsigned counts_at_start[]);
  counts_at_start = new[BLOCK_COUNTERS];
  foreach (counts_at_start[c]) counts_at_start[c] = model.block_count[c];
endfunction

task automatic check_node_counter(string where, int unsigned node, int unsigned counter);
  logic [31:0] value;
  apb_read(node_counter_addr(node, counter), value);
  tb_check(value == model.log.node_counter(node, counter), $sformatf(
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
endtask

task automatic wait_decisions_taken();
  while (u_farm.out_q.size() > 0 || dec_in_tvalid === 1'b1) @(posedge clk);
  repeat (8) @(posedge clk);
endtask

// Records of `count` small events, from position `first` of the model's list
task automatic stage_records(logic [L1ID_W-1:0] l1id, int unsigned count, int unsigned first);
  for (int unsigned i = 0; i < count; i++) send_event(l1id + i, fixed_opts(4, 1, 1));
  wait_records(first + count);
  tb_check(model.records.size() == first + count, $sformatf(
           "%0d records, expected %0d", model.records.size(), first + count));
endtask

// With the decision output held, the table takes answers up to the FIFO
// room, then `extra` more decisions wait in the input stage
task automatic fill_stage(int unsigned first, logic [DEC_DATA_W-1:0] extra[$]);
  u_dec_sink.ready_pct = 0;
  for (int unsigned i = 0; i < STAGE_FIFO_BEATS; i++) begin
    u_farm.send_decision(decision_word(model.records[first+i], 4'b0001));
  end
  wait_decisions_taken();
  tb_check(dec_in_tready === 1'b1, $sformatf(
           "decision input TREADY low after %0d decisions with the output held", STAGE_FIFO_BEATS));
  foreach (extra[i]) u_farm.send_decision(extra[i]);
  wait_decisions_taken();
  tb_check(
      dec_in_tready === (extra.size() < STAGE_DEPTH), $sformatf(
      "decision input TREADY %0b with %0d decisions in the input stage", dec_in_tready, extra.size()
      ));
endtask

// Decisions in the input stage as a flush begins are checked, counted and
// logged before the datapath reset. The decision output holds the flush open
// while the counters are read. Two decisions, then one, wait in the stage
// behind a held decision output, then a flush meets a stream of decisions.
task automatic test_flush_dec_stage();
  logic [DEC_DATA_W-1:0] extra[$];
  dec_word_t word;
  rec_info_t duplicate_of;
  rec_info_t stale_of;
  rec_info_t forwarded;
  logic [31:0] value;
  longint unsigned beats_before;
  longint unsigned dec_in_before;
  longint unsigned counts_at_start[];
  int unsigned taken;
  bit err;
  reset_block();
  calibrate_time();
  farm_silent();
  enable_nodes(4, 16);

  // Two in the stage: a duplicate of the first answer and an answer
  stage_records(32'h0000_0A00, STAGE_FIFO_BEATS + 1, 0);
  duplicate_of = model.records[0];
  forwarded = model.records[STAGE_FIFO_BEATS];
  extra = '{decision_word(duplicate_of, 4'b0001), decision_word(forwarded, 4'b0011)};
  beats_before = stage_out_beats;
  snapshot_counts(counts_at_start);
  fill_stage(0, extra);
  apb_write(REG_CTRL, 32'h1);
  repeat (64) @(posedge clk);
  tb_check(flush_active && dec_out_tvalid === 1'b1, "flush not held by the presented decision");
  check_decision_counters("two in the stage, flush held");
  check_node_counter("two in the stage, flush held", duplicate_of.node, NC_DUPLICATE);
  check_node_counter("two in the stage, flush held", forwarded.node, NC_FORWARDED);
  u_dec_sink.ready_pct = 100;
  wait_datapath_out();
  tb_check(
      stage_out_beats - beats_before == 1, $sformatf(
      "%0d decisions presented with the output held, one expected", stage_out_beats - beats_before
      ));
  repeat (300) @(posedge clk);
  check_decision_counters("two in the stage, after the flush");
  check_case_results("two in the stage", counts_at_start, STAGE_FIFO_BEATS + 1, 0, 1);
  log_drain();
  log_compare("two in the stage");
  check_quiet_registers(1'b0);

  // One in the stage: an answer with a stepped generation, left behind once
  // the output takes one beat
  stage_records(32'h0000_0B00, STAGE_FIFO_BEATS + 2, model.records.size());
  stale_of = model.records[model.records.size()-1];
  forwarded = model.records[model.records.size()-2];
  word = dec_word_t'(decision_word(stale_of, 4'b0001));
  word.gen = word.gen + 1'b1;
  extra = '{decision_word(forwarded, 4'b0001), word};
  beats_before = stage_out_beats;
  snapshot_counts(counts_at_start);
  fill_stage(model.records.size() - STAGE_FIFO_BEATS - 2, extra);
  @(negedge clk);
  u_dec_sink.ready_pct = 100;
  @(negedge clk);
  u_dec_sink.ready_pct = 0;
  repeat (4) @(posedge clk);
  tb_check(stage_out_beats - beats_before == 1, $sformatf(
           "%0d decisions taken by the output, one released", stage_out_beats - beats_before));
  tb_check(dec_in_tready === 1'b1, "decision input TREADY low after one decision left the stage");
  apb_write(REG_CTRL, 32'h1);
  repeat (64) @(posedge clk);
  tb_check(flush_active, "flush not held by the presented decision");
  check_decision_counters("one in the stage, flush held");
  check_node_counter("one in the stage, flush held", stale_of.node, NC_STALE);
  check_node_counter("one in the stage, flush held", forwarded.node, NC_FORWARDED);
  u_dec_sink.ready_pct = 100;
  wait_datapath_out();
  tb_check(
      stage_out_beats - beats_before == 2, $sformatf(
      "%0d decisions presented with the output held, two expected", stage_out_beats - beats_before
      ));
  repeat (300) @(posedge clk);
  log_drain();
  log_compare("one in the stage");
  check_case_results("one in the stage", counts_at_start, STAGE_FIFO_BEATS + 1, 1, 0);
  check_quiet_registers(1'b0);

  // A flush written into a stream of answers, every fourth from the wrong
  // node
  stage_records(32'h0000_0C00, 32, model.records.size());
  for (int unsigned i = model.records.size() - 32; i < model.records.size(); i++) begin
    word = dec_word_t'(decision_word(model.records[i], 4'b0001));
    if (i % 4 == 3) word.node = NODE_W'(model.records[i].node + 1);
    u_farm.send_decision(word);
  end
  dec_in_before = model.block_count[BC_DEC_IN];
  while (model.block_count[BC_DEC_IN] < dec_in_before + 13) @(posedge clk);
  @(negedge clk);
  direct_access(1'b1, REG_CTRL, 32'h1, value, err);
  tb_check(!err, "CTRL.FLUSH write failed");
  wait_datapath_out();
  taken = model.block_count[BC_DEC_IN] - dec_in_before;
  $display("tb: %0d of 32 decisions accepted before the flush", taken);
  tb_check(taken > 13 && taken < 32, $sformatf(
           "%0d of 32 decisions accepted around the flush", taken));
  farm_forget();
  repeat (300) @(posedge clk);
  log_drain();
  log_compare("flush in a stream");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_decide_test(string name);
  return name inside {"top_sweep_force_all_overdue", "top_fwd_handle_reuse", "top_flush_dec_stage"};
endfunction

task automatic run_decide_test(string name);
  case (name)
    "top_sweep_force_all_overdue": test_sweep_force_all_overdue();
    "top_fwd_handle_reuse":        test_fwd_handle_reuse(name);
    "top_flush_dec_stage":         test_flush_dec_stage();
    default:                       $fatal(1, "tb: no decision test named %s", name);
  endcase
endtask
