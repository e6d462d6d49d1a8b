// ============================================================================
// lrb_tb_fwd_tests.svh
// Decision forwarding under the full event rate
// ============================================================================

// ============================================================================
// Settings
// ============================================================================

// Input pattern of the throughput target at 480 MHz
localparam real LOAD_SPACING = 480.0;
localparam int unsigned LOAD_SKEW = 9_600;
localparam int unsigned LOAD_DATA_MIN = 8;
localparam int unsigned LOAD_DATA_MAX = 48;
localparam int unsigned LOAD_STATUS = 2;
localparam int unsigned LOAD_CREDIT = 64;

// Node latency drawn uniformly from 20 to 200 us. About 110 answers are then
// owed at once, and none comes near OVERDUE, where it could meet the sweep.
localparam int unsigned LOAD_LATENCY_MIN = 9_600;
localparam int unsigned LOAD_LATENCY_MEAN = 43_200;

// Answers held back by the flood nodes, 50 to 400 us at a time
localparam int unsigned FLOOD_HOLD_MIN = 24_000;
localparam int unsigned FLOOD_HOLD_MAX = 192_000;

// Judgement
localparam longint unsigned FLOW_WINDOW = 2_048;
localparam int unsigned FLOWING_PCT_MIN = 75;
localparam int unsigned IN_USE_MIN = 50;
localparam int unsigned FLOOD_BURST_MIN = 256;

// Decision input acceptance outside a flush, interface specification
// section 8.5. A run of L cycles with TREADY low is at most LOW_RUN_HELD +
// a + h, or LOW_RUN_TAKEN + a with no output beat held (h = 0), and V valid
// cycles with no output beat held and no retry accept at least
// (V - a - SHARE_OFFSET) / SHARE_DIVISOR decisions. Allocations (a) are not
// seen at the ports, so each bound takes the most that the scan allows, one
// every G + R + 1 cycles over the cycles of the bound and the cycle before
// them, while the table has a free entry.
localparam int unsigned LOW_RUN_HELD = 7;
localparam int unsigned LOW_RUN_TAKEN = 6;
localparam int unsigned SHARE_DIVISOR = 3;
localparam int unsigned SHARE_OFFSET = 10;

// ============================================================================
// Port watch
// ============================================================================

bit fwd_watch = 1'b0;
int unsigned fwd_out_count[logic [L1ID_W-1:0]];
longint unsigned fwd_forwarded = 0;
longint unsigned fwd_forced = 0;
longint unsigned fwd_flowing = 0;
longint unsigned fwd_last_beat = 0;
longint unsigned fwd_valid_cycles = 0;
longint unsigned fwd_accepted = 0;
longint unsigned fwd_stall = 0;
longint unsigned fwd_stall_max = 0;
longint unsigned fwd_burst = 0;
longint unsigned fwd_burst_max = 0;
longint unsigned fwd_low_run = 0;
longint unsigned fwd_low_held = 0;
longint unsigned fwd_low_max = 0;
longint unsigned fwd_low_runs = 0;
longint unsigned fwd_low_over = 0;
longint unsigned fwd_share_index = 0;
longint unsigned fwd_share_accepted = 0;
longint fwd_share_peak = 0;
bit fwd_share_open = 1'b0;
longint fwd_share_margin = -1;
longint unsigned fwd_share_over = 0;
bit fwd_out_held_before = 1'b0;
longint unsigned fwd_busy_cycles = 0;
longint unsigned fwd_xoff_cycles = 0;
longint unsigned fwd_cycles = 0;
int unsigned fwd_in_use_max = 0;
bit fwd_traffic_done = 1'b0;

