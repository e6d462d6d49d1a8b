// ============================================================================
// lrb_tb_robust.svh
// Robustness, monitor and overdue-event tests
// ============================================================================

// ============================================================================
// Damage log
// ============================================================================

typedef enum int {
  DMG_MARKER,
  DMG_SIZE,
  DMG_VERSION,
  DMG_SRC_ID,
  DMG_L1ID,
  DMG_BCID,
  DMG_TRUNCATED,
  DMG_OVERSIZE,
  DMG_NO_END,
  DMG_GARBAGE,
  DMG_DUPLICATE,
  DMG_SKIPPED,
  DMG_SILENT,
  DMG_L1ID_PREV,
  DMG_VOID
} damage_e;

localparam int unsigned DAMAGE_KINDS = 14;

typedef struct {
  logic [L1ID_W-1:0] l1id;
  int unsigned       link;
  damage_e           kind;
} damage_t;

damage_t damage_log[$];

function automatic string damage_name(damage_e kind);
  case (kind)
    DMG_MARKER:    return "marker";
    DMG_SIZE:      return "size";
    DMG_VERSION:   return "version";
    DMG_SRC_ID:    return "source_id";
    DMG_L1ID:      return "l1id";
    DMG_BCID:      return "bcid";
    DMG_TRUNCATED: return "truncated";
    DMG_OVERSIZE:  return "oversize";
    DMG_NO_END:    return "no_end";
    DMG_GARBAGE:   return "garbage";
    DMG_DUPLICATE: return "duplicate";
    DMG_SKIPPED:   return "skipped";
    DMG_SILENT:    return "silent";
    DMG_L1ID_PREV: return "l1id_previous";
    default:       return "void";
  endcase
endfunction

