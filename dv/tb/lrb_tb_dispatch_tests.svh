// ============================================================================
// lrb_tb_dispatch_tests.svh
// Node scan under back-to-back shortest records
// ============================================================================

// ============================================================================
// Record timing at the ports
// ============================================================================

typedef struct {
  logic [L1ID_W-1:0] l1id;
  longint unsigned   end_word;
  longint unsigned   first;
  longint unsigned   prev_first;
  longint unsigned   prev_last;
  int unsigned       phase;
  int unsigned       node;
  int unsigned       notices;
} dispatch_timing_t;

bit dispatch_watch = 1'b0;
int unsigned dispatch_phase = 0;
int unsigned dispatch_word = 0;
logic [L1ID_W-1:0] dispatch_frag_l1id = '0;
longint unsigned dispatch_end_at[logic [L1ID_W-1:0]];
bit dispatch_in_packet = 1'b0;
longint unsigned dispatch_first_beat = 0;
longint unsigned dispatch_last_beat = 0;
int unsigned dispatch_notices = 0;
dispatch_timing_t dispatch_log[$];

// Link 0 carries every event, so its end word is the last one of the event
always @(posedge clk) begin
  if (dispatch_watch && rst_n === 1'b1) begin
    if (link_valid[0] === 1'b1) begin
      if (link_ctrl[0] === 1'b1 && link_data[0] == model.reg_value(REG_START_WORD)) begin
        dispatch_word = 0;
      end else if (link_ctrl[0] === 1'b1 && link_data[0] == model.reg_value(REG_END_WORD)) begin
        dispatch_end_at[dispatch_frag_l1id] = cycle;
      end else begin
        if (dispatch_word == 4) dispatch_frag_l1id = link_data[0];
        dispatch_word++;
      end
    end

    if (rec_tvalid === 1'b1 && rec_tready === 1'b1) begin
      rec_hdr0_t head;
      head = rec_hdr0_t'(rec_tdata);
      if (!dispatch_in_packet && head.kind == KIND_RECORD) begin
        dispatch_timing_t timing;
        timing.l1id = head.l1id;
        timing.end_word = dispatch_end_at.exists(head.l1id) ? dispatch_end_at[head.l1id] : 0;
        timing.first = cycle;
        timing.prev_first = dispatch_first_beat;
        timing.prev_last = dispatch_last_beat;
        timing.phase = dispatch_phase;
        timing.node = rec_tdest;
        timing.notices = dispatch_notices;
        dispatch_log.push_back(timing);
        dispatch_first_beat = cycle;
        dispatch_notices = 0;
      end

      // A notice takes a cycle of the record stream between two records
      if (!dispatch_in_packet && head.kind == KIND_NOTICE) dispatch_notices++;
      dispatch_in_packet = !rec_tlast;
      if (rec_tlast) dispatch_last_beat = cycle;
    end
  end
end

// ============================================================================
// Common steps
// ============================================================================

// Pick spacing of records that wait back to back: G + R + 1 cycles
function automatic int unsigned scan_pick_spacing();
  return model.scan_groups() + model.scan_delay() + 1;
endfunction

// Latest offer of a choice that counts a NODE_CFG write, from its access
// cycle: the node's group is read within G cycles of the write reaching the
// scan, that pass ends at most G - 1 cycles later and offers R cycles after
function automatic int unsigned scan_seen_within();
  return CHOICE_CFG_SETTLE + 2 * model.scan_groups() - 2 + model.scan_delay();
endfunction

// Longest grant wait after a NODE_CFG write or a death takes the nodes of
// the offered choice: a pass that read every node after it, 2G + R
function automatic int unsigned scan_retaken_within();
  return 2 * model.scan_groups() + model.scan_delay();
endfunction

// Nodes of the phase whose choice is taken
function automatic int unsigned retake_first();
  return NODES / 4;
endfunction

function automatic int unsigned retake_second();
  return (3 * NODES) / 4;
endfunction

function automatic int unsigned retake_spare();
  return NODES - 1;
endfunction

// The port monitor records a write's access cycle in the model at the same
// edge as the write returns, so the model is read a cycle later
task automatic cfg_settled();
  @(posedge clk);
endtask

function automatic void send_short_event(logic [L1ID_W-1:0] l1id);
  send_event(l1id, fixed_opts(0, 0, 1), LINKS'(1));
endfunction

task automatic disable_all_nodes();
  for (int n = 0; n < NODES; n++) begin
    if (model.reg_value(REG_NODE_CFG + 16'(4 * n)) != 32'h0)
      apb_write(REG_NODE_CFG + 16'(4 * n), 0);
  end
endtask

task automatic wait_emitted(longint unsigned count, longint unsigned limit);
  wait_records(count, limit);
  repeat (64) @(posedge clk);
endtask

// ============================================================================
// top_dispatch_short
// ============================================================================

// Events of one empty fragment on link 0 arrive every 13 cycles, faster than
// the scan can pick, so records wait for their nodes back to back. Every
// record is checked by the model, and each one's wait is measured from the
// later of its event's end word plus the isolated latency and the previous
// record's first beat.
task automatic test_dispatch_short();
  logic [L1ID_W-1:0] l1id;
  int unsigned spread[$];
  int unsigned base;
  int unsigned base_max;
  int unsigned spacing;
  int unsigned events_burst;
  longint unsigned count;
  longint unsigned enable_at;
  longint unsigned wait_longest;
  logic [L1ID_W-1:0] wait_l1id;
  longint unsigned churn_longest;
  longint unsigned latency_checked;
  longint unsigned waited;
  longint unsigned backlogged;
  longint unsigned gap_shortest;
  longint unsigned start;
  longint unsigned judged_before;
  longint unsigned dropped_before;
  longint unsigned records_before;
  longint unsigned notices_before;
  longint unsigned moved_longest;
  longint unsigned moved_over;
  longint unsigned retaken_longest;
  longint unsigned retake_wait;
  longint unsigned retake_at[$];
  int unsigned retake_round[$];
  bit churn_active;

  events_burst = 1500;
  void'($value$plusargs("events=%d", events_burst));
  spacing = scan_pick_spacing();
  $display("tb: scan of %0d nodes, %0d per group, %0d groups, choice %0d cycles after the pass",
           NODES, model.scan_width(), model.scan_groups(), model.scan_delay());
  reset_block();
  set_links(LINKS'(1));
  u_rec_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;
  u_farm.latency_dist = LAT_EXP;
  u_farm.latency_mean = 1500;
  l1id = 32'h0D00_0000;

  // Twenty-four nodes spread over the groups, or every node of a smaller
  // build, weights drawn
  while (spread.size() < ((NODES < 24) ? NODES : 24)) begin
    int unsigned n;
    n = $urandom_range(NODES - 1);
    if (!(n inside {spread})) spread.push_back(n);
  end
  foreach (spread[i]) enable_nodes(1, 12, spread[i], $urandom_range(15, 1));
  dispatch_watch = 1'b1;

  // Isolated events: the latency without a wait
  dispatch_phase = 1;
  for (int i = 0; i < 8; i++) begin
    send_short_event(l1id++);
    wait_emitted(model.emitted + 1, 5000);
    repeat ($urandom_range(600, 400)) @(posedge clk);
  end
  base = 0;
  base_max = 0;
  foreach (dispatch_log[i]) begin
    longint unsigned latency;
    if (dispatch_log[i].phase != 1) continue;
    latency = dispatch_log[i].first - dispatch_log[i].end_word;
    if (base == 0 || latency < base) base = latency;
    if (latency > base_max) base_max = latency;
  end
  $display("tb: isolated latency %0d to %0d cycles", base, base_max);
  tb_check(base > 0 && base_max <= 48, $sformatf(
           "isolated latency %0d to %0d cycles, bound 48", base, base_max));

  // Back to back, spread nodes
  dispatch_phase = 2;
  for (int i = 0; i < events_burst; i++) send_short_event(l1id++);
  wait_links();
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);

  // Back to back, one eligible node in the last group slot
  disable_all_nodes();
  wait_entries_free(20 * 1500 + 20000);
  enable_nodes(1, 255, NODES - 1, 3);
  dispatch_phase = 3;
  for (int i = 0; i < events_burst / 3; i++) send_short_event(l1id++);
  wait_links();
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);

  // No node eligible: records wait and BUSY is asserted, then one node is
  // enabled and must be found by the scan
  wait_entries_free(20 * 1500 + 20000);
  apb_write(REG_NODE_CFG + 16'(4 * (NODES - 1)), 0);
  dispatch_phase = 4;
  count = model.emitted;
  for (int i = 0; i < 8; i++) send_short_event(l1id++);
  wait_links();
  repeat (3000) @(posedge clk);
  tb_check(model.emitted == count, $sformatf(
           "%0d records left with no node eligible", model.emitted - count));
  tb_check(busy === 1'b1, "BUSY low with no node eligible");
  enable_nodes(1, 255, NODES / 2 + 1, 1);
  cfg_settled();
  enable_at = model.node_cfg_written[NODES/2+1];
  wait_emitted(count + 1, 5000);
  foreach (dispatch_log[i]) begin
    if (dispatch_log[i].phase != 4 || dispatch_log[i].prev_first >= enable_at) continue;
    $display("tb: first record %0d cycles after the node was enabled, bound %0d",
             dispatch_log[i].first - enable_at, scan_seen_within() + base);
    tb_check(dispatch_log[i].first - enable_at <= scan_seen_within() + base, $sformatf(
             "first record %0d cycles after the only node was enabled, bound %0d",
             dispatch_log[i].first - enable_at,
             scan_seen_within() + base
             ));
  end
  while (!model.idle()) @(posedge clk);

  // Every node at its credit limit: exactly the credits are used while the
  // answers are held, and the rest leave once they return
  wait_entries_free(20 * 1500 + 20000);
  apb_write(REG_NODE_CFG + 16'(4 * (NODES / 2 + 1)), 0);
  for (int i = 0; i < 16; i++) enable_nodes(1, 2, spread[i], $urandom_range(15, 1));
  dispatch_phase = 5;
  u_farm.hold = 1'b1;
  count = model.emitted;
  for (int i = 0; i < 40; i++) send_short_event(l1id++);
  wait_links();
  repeat (4000) @(posedge clk);
  tb_check(model.emitted == count + 32, $sformatf(
           "%0d records left with 32 credits and no answer", model.emitted - count));
  u_farm.hold = 1'b0;
  while (!model.idle()) @(posedge clk);
  wait_entries_free(20 * 1500 + 20000);

  // Random gaps between events, spread nodes again
  foreach (spread[i]) enable_nodes(1, 12, spread[i], $urandom_range(15, 1));
  dispatch_phase = 6;
  for (int i = 0; i < events_burst / 2; i++) begin
    send_short_event(l1id++);
    push_gap(0, $urandom_range(40));
  end
  wait_links();
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);

  // NODE_CFG written under back-to-back traffic: weights, enables and
  // credit limits of the spread nodes change every 20 to 80 cycles
  dispatch_phase = 7;
  model.target_settle = 64;
  churn_active = 1'b1;
  fork
    begin
      for (int i = 0; i < events_burst; i++) send_short_event(l1id++);
      wait_links();
      churn_active = 1'b0;
    end
    while (churn_active) begin
      int unsigned n;
      repeat ($urandom_range(80, 20)) @(posedge clk);
      n = spread[$urandom_range(spread.size()-1)];
      apb_write(REG_NODE_CFG + 16'(4 * n), (32'($urandom_range(9) > 0) << 16) | (32'($urandom_range(
                15, 1)) << 8) | 32'($urandom_range(6, 1)));
    end
  join
  foreach (spread[i]) enable_nodes(1, 12, spread[i], $urandom_range(15, 1));
  drain(600000);

  // NODE_CFG writes that take the offered choice. Two nodes of weight 15
  // take most records and a third of weight 1 the rest, and the two of
  // weight 15 are then disabled by back-to-back writes. In odd rounds only
  // the first node is enabled, so the choice holds one eligible node, and
  // the third is enabled just before the first is disabled.
  disable_all_nodes();
  retake_at.delete();
  retake_round.delete();
  dispatch_phase = 9;
  churn_active   = 1'b1;
  fork
    begin
      for (int i = 0; i < events_burst; i++) send_short_event(l1id++);
      wait_links();
      churn_active = 1'b0;
    end
    begin
      int unsigned round;
      round = 0;
      while (churn_active) begin
        bit two;
        two = (round % 2) == 0;
        enable_nodes(1, 255, retake_first(), 15);
        apb_write(REG_NODE_CFG + 16'(4 * retake_second()), two ? 32'h1_0FFF : 0);
        apb_write(REG_NODE_CFG + 16'(4 * retake_spare()), two ? 32'h1_01FF : 0);
        repeat ($urandom_range(400, 200)) @(posedge clk);
        if (!churn_active) break;
        if (!two) enable_nodes(1, 255, retake_spare(), 1);
        apb_write(REG_NODE_CFG + 16'(4 * retake_first()), 0);
        if (two) apb_write(REG_NODE_CFG + 16'(4 * retake_second()), 0);
        cfg_settled();
        retake_at.push_back(model.node_cfg_written[two?retake_second() : retake_first()]);
        retake_round.push_back(round);
        repeat (200) @(posedge clk);
        round++;
      end
    end
  join
  wait_links();
  apb_write(REG_NODE_CFG + 16'(4 * retake_first()), 0);
  apb_write(REG_NODE_CFG + 16'(4 * retake_second()), 0);
  apb_write(REG_NODE_CFG + 16'(4 * retake_spare()), 0);
  foreach (spread[i]) enable_nodes(1, 12, spread[i], $urandom_range(15, 1));
  drain(600000);

  // Overdue entries moved under back-to-back traffic. Four of the spread
  // nodes stay silent, so their records fall overdue and are reassigned
  // while records wait behind each other. No node dies. OVERDUE is two
  // units, because an entry can be one unit old a cycle after its dispatch,
  // and the other nodes answer within 3,000 cycles, so that no answer meets
  // the sweep on its entry.
  judged_before  = model.choices_judged + model.choice_pending.size();
  dropped_before = model.choices_dropped;
  records_before = dispatch_log.size();
  notices_before = model.block_count[BC_NOTICES];
  apb_write(REG_DEC_CTRL, (32'd255 << 16) | (32'd2 << 12) | 32'd2);
  u_farm.latency_dist = LAT_UNIFORM;
  for (int i = 0; i < 4; i++) begin
    u_farm.mode[spread[i]] = NODE_SILENT;
    enable_nodes(1, 12, spread[i], 15);
  end
  dispatch_phase = 8;
  start = cycle;
  while (cycle - start < 4 * DEC_UNIT) begin
    wait_queue_below(4);
    send_short_event(l1id++);
  end
  wait_links();
  wait_entries_free(10 * DEC_UNIT);
  drain(600000);
  dispatch_watch = 1'b0;

  // Waits on dispatch. The writes of the churn phase can leave every node
  // at its credit limit or disabled, so that phase is only reported.
  wait_longest = 0;
  wait_l1id = '0;
  churn_longest = 0;
  latency_checked = 0;
  backlogged = 0;
  gap_shortest = 0;
  moved_longest = 0;
  moved_over = 0;
  retaken_longest = 0;
  foreach (dispatch_log[i]) begin
    dispatch_timing_t timing;
    longint unsigned  ready;
    longint unsigned  limit;
    timing = dispatch_log[i];
    if (!(timing.phase inside {2, 3, 6, 7, 8, 9})) continue;
    tb_check(timing.end_word > 0, $sformatf("record 0x%08h without an end word", timing.l1id));
    ready = timing.end_word + base;
    if (timing.prev_first > ready) begin
      ready = timing.prev_first;
      if (timing.phase == 2) backlogged++;
    end

    // Ready a whole pick spacing before the previous first beat, so only the
    // scan held it
    if (timing.phase inside {2, 3} && timing.end_word + base + spacing <= timing.prev_first &&
        (gap_shortest == 0 || timing.first - timing.prev_first < gap_shortest)) begin
      gap_shortest = timing.first - timing.prev_first;
    end
    waited = (timing.first > ready) ? timing.first - ready : 0;
    if (timing.phase == 7) begin
      if (waited > churn_longest) churn_longest = waited;
      continue;
    end

    // A move charged as the choice is first offered adds a cycle, and a
    // notice on the record stream ahead of the record one more each. A
    // NODE_CFG write that takes the choice adds up to 2G + R.
    limit = spacing;
    if (timing.phase == 8) begin
      limit = spacing + 1 + timing.notices;
      if (waited > moved_longest) moved_longest = waited;
      if (waited > spacing) moved_over++;
    end else if (timing.phase == 9) begin
      limit = spacing + 1 + scan_retaken_within();
      if (waited > retaken_longest) retaken_longest = waited;
    end else if (waited > wait_longest) begin
      wait_longest = waited;
      wait_l1id = timing.l1id;
    end
    tb_check(waited <= limit, $sformatf(
             "record 0x%08h in phase %0d waited %0d cycles on dispatch (end word at %0d, previous first beat at %0d, first beat at %0d, %0d notices between), bound %0d",
             timing.l1id,
             timing.phase,
             waited,
             timing.end_word,
             timing.prev_first,
             timing.first,
             timing.notices,
             limit
             ));
    if (timing.phase == 9) continue;

    // Record stream idle at the end word: the latency bound of 6.6
    if (timing.prev_last < timing.end_word) begin
      latency_checked++;
      tb_check(timing.first - timing.end_word <= 48, $sformatf(
               "record 0x%08h %0d cycles after its end word with the record stream idle",
               timing.l1id,
               timing.first - timing.end_word
               ));
    end
  end
  $display("tb: longest wait on dispatch %0d cycles (L1ID 0x%08h), bound %0d", wait_longest,
           wait_l1id, spacing);
  $display("tb: longest wait under NODE_CFG writes %0d cycles", churn_longest);
  $display("tb: %0d notices, longest wait with reassignments %0d cycles, %0d records above %0d",
           model.block_count[BC_NOTICES] - notices_before, moved_longest, moved_over, spacing);
  $display("tb: longest wait with the choice taken by NODE_CFG writes %0d cycles, bound %0d",
           retaken_longest, spacing + 1 + scan_retaken_within());

  // First record to a node left eligible after the writes that took the
  // choice: a pass that read every node after the last write, 2G + R
  // cycles, and the base from the pick to the first beat
  retake_wait = 0;
  foreach (retake_at[k]) begin
    bit found;
    found = 1'b0;
    foreach (dispatch_log[i]) begin
      if (dispatch_log[i].phase != 9 || dispatch_log[i].first <= retake_at[k]) continue;
      if (dispatch_log[i].node inside {retake_first(), retake_second()}) continue;
      found = 1'b1;
      if (dispatch_log[i].first - retake_at[k] > retake_wait)
        retake_wait = dispatch_log[i].first - retake_at[k];
      tb_check(dispatch_log[i].first - retake_at[k] <= scan_retaken_within() + base, $sformatf(
               "round %0d: first record to node %0d %0d cycles after the choice was taken at %0d, bound %0d",
               retake_round[k],
               dispatch_log[i].node,
               dispatch_log[i].first - retake_at[k],
               retake_at[k],
               scan_retaken_within() + base
               ));
      break;
    end
    tb_check(found, $sformatf(
             "round %0d: no record after the choice was taken at %0d", retake_round[k], retake_at[k]
             ));
  end
  $display("tb: %0d rounds with the choice taken, first record after at most %0d cycles, bound %0d",
           retake_at.size(), retake_wait, scan_retaken_within() + base);
  tb_check(retake_at.size() >= 8, $sformatf("%0d rounds with the choice taken", retake_at.size()));
  tb_check(model.block_count[BC_NOTICES] > notices_before, "no reassignment under traffic");
  $display(
      "tb: %0d records, %0d waiting behind the previous one, %0d latencies with the record stream idle",
      dispatch_log.size(), backlogged, latency_checked);

  $display("tb: shortest gap between first beats of records waiting back to back %0d cycles",
           gap_shortest);
  tb_check(gap_shortest == 0 || gap_shortest >= spacing, $sformatf(
           "records waiting back to back picked %0d cycles apart, the scan allows %0d",
           gap_shortest,
           spacing
           ));

  // Events come every 13 cycles, so records must queue when picks are slower
  tb_check((backlogged > 0 && gap_shortest > 0) || spacing <= 13, $sformatf(
           "no record waited behind the previous one at a pick spacing of %0d cycles", spacing));
  tb_check(dropped_before == 0 && judged_before == records_before, $sformatf(
           "%0d record nodes judged and %0d not judged of %0d records before the reassignments",
           judged_before,
           dropped_before,
           records_before
           ));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_dispatch_test(string name);
  return name inside {"top_dispatch_short", "top_dispatch_short_reduced"};
endfunction

task automatic run_dispatch_test(string name);
  case (name)
    "top_dispatch_short", "top_dispatch_short_reduced": test_dispatch_short();
    default: $fatal(1, "tb: no dispatch test named %s", name);
  endcase
endtask