function automatic void fwd_decision_out(logic [DEC_DATA_W-1:0] raw);
  dec_word_t word;
  word = dec_word_t'(raw);
  if (fwd_out_count.exists(word.l1id)) fwd_out_count[word.l1id]++;
  else fwd_out_count[word.l1id] = 1;
  if (word.forced) begin
    fwd_forced++;
    return;
  end
  fwd_forwarded++;
  if (fwd_last_beat > 0 && cycle <= fwd_last_beat + FLOW_WINDOW) fwd_flowing++;
  tb_check(word.decision === u_farm.decision_bits(word.l1id), $sformatf(
           "L1ID 0x%08h forwarded with decision bits 0x%0h, the node sent 0x%0h",
           word.l1id,
           word.decision,
           u_farm.decision_bits(
               word.l1id
           )
           ));
endfunction

always @(posedge clk) begin
  if (fwd_watch && rst_n === 1'b1) begin
    fwd_cycles++;
    fwd_xoff_cycles += $countones(link_xoff);
    if (busy === 1'b1) fwd_busy_cycles++;
    if (rec_tvalid === 1'b1 && rec_tready === 1'b1) fwd_last_beat = cycle;

    // Decision input acceptance
    if (dec_in_tvalid === 1'b1) begin
      fwd_valid_cycles++;
      fwd_burst++;
      if (fwd_burst > fwd_burst_max) fwd_burst_max = fwd_burst;
      if (dec_in_tready === 1'b1) begin
        fwd_accepted++;
        fwd_stall = 0;
      end else begin
        fwd_stall++;
        if (fwd_stall > fwd_stall_max) fwd_stall_max = fwd_stall;
      end
    end else begin
      fwd_burst = 0;
      fwd_stall = 0;
    end

    if (dec_out_tvalid === 1'b1 && dec_out_tready === 1'b1) fwd_decision_out(dec_out_tdata);
    if (!flush_active) fwd_acceptance_bounds();
  end
end

function automatic longint alloc_spacing();
  return longint'(model.pick_spacing());
endfunction

function automatic longint unsigned allocations_within(longint unsigned cycles);
  return (cycles + alloc_spacing() - 1) / alloc_spacing();
endfunction

// Runs of TREADY low, and every window of valid cycles with no output beat
// held, judged as they end. With S the allocation spacing, a window of V
// cycles from prefix s to prefix e meets the share bound when
// G(e) - G(s) >= -(S + S * SHARE_OFFSET), with
// G(i) = S * SHARE_DIVISOR * K(i) - (S - 1)i and K(i) the decisions accepted
// in the first i cycles, which is the bound multiplied out with a at most
// (V + S) / S. The highest G of the allowed starts is kept.
function automatic void fwd_acceptance_bounds();
  bit out_held;
  longint limit;
  longint level;
  longint spacing;
  longint share_floor;
  out_held = dec_out_tvalid === 1'b1 && dec_out_tready !== 1'b1;
  spacing = alloc_spacing();
  share_floor = spacing + spacing * SHARE_OFFSET;

  // TREADY low runs
  if (dec_in_tready !== 1'b1) begin
    if (fwd_low_run == 0) fwd_low_held = fwd_out_held_before;
    fwd_low_run++;
    if (out_held) fwd_low_held++;
  end else if (fwd_low_run > 0) begin
    limit = (fwd_low_held == 0) ? LOW_RUN_TAKEN + allocations_within(fwd_low_run + 1) :
        LOW_RUN_HELD + allocations_within(fwd_low_run + 1) + fwd_low_held;
    fwd_low_runs++;
    if (fwd_low_run > fwd_low_max) fwd_low_max = fwd_low_run;
    if (fwd_low_run > limit) begin
      if (fwd_low_over == 0) begin
        model.fail($sformatf(
                   "TREADY of the decision input low for %0d cycles with %0d output cycles held, bound %0d",
                   fwd_low_run,
                   fwd_low_held,
                   limit
                   ));
      end
      fwd_low_over++;
    end
    fwd_low_run = 0;
  end

  // Acceptance share over windows of valid cycles
  if (dec_in_tvalid === 1'b1) begin
    if (fwd_share_index == 0) begin
      fwd_share_accepted = 0;
      fwd_share_open = !fwd_out_held_before;
      fwd_share_peak = 0;
    end
    fwd_share_index++;
    if (dec_in_tready === 1'b1) fwd_share_accepted++;
    level = spacing * SHARE_DIVISOR * longint'(fwd_share_accepted) -
        (spacing - 1) * longint'(fwd_share_index);
    if (out_held) begin
      fwd_share_open = 1'b0;
    end else begin
      if (fwd_share_open) begin
        if (fwd_share_margin < 0 || level - fwd_share_peak + share_floor < fwd_share_margin)
          fwd_share_margin = level - fwd_share_peak + share_floor;
        if (level - fwd_share_peak < -share_floor) begin
          if (fwd_share_over == 0) begin
            model.fail($sformatf(
                       "decision input accepted too few in a window of valid cycles ending at cycle %0d",
                       cycle
                       ));
          end
          fwd_share_over++;
        end
      end
      if (!fwd_share_open || level > fwd_share_peak) fwd_share_peak = level;
      fwd_share_open = 1'b1;
    end
  end else begin
    fwd_share_index = 0;
  end
  fwd_out_held_before = out_held;
endfunction

// ============================================================================
// Traffic
// ============================================================================

function automatic real draw_spacing();
  real uniform;
  uniform = (real'($urandom) + 1.0) / 4294967296.0;
  return -LOAD_SPACING * $ln(uniform);
endfunction

// One event whose fragments start at `at` plus a skew drawn per link. A link
// still busy with an earlier fragment sends this one right after it.
function automatic void send_load_event(logic [L1ID_W-1:0] l1id, longint unsigned at, bit roi);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    int unsigned data_words;
    bit data_first;
    data_words = $urandom_range(LOAD_DATA_MAX, LOAD_DATA_MIN);
    data_first = 1'($urandom);
`ifdef LRB_ROIB_R
    if (roi) frag = roi_frag(k, l1id, bcid, ttype, data_words, LOAD_STATUS, data_first);
    else frag = new_frag(k, l1id, bcid, ttype, data_words, LOAD_STATUS, data_first);
`else
    frag = new_frag(k, l1id, bcid, ttype, data_words, LOAD_STATUS, data_first);
`endif
    push_plain(k, JOB_AT, int'(at + $urandom_range(LOAD_SKEW)));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

// Exponential spacing at one million events per second. Events are queued
// two skews ahead of their time.
task automatic load_traffic(logic [L1ID_W-1:0] base, int unsigned events_n, bit roi);
  real next_time;
  next_time = real'(g_link[0].u_bfm.cycles + 200);
  for (int unsigned i = 0; i < events_n; i++) begin
    int unsigned in_use;
    next_time += draw_spacing();
    while (real'(g_link[0].u_bfm.cycles) + 2.0 * LOAD_SKEW < next_time) @(posedge clk);
    send_load_event(base + i, longint'(next_time), roi);
    in_use = model.entries_in_use();
    if (in_use > fwd_in_use_max) fwd_in_use_max = in_use;
  end
  wait_links();
  fwd_traffic_done = 1'b1;
endtask

// Every node enabled at weight 1 with the credits of the throughput target
task automatic load_setup(bit roi);
  reset_block();
  enable_nodes(NODES, LOAD_CREDIT);
`ifdef LRB_ROIB_R
  if (roi) begin
    req_setup(ROB_LIMIT, 12, default_map(ROB_LIMIT));
    u_req_sink.ready_pct = 100;
  end
`endif
  u_rec_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;
  repeat (64) @(posedge clk);
  tb_check(busy === 1'b0, "BUSY high once the nodes are enabled");
  fwd_out_count.delete();
  fwd_traffic_done = 1'b0;
  fwd_watch = 1'b1;
endtask

// ============================================================================
// Checks
// ============================================================================

// Exactly one decision for every record, every one forwarded
function automatic void fwd_check_decisions(int unsigned events_n);
  longint unsigned wrong;
  longint unsigned missing;
  longint unsigned outputs;
  wrong   = 0;
  missing = 0;
  outputs = 0;
  foreach (fwd_out_count[x]) outputs += fwd_out_count[x];
  tb_check(model.records.size() == events_n, $sformatf(
           "%0d records of %0d events", model.records.size(), events_n));
  foreach (model.records[i]) begin
    logic [L1ID_W-1:0] x;
    x = model.records[i].l1id;
    if (!fwd_out_count.exists(x)) missing++;
    else if (fwd_out_count[x] != 1) wrong++;
  end
  tb_check(missing == 0 && wrong == 0 && outputs == model.records.size(), $sformatf(
           "%0d records without a decision, %0d with more than one, %0d decisions for %0d records",
           missing,
           wrong,
           outputs,
           model.records.size()
           ));

  // Every answer forwarded, none overdue
  tb_check(fwd_forced == 0 && model.overdue_log.size() == 0, $sformatf(
           "%0d forced accepts and %0d reassignments with answers far inside OVERDUE",
           fwd_forced,
           model.overdue_log.size()
           ));
  tb_check(
      model.block_count[BC_DEC_IN] == model.records.size() &&
               model.block_count[BC_DEC_FORWARDED] == model.records.size(),
      $sformatf(
      "%0d decisions accepted and %0d forwarded for %0d records",
      model.block_count[BC_DEC_IN],
      model.block_count[BC_DEC_FORWARDED],
      model.records.size()
      ));
endfunction

// Acceptance of the decision input against section 8.5, judged while it ran
function automatic void fwd_check_acceptance();
  tb_check(fwd_low_over == 0, $sformatf(
           "%0d of %0d runs of TREADY low above their bound, longest %0d cycles",
           fwd_low_over,
           fwd_low_runs,
           fwd_low_max
           ));
  tb_check(
      fwd_share_over == 0, $sformatf(
      "%0d windows of valid cycles with fewer decisions accepted than their bound", fwd_share_over
      ));
endfunction

function automatic void fwd_figures(string name);
  int unsigned nodes_used;
  nodes_used = 0;
  for (int n = 0; n < NODES; n++) if (u_farm.node_received[n] > 0) nodes_used++;

  $display(
      "tb: %0d records, %0d decisions forwarded, %0d forced, %0d forwarded while records flowed",
      model.records.size(), fwd_forwarded, fwd_forced, fwd_flowing);
  $display("tb: at most %0d decision entries in use, decision input valid in %0d cycles",
           fwd_in_use_max, fwd_valid_cycles);
  $display("tb: %0d accepted, longest wait for TREADY %0d cycles, longest valid run %0d cycles",
           fwd_accepted, fwd_stall_max, fwd_burst_max);
  $display("tb: %0d runs of TREADY low, longest %0d cycles, least share margin %0d", fwd_low_runs,
           fwd_low_max, fwd_share_margin);
  $display("tb: BUSY high in %0d of %0d cycles, XOFF on %.4f%% of link cycles", fwd_busy_cycles,
           fwd_cycles, 100.0 * fwd_xoff_cycles / (fwd_cycles > 0 ? fwd_cycles * LINKS : 1));
  $display("tb: records reached %0d of %0d nodes", nodes_used, NODES);
  $display("LRB-FIGURE %s.forwarded_while_flowing %0d", name, fwd_flowing);
  $display("LRB-FIGURE %s.max_entries_in_use %0d", name, fwd_in_use_max);
  $display("LRB-FIGURE %s.tready_low_max %0d", name, fwd_low_max);
  $display("LRB-FIGURE %s.accept_pct %.1f", name,
           100.0 * fwd_accepted / (fwd_valid_cycles > 0 ? fwd_valid_cycles : 1));
endfunction

function automatic void fwd_report(string name, int unsigned events_n);
  fwd_figures(name);
  fwd_check_decisions(events_n);

  // Forwarding under load
  tb_check(fwd_flowing > 0 && fwd_flowing * 100 >= FLOWING_PCT_MIN * model.records.size(),
           $sformatf(
           "%0d of %0d decisions forwarded within %0d cycles of a record beat, at least %0d%% expected",
           fwd_flowing,
           model.records.size(),
           FLOW_WINDOW,
           FLOWING_PCT_MIN
           ));
  tb_check(fwd_in_use_max >= IN_USE_MIN, $sformatf(
           "at most %0d decision entries in use, at least %0d expected", fwd_in_use_max, IN_USE_MIN
           ));

  fwd_check_acceptance();
endfunction

// ============================================================================
// top_fwd_load, top_fwd_load_r
// ============================================================================

task automatic test_fwd_load(string name, bit roi);
  int unsigned events_n;
  events_n = 3000;
  void'($value$plusargs("events=%d", events_n));
  load_setup(roi);
  u_dec_sink.ready_pct = 80;
  u_farm.latency_dist  = LAT_UNIFORM;
  u_farm.latency_min   = LOAD_LATENCY_MIN;
  u_farm.latency_mean  = LOAD_LATENCY_MEAN;

  load_traffic(32'h0A00_0000, events_n, roi);
  wait_records(events_n, 200000);
`ifdef LRB_ROIB_R
  if (roi) drain_requests();
  else drain();
`else
  drain();
`endif
  fwd_watch = 1'b0;
  fwd_report(name, events_n);
  tb_check(fwd_busy_cycles == 0, $sformatf("BUSY high in %0d cycles", fwd_busy_cycles));
`ifdef LRB_ROIB_R
  if (roi) begin
    req_summary("load");
    tb_check(req_model.requests_seen > events_n, $sformatf(
             "%0d requests for %0d events", req_model.requests_seen, events_n));
  end
`endif
  check_quiet_registers();
endtask

// ============================================================================
// top_fwd_flood
// ============================================================================

// The nodes answer at once, but their answers are held back for 50 to 400
// us at a time and then all presented back to back, so the decision input
// stays valid until they are taken while records keep leaving.
task automatic test_fwd_flood(string name);
  int unsigned events_n;
  int unsigned holds;
  events_n = 3000;
  void'($value$plusargs("events=%d", events_n));
  load_setup(1'b0);
  u_farm.latency_dist  = LAT_FIXED;
  u_farm.latency_min   = 0;
  u_farm.latency_mean  = 0;
  u_rec_sink.ready_pct = 50 + $urandom_range(40);
  $display("tb: record ready %0d%%", u_rec_sink.ready_pct);

  holds = 0;
  fork
    load_traffic(32'h0B00_0000, events_n, 1'b0);
    while (!fwd_traffic_done) begin
      u_farm.hold = 1'b1;
      repeat ($urandom_range(
          FLOOD_HOLD_MAX, FLOOD_HOLD_MIN
      )) begin
        @(posedge clk);
        if (fwd_traffic_done) break;
      end
      u_farm.hold = 1'b0;
      holds++;
      @(posedge clk);
      while (u_farm.out_q.size() > 0 || dec_in_tvalid === 1'b1) @(posedge clk);
    end
  join
  u_farm.hold = 1'b0;
  wait_records(events_n, 200000);
  drain();
  fwd_watch = 1'b0;
  $display("tb: %0d held bursts", holds);
  fwd_report(name, events_n);
  tb_check(fwd_burst_max >= FLOOD_BURST_MIN, $sformatf(
           "longest run of valid decision input %0d cycles, the flood needs %0d",
           fwd_burst_max,
           FLOOD_BURST_MIN
           ));
  check_quiet_registers();
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_fwd_test(string name);
  return name inside {"top_fwd_load", "top_fwd_load_r", "top_fwd_flood", "top_fwd_flood_reduced"};
endfunction

task automatic run_fwd_test(string name);
  case (name)
    "top_fwd_load":          test_fwd_load(name, 1'b0);
    "top_fwd_load_r":        test_fwd_load(name, 1'b1);
    "top_fwd_flood":         test_fwd_flood(name);
    "top_fwd_flood_reduced": test_fwd_flood(name);
    default:                 $fatal(1, "tb: no forwarding test named %s", name);
  endcase
endtask