function automatic int log_damage(logic [L1ID_W-1:0] l1id, int unsigned link, damage_e kind);
  damage_log.push_back('{l1id: l1id, link: link, kind: kind});
  return damage_log.size() - 1;
endfunction

// A send that falls in a silent window never reaches the link. Damage it
// carried is void, and the fragment counts as lost to the silence.
function automatic void job_silenced(int k, tb_link_job job);
  if (job.kind == JOB_GARBAGE) begin
    if (job.tag >= 0) damage_log[job.tag].kind = DMG_VOID;
    return;
  end
  if (job.tag >= 0) damage_log[job.tag].kind = DMG_SILENT;
  else void'(log_damage(job.l1id, k, DMG_SILENT));
endfunction

function automatic void push_tagged(int k, job_kind_e kind, link_word_t words[$],
                                    logic [L1ID_W-1:0] l1id, int tag, int arg = 0,
                                    logic [WORD_W-1:0] mask = '0);
  push_job(k, kind, words, arg, mask);
  job_q[k][$].l1id = l1id;
  job_q[k][$].tag  = tag;
endfunction

// ============================================================================
// top_robustness
// ============================================================================

// One flipped bit of a corrupted L1ID, in either direction: a step of at
// most an eighth of the window, or one of at least four windows. Steps near
// the window's edge are not drawn, because the link's L and the reference
// may lie some events apart. A step to exactly the link's previous L1ID is
// its own kind.
function automatic logic [WORD_W-1:0] l1id_damage_mask(logic [L1ID_W-1:0] l1id);
  int unsigned window_bits;
  logic [WORD_W-1:0] mask;
  window_bits = $clog2(CFG.slots);
  do begin
    if ($urandom_range(1) == 0) mask = WORD_W'(1) << $urandom_range(window_bits - 3);
    else mask = WORD_W'(1) << $urandom_range(31, window_bits + 2);
  end while ((l1id ^ mask) == l1id - 1);
  return mask;
endfunction

task automatic test_robustness();
  event_opts_t opts;
  logic [L1ID_W-1:0] base;
  int unsigned events_n;
  int unsigned per_event;
  int unsigned cool[LINKS];
  int unsigned silent_left[LINKS];
  longint unsigned fragments;
  longint unsigned planned;
  int unsigned total[DAMAGE_KINDS];
  int unsigned flagged[DAMAGE_KINDS];
  int unsigned dup_sent[LINKS];
  int unsigned prev_sent[LINKS];
  int unsigned l1id_backward;
  int unsigned l1id_forward;
  int unsigned counted;
  int unsigned hits;
  int index[bit [L1ID_W-1:0]];
  real pct;
  longint unsigned period;
  longint unsigned timeout_cycles;
  longint unsigned start;

  events_n = 1000;
  void'($value$plusargs("events=%d", events_n));
  per_event = (LINKS >= 8) ? LINKS / 4 : 1;
  opts = default_opts();
  opts.max_data = 24;
  opts.max_status = 3;
  opts.skew = 3;
  base = {8'h02, 24'($urandom_range(4096, 1))};
  foreach (cool[k]) begin
    cool[k] = 0;
    silent_left[k] = 0;
    dup_sent[k] = 0;
    prev_sent[k] = 0;
  end
  fragments = 0;
  planned = 0;
  l1id_backward = 0;
  l1id_forward = 0;

  // Events start on a fixed period that the record stream can carry, and
  // the timeout covers half the slots at that period. Throttling then
  // stays rare, so a timeout means a fragment that never came.
  period = (LINKS * 8 + 3) * 100 / 85;
  if (period < 60) period = 60;
  timeout_cycles = CFG.slots * period / 2;
  reset_block();
  enable_nodes(16, 8);
  apb_write(REG_TIMEOUT, 32'(timeout_cycles));
  u_farm.latency_mean  = 150;
  u_farm.latency_dist  = LAT_EXP;
  u_rec_sink.ready_pct = 90;
  u_dec_sink.ready_pct = 80;
  $display("tb: robustness run of %0d events from 0x%08h, one every %0d cycles, timeout %0d",
           events_n, base, period, timeout_cycles);
  $display("tb: up to %0d damaged fragments per event", per_event);
  start = g_link[0].u_bfm.cycles + 100;

  for (int i = 0; i < events_n; i++) begin
    logic [L1ID_W-1:0] l1id;
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    damage_e plan[LINKS];
    bit damaged[LINKS];
    int unsigned in_event;

    wait_queue_below(6);
    l1id = base + i;
    bcid = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);

    // Damage plan of this event
    in_event = 0;
    for (int k = 0; k < LINKS; k++) begin
      damaged[k] = 1'b0;
      if (silent_left[k] > 0) in_event++;
    end
    for (int j = 0; j < LINKS; j++) begin
      int k;
      k = (j + i) % LINKS;
      plan[k] = DMG_VOID;
      fragments++;
      if (i < 8 || i + 8 >= events_n || cool[k] > 0 || silent_left[k] > 0) continue;
      if (in_event >= per_event || planned >= fragments / 20) continue;
      if ($urandom_range(3) != 0) continue;
      plan[k] = damage_e'($urandom_range(DAMAGE_KINDS - 1));
      damaged[k] = 1'b1;
      in_event++;
      planned++;
    end

    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      link_word_t words[$];
      link_word_t none[$];
      int tag;
      frag  = event_frag(k, l1id, bcid, ttype, opts);
      words = frag.build();
      if (cool[k] > 0) cool[k]--;
      push_plain(k, JOB_AT, int'(start + i * period));
      if (opts.skew > 0) push_gap(k, $urandom_range(opts.skew));

      // Link silent for a few events: the sends in between are discarded
      if (silent_left[k] > 0) begin
        push_tagged(k, JOB_SEND, words, l1id, -1);
        silent_left[k]--;
        if (silent_left[k] == 0) push_tagged(k, JOB_SILENT, none, l1id, -1, 0);
        continue;
      end
      tag = (plan[k] == DMG_VOID) ? -1 : log_damage(l1id, k, plan[k]);
      case (plan[k])
        DMG_MARKER: push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 0);
        DMG_SIZE: push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 1);
        DMG_VERSION: push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 2);
        DMG_SRC_ID: push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 3);
        DMG_L1ID: begin
          logic [WORD_W-1:0] mask;
          mask = l1id_damage_mask(l1id);
          if (serial_newer(l1id, l1id ^ mask)) l1id_backward++;
          else l1id_forward++;
          push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 4, mask);
        end
        DMG_L1ID_PREV: begin
          push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 4, l1id ^ (l1id - 1));
          prev_sent[k]++;
        end
        DMG_BCID: push_tagged(k, JOB_BAD_HEADER, words, l1id, tag, 5);
        DMG_TRUNCATED:
        push_tagged(k, JOB_TRUNCATED, words, l1id, tag, $urandom_range(frag.stored_words() - 1, 5));
        DMG_OVERSIZE: push_tagged(k, JOB_OVERSIZE, words, l1id, tag, $urandom_range(8, 1));
        DMG_NO_END: push_tagged(k, JOB_NO_END, words, l1id, tag);
        DMG_GARBAGE: begin
          push_tagged(k, JOB_GARBAGE, none, l1id, tag, $urandom_range(6, 1));
          push_tagged(k, JOB_SEND, words, l1id, tag);
        end
        DMG_DUPLICATE: begin
          push_tagged(k, JOB_DUPLICATE, words, l1id, tag);
          dup_sent[k]++;
        end
        DMG_SKIPPED: ;
        DMG_SILENT: begin
          int unsigned span;
          span = $urandom_range(3, 1);
          push_tagged(k, JOB_SILENT, none, l1id, -1, 1_000_000_000);
          push_tagged(k, JOB_SEND, words, l1id, tag);
          silent_left[k] = span - 1;
          if (span == 1) push_tagged(k, JOB_SILENT, none, l1id, -1, 0);
          cool[k] = span + 4;
          planned += span - 1;
        end
        default: push_tagged(k, JOB_SEND, words, l1id, -1);
      endcase
      if (damaged[k] && plan[k] != DMG_SILENT) cool[k] = 4;
    end
  end
  drain(600000 + timeout_cycles);

  // Verdict per damaged fragment, from the records and counters
  foreach (model.records[i]) index[model.records[i].l1id] = i;
  foreach (total[d]) begin
    total[d]   = 0;
    flagged[d] = 0;
  end
  counted = 0;
  hits = 0;
  foreach (damage_log[i]) begin
    damage_t d;
    rec_info_t info;
    bit ok;
    string why;
    d = damage_log[i];
    if (d.kind == DMG_VOID || d.kind == DMG_DUPLICATE) continue;
    total[d.kind]++;
    ok  = 1'b0;
    why = "no record";
    if (index.exists(d.l1id)) begin
      info = model.records[index[d.l1id]];
      case (d.kind)
        DMG_SKIPPED, DMG_SILENT, DMG_L1ID_PREV: begin
          ok  = info.tout && info.missing[d.link];
          why = $sformatf("tout %0b missing 0x%04h", info.tout, info.missing);
        end
        default: begin
          int unsigned bit_index;
          case (d.kind)
            DMG_L1ID: bit_index = ES_EVMM;
            DMG_BCID: bit_index = ES_BCMM;
            DMG_OVERSIZE: bit_index = ES_DOFL;
            default: bit_index = ES_IDTE;
          endcase
          ok = info.present[d.link] && info.summary[d.link][bit_index];
          why = $sformatf("present %0b summary 0x%02h", info.present[d.link], info.summary[d.link]);
        end
      endcase
    end
    if (ok) flagged[d.kind]++;
    else
      $display(
          "tb: miss: event 0x%08h link %0d kind %s (%s)", d.l1id, d.link, damage_name(d.kind), why
      );
  end

  // Duplicates are counted per link, together with L1IDs damaged to the
  // link's previous one
  for (int k = 0; k < LINKS; k++) begin
    logic [31:0] dup_count;
    if (dup_sent[k] == 0) continue;
    apb_read(REG_LINK_CNT + 16'(64 * k + 4 * LC_DUP), dup_count);
    dup_count = (dup_count > prev_sent[k]) ? dup_count - prev_sent[k] : 0;
    total[DMG_DUPLICATE] += dup_sent[k];
    flagged[DMG_DUPLICATE] += (dup_count < dup_sent[k]) ? dup_count : dup_sent[k];
    if (dup_count < dup_sent[k]) begin
      foreach (damage_log[i]) begin
        if (damage_log[i].kind == DMG_DUPLICATE && damage_log[i].link == k) begin
          $display("tb: miss: event 0x%08h link %0d kind duplicate (link DUP %0d of %0d sent)",
                   damage_log[i].l1id, k, dup_count, dup_sent[k]);
        end
      end
    end
  end

  foreach (total[d]) begin
    counted += total[d];
    hits += flagged[d];
    if (total[d] == 0) begin
      $display("tb: kind %s none drawn", damage_name(damage_e'(d)));
      continue;
    end
    $display("tb: kind %s %5d of %5d flagged", damage_name(damage_e'(d)), flagged[d], total[d]);
    $display("LRB-FIGURE top_robustness_flagged_pct_%s %.2f", damage_name(damage_e'(d)),
             100.0 * flagged[d] / total[d]);
  end
  $display("tb: L1ID damage %0d backward, %0d forward", l1id_backward, l1id_forward);
  pct = (counted > 0) ? 100.0 * hits / counted : 0.0;
  $display("tb: %0d of %0d fragments damaged (%.2f%%), %0d flagged", counted, fragments,
           100.0 * counted / fragments, hits);
  $display("LRB-FIGURE top_robustness_flagged_pct %.2f", pct);
  tb_check(counted > 0, "no damaged fragment was sent");
  tb_check(100 * counted >= 4 * fragments, $sformatf(
           "only %0d of %0d fragments damaged, target 5%%", counted, fragments));
  for (int d = 0; d < DAMAGE_KINDS; d++) begin
    tb_check(total[d] > 0 || events_n < 200, $sformatf(
             "damage kind %s never drawn", damage_name(damage_e'(d))));
  end
  tb_check(pct >= 99.0, $sformatf("%.2f%% of damaged fragments flagged, target 99%%", pct));
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_monitor
// ============================================================================

function automatic void send_typed_event(logic [L1ID_W-1:0] l1id, logic [TTYPE_W-1:0] ttype,
                                         event_opts_t opts, logic [LINKS-1:0] mask = ALL_LINKS);
  logic [BCID_W-1:0] bcid;
  bcid = BCID_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    if (!mask[k]) continue;
    frag = event_frag(k, l1id, bcid, ttype, opts);
    if (opts.skew > 0) push_gap(k, $urandom_range(opts.skew));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

// Waits until every selected record has been copied or skipped
task automatic wait_monitor_quiet();
  drain();
  while (mon_tvalid === 1'b1) @(posedge clk);
  repeat (16) @(posedge clk);
  model.mon_resolve(1'b1);
endtask

task automatic test_monitor();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  logic [TTYPE_W-1:0] types[4];
  longint unsigned copies_before;
  longint unsigned selected_before;
  longint unsigned emitted_before;
  logic [LINKS-1:0] short_mask;
  opts = default_opts();
  opts.max_data = 12;
  opts.skew = 4;
  types = '{8'h05, 8'h15, 8'h06, 8'hF4};
  l1id = 32'h0000_1000;
  reset_block();
  enable_nodes(16, 8);
  u_farm.latency_mean  = 120;
  u_mon_sink.ready_pct = 100;

  // Reset values and no copy
  expect_reg(REG_MON_SEL, 32'h0, '1, "MON_SEL at reset");
  expect_reg(REG_MON_PRESCALE, 32'h0, '1, "MON_PRESCALE at reset");
  for (int i = 0; i < 6; i++) send_typed_event(l1id++, types[i%4], opts);
  wait_monitor_quiet();
  tb_check(model.mon_selected == 0 && model.mon_copies == 0, "copies made at reset");

  // By trigger type: low nibble 5
  apb_write(REG_MON_SEL, (32'd1 << MON_ENABLE) | (32'h05 << 8) | 32'h0F);
  for (int i = 0; i < 24; i++) send_typed_event(l1id++, types[$urandom_range(3)], opts);
  wait_monitor_quiet();
  $display("tb: trigger type: %0d selected, %0d copied", model.mon_selected, model.mon_copies);
  tb_check(model.mon_copies > 0 && model.mon_copies == model.mon_selected,
           "trigger-type selection made no copy or skipped one with room");

  // By errors only: the trigger type never matches, records with an error
  // or a timeout are copied
  selected_before = model.mon_selected;
  copies_before   = model.mon_copies;
  apb_write(REG_TIMEOUT, 32'd2000);
  apb_write(REG_MON_SEL, (32'd1 << MON_ENABLE) | (32'd1 << MON_ERRORS) | (32'h00 << 8) | 32'hFF);
  opts.status_error_pct = 10;
  short_mask = ALL_LINKS;
  short_mask[LINKS-1] = 1'b0;
  for (int i = 0; i < 20; i++) begin
    send_typed_event(l1id++, types[$urandom_range(3)], opts, (i == 19) ? short_mask : ALL_LINKS);
  end
  opts.status_error_pct = 0;
  wait_monitor_quiet();

  // The link that missed the last event starts afresh
  set_links(short_mask);
  set_links(ALL_LINKS);
  $display("tb: errors: %0d selected, %0d copied", model.mon_selected - selected_before,
           model.mon_copies - copies_before);
  tb_check(model.mon_copies > copies_before, "error selection made no copy");
  begin
    rec_info_t info;
    tb_check(find_record(l1id - 1, info) && info.tout,
             "the event without its last link did not time out");
  end

  // Prescale 3, restarted by a second write
  selected_before = model.mon_selected;
  apb_write(REG_MON_SEL, (32'd1 << MON_ENABLE));
  apb_write(REG_MON_PRESCALE, 32'd3);
  for (int i = 0; i < 10; i++) send_typed_event(l1id++, types[i%4], opts);
  wait_monitor_quiet();
  apb_write(REG_MON_PRESCALE, 32'd3);
  for (int i = 0; i < 8; i++) send_typed_event(l1id++, types[i%4], opts);
  wait_monitor_quiet();
  $display("tb: prescale 3: %0d of 18 selected", model.mon_selected - selected_before);
  tb_check(model.mon_selected - selected_before == 7, $sformatf(
           "prescale 3 selected %0d of 10 + 8 records, expected 4 + 3",
           model.mon_selected - selected_before
           ));
  apb_write(REG_MON_PRESCALE, 32'd1);

  // Enable off with a selector that would match everything
  selected_before = model.mon_selected;
  apb_write(REG_MON_SEL, 32'h0001_0000);
  for (int i = 0; i < 8; i++) send_typed_event(l1id++, types[i%4], opts);
  wait_monitor_quiet();
  tb_check(model.mon_selected == selected_before, "records selected with ENABLE off");

  // Monitor output stalled: the records keep flowing, the FIFO fills and
  // later copies are skipped and counted
  selected_before = model.mon_selected;
  copies_before   = model.mon_copies;
  emitted_before  = model.emitted;
  apb_write(REG_MON_SEL, (32'd1 << MON_ENABLE));
  u_mon_sink.ready_pct = 0;
  repeat (4) @(posedge clk);
  for (int i = 0; i < 16; i++) send_typed_event(l1id++, types[i%4], fixed_opts(20, 2, 1));
  drain();
  tb_check(model.emitted - emitted_before == 16, $sformatf(
           "%0d of 16 records left with the monitor stalled", model.emitted - emitted_before));
  tb_check(model.mon_skips > 0 || model.mon_cands.size() > 0,
           "no copy skipped with the monitor stalled");
  u_mon_sink.ready_pct = 100;
  wait_monitor_quiet();
  $display("tb: stalled: %0d selected, %0d copied, %0d skipped in all",
           model.mon_selected - selected_before, model.mon_copies - copies_before, model.mon_skips);
  tb_check(model.mon_copies > copies_before, "no copy made before the stalled FIFO filled");
  tb_check(model.mon_skips > 0, "no copy skipped with the monitor stalled");

  // FIFO boundary with one link: 26 records of 19 beats and one of 18 fill
  // the 512 beats exactly, and a record of 6 beats after them is skipped
  selected_before = model.mon_selected;
  copies_before   = model.mon_copies;
  set_links(1);
  u_mon_sink.ready_pct = 0;
  repeat (100) @(posedge clk);
  for (int i = 0; i < 26; i++) send_typed_event(l1id++, types[i%4], fixed_opts(48, 2, 1), 1);
  send_typed_event(l1id++, types[0], fixed_opts(44, 2, 1), 1);
  send_typed_event(l1id++, types[1], fixed_opts(0, 0, 1), 1);
  drain();
  tb_check(model.mon_selected - selected_before == 28, $sformatf(
           "%0d of 28 one-link records selected", model.mon_selected - selected_before));
  u_mon_sink.ready_pct = 100;
  wait_monitor_quiet();
  $display("tb: FIFO boundary: %0d copied of 28", model.mon_copies - copies_before);
  tb_check(model.mon_copies - copies_before == 27, $sformatf(
           "%0d of 28 one-link records copied, expected 27 filling 512 beats",
           model.mon_copies - copies_before
           ));
  set_links(ALL_LINKS);

  // Random monitor backpressure under record backpressure
  u_mon_sink.ready_pct = 30;
  u_rec_sink.ready_pct = 70;
  for (int i = 0; i < 30; i++) begin
    wait_queue_below(4);
    send_typed_event(l1id++, types[$urandom_range(3)], opts);
  end
  u_mon_sink.ready_pct = 100;
  wait_monitor_quiet();
  $display("tb: %0d selected, %0d copied, %0d skipped", model.mon_selected, model.mon_copies,
           model.mon_skips);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_node_death
// ============================================================================

// Waits until the model has no decision entry left, or fails
task automatic wait_entries_free(longint unsigned limit);
  longint unsigned start;
  start = cycle;
  while (model.entries_in_use() > 0) begin
    repeat (64) @(posedge clk);
    if (cycle - start > limit) begin
      model.fail($sformatf(
                 "%0d decision entries still in use after %0d cycles", model.entries_in_use(), limit
                 ));
      break;
    end
  end
endtask

function automatic int unsigned count_overdue(bit forced);
  int unsigned n;
  n = 0;
  foreach (model.overdue_log[i]) if (model.overdue_log[i].forced == forced) n++;
  return n;
endfunction

task automatic test_node_death();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  rec_info_t first_records[$];
  logic [31:0] value;
  longint unsigned stale_before;
  int unsigned silent_node;
  int unsigned to_silent;
  opts = fixed_opts(6, 2, 1);
  silent_node = 0;
  l1id = 32'h0400_0010;
  reset_block();

  // Reassign mode, overdue after two units, dead after four misses
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd2);
  u_farm.latency_mean = 4000;
  u_farm.latency_dist = LAT_FIXED;
  u_farm.mode[silent_node] = NODE_SILENT;

  // The silent node alone takes four records
  enable_nodes(1, 4, silent_node);
  for (int i = 0; i < 4; i++) send_typed_event(l1id++, 8'h11, opts);
  wait_records(4);
  foreach (model.records[i]) first_records.push_back(model.records[i]);
  foreach (first_records[i]) begin
    tb_check(first_records[i].node == silent_node, $sformatf(
             "record 0x%08h went to node %0d", first_records[i].l1id, first_records[i].node));
  end
  enable_nodes(3, 3, 1);

  // Each overdue event moves to another node with a notice. The silent
  // node's late decisions, sent before the new nodes answer, carry the old
  // generation and are stale.
  begin
    longint unsigned start;
    start = cycle;
    while (count_overdue(1'b0) < 4 && cycle - start < 3 * DEC_UNIT) @(posedge clk);
  end
  stale_before = model.block_count[BC_DEC_STALE];
  foreach (first_records[i]) u_farm.send_decision(decision_word(first_records[i], 4'b0011));
  repeat (200) @(posedge clk);
  tb_check(model.block_count[BC_DEC_STALE] - stale_before == 4, $sformatf(
           "%0d of 4 late decisions stale", model.block_count[BC_DEC_STALE] - stale_before));
  wait_entries_free(5 * DEC_UNIT);
  drain();
  tb_check(count_overdue(1'b0) == 4, $sformatf("%0d reassignments, expected 4", count_overdue(1'b0)
           ));
  tb_check(count_overdue(1'b1) == 0, $sformatf(
           "%0d forced accepts in reassign mode", count_overdue(1'b1)));
  foreach (model.overdue_log[i]) begin
    tb_check(
        model.overdue_log[i].old_node == silent_node && model.overdue_log[i].node != silent_node
             && model.overdue_log[i].gen == 1,
        $sformatf(
        "reassignment of 0x%08h from node %0d to %0d generation %0d",
        model.overdue_log[i].l1id,
        model.overdue_log[i].old_node,
        model.overdue_log[i].node,
        model.overdue_log[i].gen
        ));
  end
  apb_read(REG_NODE_STAT + 16'(4 * silent_node), value);
  tb_check(value[16] == 1'b0 && value[15:8] == 8'd4 && value[7:0] == 8'd0, $sformatf(
           "NODE_STAT of the silent node 0x%08h after four misses, expected dead, 4 misses", value
           ));


  // The dead node gets no record
  to_silent = 0;
  for (int i = 0; i < 12; i++) send_typed_event(l1id++, 8'h12, opts);
  drain();
  for (int i = 4; i < model.records.size(); i++) begin
    if (model.records[i].node == silent_node) to_silent++;
  end
  tb_check(to_silent == 0, $sformatf("%0d records to the dead node", to_silent));
  check_quiet_registers(1'b0);

  // Revived, it answers again and takes records
  u_farm.mode[silent_node] = NODE_ANSWER;
  apb_write(REG_NODE_REVIVE, 32'(silent_node));
  repeat (8) @(posedge clk);
  apb_read(REG_NODE_STAT + 16'(4 * silent_node), value);
  tb_check(value[16] == 1'b1, $sformatf("NODE_STAT 0x%08h after NODE_REVIVE", value));
  for (int i = 0; i < 12; i++) send_typed_event(l1id++, 8'h13, opts);
  drain();
  to_silent = 0;
  for (int i = 16; i < model.records.size(); i++) begin
    if (model.records[i].node == silent_node) to_silent++;
  end
  tb_check(to_silent > 0, "the revived node got no record");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_force_accept
// ============================================================================

task automatic test_force_accept();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  logic [31:0] value;
  int unsigned silent_node;
  opts = fixed_opts(5, 1, 0);
  silent_node = 2;
  l1id = 32'h0000_7000;
  reset_block();

  // Force-accept mode, overdue after two units
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd2);
  u_farm.latency_mean = 200;
  u_farm.latency_dist = LAT_UNIFORM;
  u_farm.mode[silent_node] = NODE_SILENT;
  enable_nodes(1, 3, silent_node);
  for (int i = 0; i < 3; i++) send_typed_event(l1id++, 8'h21, opts);
  wait_records(3);
  enable_nodes(2, 3, 0);
  for (int i = 0; i < 10; i++) send_typed_event(l1id++, 8'h22, opts);
  wait_entries_free(4 * DEC_UNIT);
  drain();
  tb_check(count_overdue(1'b1) == 3, $sformatf("%0d forced accepts, expected 3", count_overdue(1'b1)
           ));
  tb_check(count_overdue(1'b0) == 0, "notice in force-accept mode");
  expect_reg(REG_DEC_USED, 32'd0, '1, "after the forced accepts");
  apb_read(REG_NODE_STAT + 16'(4 * silent_node), value);
  tb_check(value[16] == 1'b1 && value[15:8] == 8'd3 && value[7:0] == 8'd0, $sformatf(
           "NODE_STAT of the silent node 0x%08h after three forced accepts", value));
  check_quiet_registers(1'b0);

  // Reassign mode without reassignments left: forced at once
  apb_write(REG_CTRL, 32'd0);
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd0 << 12) | 32'd2);
  apb_write(REG_NODE_CFG + 16'(4 * 0), 32'h0);
  apb_write(REG_NODE_CFG + 16'(4 * 1), 32'h0);
  for (int i = 0; i < 1; i++) send_typed_event(l1id++, 8'h23, opts);
  wait_records(model.emitted + 1);
  enable_nodes(2, 3, 0);
  wait_entries_free(4 * DEC_UNIT);
  drain();
  tb_check(count_overdue(1'b1) == 4 && count_overdue(1'b0) == 0, $sformatf(
           "%0d forced accepts and %0d notices with MAX_REASSIGN 0, expected 4 and 0",
           count_overdue(
               1'b1
           ),
           count_overdue(
               1'b0
           )
           ));
  apb_read(REG_NODE_STAT + 16'(4 * silent_node), value);
  tb_check(value[16] == 1'b0 && value[15:8] == 8'd4, $sformatf(
           "NODE_STAT of the silent node 0x%08h after four misses", value));
  check_quiet_registers(1'b0);

  // One reassignment allowed, to another silent node: the event is taken
  // over with generation 1, is overdue again a full period later and is
  // then force-accepted from the second node
  apb_write(REG_NODE_REVIVE, 32'(silent_node));
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd1 << 12) | 32'd2);
  apb_write(REG_NODE_CFG + 16'(4 * 0), 32'h0);
  apb_write(REG_NODE_CFG + 16'(4 * 1), 32'h0);
  u_farm.mode[3] = NODE_SILENT;
  send_typed_event(l1id++, 8'h24, opts);
  wait_records(model.emitted + 1);
  enable_nodes(1, 3, 3);
  wait_entries_free(6 * DEC_UNIT);
  tb_check(count_overdue(1'b0) == 1 && count_overdue(1'b1) == 5, $sformatf(
           "%0d notices and %0d forced accepts with MAX_REASSIGN 1, expected 1 and 5",
           count_overdue(
               1'b0
           ),
           count_overdue(
               1'b1
           )
           ));
  if (model.overdue_log.size() > 0) begin
    overdue_info_t last;
    last = model.overdue_log[$];
    tb_check(last.forced && last.node == 3 && last.gen == 1, $sformatf(
             "last overdue action on 0x%08h: forced %0b node %0d generation %0d",
             last.l1id,
             last.forced,
             last.node,
             last.gen
             ));
  end

  // No other node eligible: forced at once in reassign mode
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd2);
  apb_write(REG_NODE_CFG + 16'(4 * 3), 32'h0);
  send_typed_event(l1id++, 8'h25, opts);
  wait_records(model.emitted + 1);
  wait_entries_free(4 * DEC_UNIT);
  tb_check(count_overdue(1'b0) == 1 && count_overdue(1'b1) == 6, $sformatf(
           "%0d notices and %0d forced accepts with no other node eligible, expected 1 and 6",
           count_overdue(
               1'b0
           ),
           count_overdue(
               1'b1
           )
           ));
  enable_nodes(2, 3, 0);
  drain();
  check_quiet_registers(1'b0);
endtask
