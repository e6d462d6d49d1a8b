// ============================================================================
// lrb_tb_bound_tests.svh
// Every fragment leaves once the links stop
// ============================================================================

// ============================================================================
// Settings and sent fragments
// ============================================================================

// Cycles allowed past the bounds of the specification before the block is
// judged. They cover the commit of the last fragments, held fragments of
// other links sent first, closes and releases in the slot pipeline, and one
// record per link queued on the stream. The margin must stay well below
// TIMEOUT, or a hold time-out one TIMEOUT late would still pass.
localparam longint unsigned BOUND_MARGIN = 512;

// First record beat after the event's slot closes, record stream idle
localparam longint unsigned BOUND_RECORD_LATENCY = 48;

// Share of fragments that a link damages or loses, in percent
localparam int unsigned BOUND_FAULT_PCT = 3;

// Events without faults around an ECR, a mask change and the ends of the run
localparam int unsigned BOUND_CALM = 5;

localparam logic [31:0] BOUND_TAG = 32'hB000_0000;

typedef enum int {
  BOUND_CLEAN,
  BOUND_FORWARD,
  BOUND_FAR,
  BOUND_BACKWARD,
  BOUND_PREVIOUS,
  BOUND_DUPLICATE,
  BOUND_ALONE,
  BOUND_MASKED,
  BOUND_TAIL_FORWARD,
  BOUND_TAIL_SOLO,
  BOUND_TAIL_BACKWARD,
  BOUND_TAIL_FAR
} bound_kind_e;

localparam int unsigned BOUND_KINDS = 12;

// Sent fragments by tag, which each carries as its detector event type
word_q_t bound_words[logic [31:0]];
int unsigned bound_link[logic [31:0]];
int unsigned bound_copies[logic [31:0]];
bound_kind_e bound_kind[logic [31:0]];
logic [L1ID_W-1:0] bound_event[logic [31:0]];
int unsigned bound_found[logic [31:0]];
int unsigned bound_serial = 0;
int unsigned bound_kind_count[BOUND_KINDS];
int unsigned bound_lost_one = 0;
int unsigned bound_lost_all = 0;

// Links of the last tail that end on a fragment held ahead of L + 1
logic [LINKS-1:0] bound_holders = '0;

// Last link word and last record beat seen at the ports
longint unsigned bound_last_word = 0;
longint unsigned bound_last_beat = 0;

always @(posedge clk) begin
  if ((|link_valid) === 1'b1) bound_last_word <= cycle;
  if (rec_tvalid === 1'b1 && rec_tready === 1'b1) bound_last_beat <= cycle;
end

function automatic string bound_kind_name(bound_kind_e kind);
  case (kind)
    BOUND_CLEAN:         return "clean";
    BOUND_FORWARD:       return "forward in the window";
    BOUND_FAR:           return "outside the window";
    BOUND_BACKWARD:      return "backward";
    BOUND_PREVIOUS:      return "previous L1ID";
    BOUND_DUPLICATE:     return "duplicated";
    BOUND_ALONE:         return "alone in its event";
    BOUND_MASKED:        return "sent while disabled";
    BOUND_TAIL_FORWARD:  return "last, forward";
    BOUND_TAIL_SOLO:     return "last, alone after a skip";
    BOUND_TAIL_BACKWARD: return "last, backward";
    BOUND_TAIL_FAR:      return "last, outside the window";
    default:             return "?";
  endcase
endfunction

function automatic longint unsigned bound_now();
  return g_link[0].u_bfm.cycles;
endfunction

// One fragment of event event_l1id on link k carrying l1id, sent from link
// cycle at
function automatic void bound_send(
    int k, logic [L1ID_W-1:0] event_l1id, logic [L1ID_W-1:0] l1id, bound_kind_e kind,
    logic [BCID_W-1:0] bcid, logic [TTYPE_W-1:0] ttype, event_opts_t opts, longint unsigned at);
  lrb_frag frag;
  logic [31:0] tag;
  tag = BOUND_TAG | 32'(bound_serial);
  bound_serial++;
  frag = event_frag(k, l1id, bcid, ttype, opts);
  frag.evtype = tag;
  bound_words[tag] = frag.stored();
  bound_link[tag] = k;
  bound_copies[tag] = (kind == BOUND_DUPLICATE) ? 2 : 1;
  bound_kind[tag] = kind;
  bound_event[tag] = event_l1id;
  bound_found[tag] = 0;
  bound_kind_count[kind]++;
  push_plain(k, JOB_AT, int'(at));
  if (opts.skew > 0) push_gap(k, $urandom_range(opts.skew));
  push_job(k, (kind == BOUND_DUPLICATE) ? JOB_DUPLICATE : JOB_SEND, frag.build());
endfunction

// Every link is idle around the write, so each word is sent either
// enabled or disabled and no slot opens while the assembler's copy of
// LINK_EN moves
task automatic bound_set_mask(logic [LINKS-1:0] mask);
  wait_links();
  repeat (64) @(posedge clk);
  set_links(mask);
  repeat (64) @(posedge clk);
endtask

// ============================================================================
// Conservation
// ============================================================================

// Fragment of link k found in the record of l1id
function automatic void bound_match(int k, logic [L1ID_W-1:0] l1id, word_q_t words);
  logic [31:0] tag;
  bit same;
  if (words.size() <= HDR_POS_EVTYPE) begin
    model.fail($sformatf(
               "bound: record 0x%08h link %0d holds %0d words, no fragment sent was that short",
               l1id,
               k,
               words.size()
               ));
    return;
  end
  tag = words[HDR_POS_EVTYPE];
  if (!bound_words.exists(tag) || bound_link[tag] != k) begin
    model.fail($sformatf(
               "bound: record 0x%08h link %0d holds a fragment that link never sent (tag 0x%08h)",
               l1id,
               k,
               tag
               ));
    return;
  end
  same = words.size() == bound_words[tag].size();
  foreach (words[i]) if (same && words[i] !== bound_words[tag][i]) same = 1'b0;
  tb_check(same, $sformatf(
           "bound: record 0x%08h link %0d fragment 0x%08h differs from the words sent", l1id, k, tag
           ));
  tb_check(bound_kind[tag] != BOUND_MASKED, $sformatf(
           "bound: record 0x%08h link %0d holds fragment 0x%08h, sent while the link was disabled",
           l1id,
           k,
           tag
           ));
  bound_found[tag]++;
endfunction

// Records captured by the sink, each fragment matched to its tag. Returns
// the number of records.
function automatic int unsigned bound_records();
  int unsigned records;
  int unsigned index;
  int unsigned l1id_count[logic [L1ID_W-1:0]];
  foreach (bound_found[tag]) bound_found[tag] = 0;
  records = 0;
  index   = 0;
  while (index < u_rec_sink.beat_q.size()) begin
    axis_beat_t packet[$];
    logic [BEAT_W-1:0] header;
    logic [L1ID_W-1:0] l1id;
    logic [MAX_LINKS-1:0] present;
    int unsigned position;
    packet.delete();
    while (index < u_rec_sink.beat_q.size()) begin
      packet.push_back(u_rec_sink.beat_q[index]);
      index++;
      if (packet[$].tlast) break;
    end
    if (!packet[$].tlast) begin
      model.fail("bound: the record stream stopped inside a packet");
      break;
    end
    header = packet[0].tdata;
    if (header[115:112] == 4'd2) continue;
    l1id = header[31:0];
    present = header[95:80];
    records++;
    if (header[115:112] != 4'd1 || packet.size() < 3) begin
      model.fail($sformatf(
                 "bound: packet of %0d beats with kind %0d", packet.size(), header[115:112]));
      continue;
    end
    if (l1id_count.exists(l1id)) l1id_count[l1id]++;
    else l1id_count[l1id] = 1;
    position = 3;
    for (int k = 0; k < LINKS; k++) begin
      word_q_t words;
      int unsigned n;
      words.delete();
      if (!present[k]) continue;
      n = packet[1].tdata[8*k+:8];
      for (int w = 0; w < n; w++) begin
        if (position + w / 4 < packet.size()) begin
          words.push_back(packet[position+w/4].tdata[32*(w%4)+:32]);
        end
      end
      position += ceil4(n);
      bound_match(k, l1id, words);
    end
    tb_check(position == packet.size(), $sformatf(
             "bound: record 0x%08h has %0d beats, its word counts give %0d",
             l1id,
             packet.size(),
             position
             ));
  end
  foreach (l1id_count[x]) begin
    tb_check(l1id_count[x] == 1, $sformatf("bound: %0d records of 0x%08h", l1id_count[x], x));
  end
  return records;
endfunction

// Read from the block: placed fragments and the drop counters of link k
task automatic bound_read_link(int k, output logic [31:0] placed, output logic [31:0] dropped,
                               output string text);
  logic [31:0] value[LINK_COUNTERS];
  int unsigned counters[6];
  counters = '{LC_FRAGS, LC_SHORT, LC_DUP, LC_LATE, LC_WINDOW, LC_FOREIGN};
  foreach (counters[i]) begin
    apb_read(REG_LINK_CNT + 16'(64 * k + 4 * counters[i]), value[counters[i]]);
  end
  placed = value[LC_FRAGS];
  dropped = value[LC_SHORT] + value[LC_DUP] + value[LC_LATE] + value[LC_WINDOW] + value[LC_FOREIGN];
  text = $sformatf(
      "DUP %0d, LATE %0d, WINDOW %0d, SHORT %0d, FOREIGN %0d",
      value[LC_DUP],
      value[LC_LATE],
      value[LC_WINDOW],
      value[LC_SHORT],
      value[LC_FOREIGN]
  );
endtask

// Every fragment sent on an enabled link is in exactly one record or in a
// drop counter, every opened slot has left and every page is free
task automatic bound_conserve(longint unsigned stop, output bit ok);
  int unsigned records;
  int unsigned errors_before;
  logic [31:0] value;
  errors_before = model.errors;
  records = bound_records();

  foreach (bound_found[tag]) begin
    tb_check(bound_found[tag] <= bound_copies[tag], $sformatf(
             "bound: link %0d fragment 0x%08h of 0x%08h in %0d records, sent %0d times",
             bound_link[tag],
             tag,
             bound_event[tag],
             bound_found[tag],
             bound_copies[tag]
             ));
  end

  for (int k = 0; k < LINKS; k++) begin
    logic [31:0] placed;
    logic [31:0] dropped;
    longint unsigned sent;
    longint unsigned found;
    string text;
    sent  = 0;
    found = 0;
    foreach (bound_link[tag]) begin
      if (bound_link[tag] != k || bound_kind[tag] == BOUND_MASKED) continue;
      sent += bound_copies[tag];
      found += bound_found[tag];
    end
    bound_read_link(k, placed, dropped, text);
    $display("tb: bound: link %0d sent %0d, %0d in records, FRAGS %0d, %s", k, sent, found, placed,
             text);
    tb_check(
        placed == found, $sformatf(
        "bound: link %0d FRAGS reads %0d, %0d of its fragments are in records", k, placed, found));
    tb_check(sent == found + dropped, $sformatf(
             "bound: link %0d sent %0d fragments, %0d are in records and %0d counted as dropped (%s), %0d cycles after its last word",
             k,
             sent,
             found,
             dropped,
             text,
             cycle - stop
             ));
    if (sent != found + dropped) begin
      int unsigned listed;
      listed = 0;
      foreach (bound_link[tag]) begin
        if (bound_link[tag] != k || bound_kind[tag] == BOUND_MASKED) continue;
        if (bound_found[tag] >= bound_copies[tag] || listed >= 16) continue;
        $display(
            "tb: bound: link %0d fragment 0x%08h (%s) carrying 0x%08h for 0x%08h is in no record",
            k, tag, bound_kind_name(bound_kind[tag]), bound_words[tag][HDR_POS_L1ID],
            bound_event[tag]);
        listed++;
      end
    end
  end

  apb_read(REG_BLOCK_CNT + 16'(4 * BC_RECORDS), value);
  tb_check(value == records, $sformatf(
           "bound: RECORDS reads %0d, %0d records left on the stream", value, records));
  apb_read(REG_SLOTS_USED, value);
  tb_check(value == 0, $sformatf(
           "bound: SLOTS_USED reads %0d %0d cycles after the last link word", value, cycle - stop));
  apb_read(REG_FREE_PAGES, value);
  tb_check(value == CFG.pages, $sformatf(
           "bound: FREE_PAGES reads %0d of %0d %0d cycles after the last link word",
           value,
           CFG.pages,
           cycle - stop
           ));
  tb_check(!rec_in_packet, "bound: a record is still on the stream");
  ok = model.errors == errors_before;
  $display("tb: bound: %0d records, the last beat %0d cycles after the last link word", records,
           bound_last_beat > stop ? bound_last_beat - stop : 0);
endtask

// ============================================================================
// Tail and judgment
// ============================================================================

// One link ends on a forward-damaged L1ID and another skips the last event
// and sends the one after it alone, so both hold a fragment ahead of L + 1
// after G moved, and no slot of its L1ID opens before the hold time-out.
// Other links may do the same, end on a backward-damaged L1ID held behind
// L, or end on a candidate that lapses. In some tails the event before the
// last is lost everywhere, so G stays at L.
task automatic bound_tail(inout logic [L1ID_W-1:0] l1id, inout longint unsigned at,
                          input longint unsigned period, input int unsigned step,
                          input event_opts_t opts);
  bound_kind_e fate[LINKS];
  bit tail_lost;
  int draw_tail;
  tail_lost = $urandom_range(2) == 0;
  if ($value$plusargs("tail_lost=%d", draw_tail)) tail_lost = draw_tail != 0;
  foreach (fate[k]) fate[k] = BOUND_CLEAN;
  bound_holders = '0;
  if (LINKS >= 3) begin
    int forward;
    int solo;
    bit clean;
    forward = $urandom_range(LINKS - 1);
    solo = (forward + 1 + $urandom_range(LINKS - 2)) % LINKS;
    clean = 1'b0;
    for (int k = 0; k < LINKS; k++) begin
      int unsigned draw;
      draw = $urandom_range(9);
      if (k == forward) fate[k] = BOUND_TAIL_FORWARD;
      else if (k == solo) fate[k] = BOUND_TAIL_SOLO;
      else if (draw < 2) fate[k] = BOUND_TAIL_FORWARD;
      else if (draw < 4) fate[k] = BOUND_TAIL_SOLO;
      else if (draw == 4) fate[k] = BOUND_TAIL_BACKWARD;
      else if (draw == 5) fate[k] = BOUND_TAIL_FAR;
      clean |= fate[k] == BOUND_CLEAN;
      bound_holders[k] = fate[k] inside {BOUND_TAIL_FORWARD, BOUND_TAIL_SOLO};
    end
    for (int k = 0; k < LINKS && !clean; k++) begin
      if (k != forward && k != solo) begin
        fate[k] = BOUND_CLEAN;
        clean   = 1'b1;
      end
    end
  end
  $display("tb: bound: tail from 0x%08h%s", l1id,
           tail_lost ? ", the third event lost everywhere" : "");
  for (int i = 0; i < 5; i++) begin
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    longint unsigned late;
    wait_queue_below(4);
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    late  = at + (tail_lost ? 600 : 150) - (i == 4 ? period : 0);
    for (int k = 0; k < LINKS; k++) begin
      if (i < 2 || (i == 2 && !tail_lost)) begin
        bound_send(k, l1id, l1id, BOUND_CLEAN, bcid, ttype, opts, at);
      end else if (i == 3 && fate[k] == BOUND_CLEAN) begin
        bound_send(k, l1id, l1id, BOUND_CLEAN, bcid, ttype, opts, at);
      end else if (i == 3 && fate[k] == BOUND_TAIL_FORWARD) begin
        logic [L1ID_W-1:0] bad;
        bad = l1id + $urandom_range(step, 1);
        $display("tb: bound: link %0d ends on 0x%08h for 0x%08h", k, bad, l1id);
        bound_send(k, l1id, bad, BOUND_TAIL_FORWARD, bcid, ttype, opts, late);
      end else if (i == 3 && fate[k] == BOUND_TAIL_BACKWARD) begin
        logic [L1ID_W-1:0] bad;
        bad = l1id - $urandom_range(step, 2);
        $display("tb: bound: link %0d ends on 0x%08h for 0x%08h", k, bad, l1id);
        bound_send(k, l1id, bad, BOUND_TAIL_BACKWARD, bcid, ttype, opts, late);
      end else if (i == 3 && fate[k] == BOUND_TAIL_FAR) begin
        logic [L1ID_W-1:0] bad;
        bad = l1id ^ (L1ID_W'(1) << $urandom_range(23, $clog2(CFG.slots) + 2));
        $display("tb: bound: link %0d ends on 0x%08h for 0x%08h", k, bad, l1id);
        bound_send(k, l1id, bad, BOUND_TAIL_FAR, bcid, ttype, opts, late);
      end else if (i == 4 && fate[k] == BOUND_TAIL_SOLO) begin
        $display("tb: bound: link %0d skips 0x%08h and ends on 0x%08h alone", k, l1id - 1, l1id);
        bound_send(k, l1id, l1id, BOUND_TAIL_SOLO, bcid, ttype, opts, late);
      end
    end
    if (i < 4) at += period;
    l1id++;
  end
endtask

// Every link stopped: wait past the hold time-out at 2 x TIMEOUT + 2, the
// closure of the slot that the held fragment opens where another link holds
// its L1ID (section 5.4) and the record latency, then judge from the ports.
// A held fragment that no other link holds and no open slot holds is
// dropped into WINDOW by its time-out, which the conservation counts. The output streams are ready
// throughout the wait. With +tail_timeout_write, TIMEOUT is written half
// way through the first TIMEOUT of the holds, or with second set half way
// through the second, which then counts from the end of the first at the
// new value. The new value is at least four fifths of the old one, so that
// no hold, three-quarter release or slot falls due at the write itself.
// With +tail_disable, one link that holds a fragment is disabled half way
// through the first TIMEOUT, and enabled again after the judgment.
task automatic bound_judge(longint unsigned timeout_cycles, bit second = 1'b0);
  longint unsigned stop;
  longint unsigned limit;
  longint unsigned held;
  longint unsigned written;
  int unsigned ready[4];
  int disabled;
  bit ok;
  wait_links();
  stop = bound_last_word;
  ready = '{u_rec_sink.ready_pct, u_mon_sink.ready_pct, u_req_sink.ready_pct, u_dec_sink.ready_pct};
  u_rec_sink.ready_pct = 100;
  u_mon_sink.ready_pct = 100;
  u_req_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;

  written = timeout_cycles;
  held = 2 * timeout_cycles;
  disabled = -1;
  if ($test$plusargs("tail_timeout_write") || $test$plusargs("tail_disable")) begin
    while (cycle < stop + timeout_cycles / 2) @(posedge clk);
  end
  if ($test$plusargs("tail_disable") && bound_holders != '0) begin
    for (int k = LINKS - 1; k >= 0; k--) if (bound_holders[k]) disabled = k;
    $display("tb: bound: link %0d disabled at %0d while it holds its last fragment", disabled,
             cycle);
    set_links(ALL_LINKS & ~(LINKS'(1) << disabled));
  end
  if ($test$plusargs("tail_timeout_write")) begin
    written = timeout_cycles * 4 / 5 + $urandom_range(timeout_cycles * 7 / 10);
    if (second) begin
      while (cycle < stop + timeout_cycles + timeout_cycles / 2) @(posedge clk);
      held = timeout_cycles + written;
    end else begin
      held = 2 * written;
    end
    $display("tb: bound: TIMEOUT written to %0d at %0d, in the %s TIMEOUT of the holds", written,
             cycle, second ? "second" : "first");
    apb_write(REG_TIMEOUT, 32'(written));
  end

  limit = stop + BOUND_RECORD_LATENCY + held + 2 + written + 2 * CFG.slots + 5 +
      BOUND_RECORD_LATENCY + BOUND_MARGIN;
  $display("tb: bound: last link word at %0d, judged at %0d", stop, limit);
  while (cycle < limit) @(posedge clk);
  for (int c = 0; c < BOUND_KINDS; c++) begin
    $display("tb: bound: %0d fragments %s", bound_kind_count[c], bound_kind_name(bound_kind_e'(c)));
  end
  $display("tb: bound: %0d events lost on one link, %0d on every link", bound_lost_one,
           bound_lost_all);
  bound_conserve(stop, ok);

  // What the block still held, a long time later
  if (!ok) begin
    logic [31:0] slots_used;
    logic [31:0] free_pages;
    int unsigned packets;
    packets = u_rec_sink.queued_packets;
    while (cycle < limit + 8 * (timeout_cycles + written)) @(posedge clk);
    apb_read(REG_SLOTS_USED, slots_used);
    apb_read(REG_FREE_PAGES, free_pages);
    $display(
        "tb: bound: %0d cycles after the last link word, %0d more packets, SLOTS_USED %0d, FREE_PAGES %0d of %0d",
        cycle - stop, u_rec_sink.queued_packets - packets, slots_used, free_pages, CFG.pages);
  end
  if (written != timeout_cycles) apb_write(REG_TIMEOUT, 32'(timeout_cycles));
  if (disabled >= 0) bound_set_mask(ALL_LINKS);
  u_rec_sink.ready_pct = ready[0];
  u_mon_sink.ready_pct = ready[1];
  u_req_sink.ready_pct = ready[2];
  u_dec_sink.ready_pct = ready[3];
endtask

// ============================================================================
// top_bound_*
// ============================================================================

// Random traffic with the faults of the specification, then a tail in which
// links hold their last fragment ahead of L + 1 after G has moved, and no
// further word on any link
task automatic test_bound();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  logic [LINKS-1:0] enabled;
  int unsigned events_n;
  int unsigned ecr_at[2];
  int unsigned mask_start[2];
  int unsigned mask_end[2];
  logic [LINKS-1:0] mask_links[2];
  int unsigned cool[LINKS];
  int unsigned calm_until;
  int unsigned step;
  int unsigned quiet;
  longint unsigned timeout_cycles;
  longint unsigned period;
  longint unsigned at;

  step = CFG.slots / 8;
  events_n = 600;
  void'($value$plusargs("events=%d", events_n));
  timeout_cycles = 2000 + $urandom_range(2000);
  void'($value$plusargs("timeout=%d", timeout_cycles));

  // Events open within one TIMEOUT stay below half the slots, and the
  // record stream keeps up with a fragment of about 40 words per link
  period = 2 * timeout_cycles / CFG.slots + 20;
  if (period < LINKS * 10 + 64) period = LINKS * 10 + 64;

  // No event may time out near a mask change, because its missing bitmap
  // takes the mask of the sweep's visit, which the ports do not show
  quiet = (timeout_cycles + 2 * CFG.slots + 1000) / period + BOUND_CALM;
  if (events_n < 3 * (step + quiet + 6 * BOUND_CALM + 40)) begin
    events_n = 3 * (step + quiet + 6 * BOUND_CALM + 40);
  end

  opts = default_opts();
  opts.max_data = 24;
  opts.max_status = 3;
  opts.skew = 6;
  foreach (bound_kind_count[i]) bound_kind_count[i] = 0;

  reset_block();
  enable_nodes(16, 3);
  apb_write(REG_TIMEOUT, 32'(timeout_cycles));
  u_farm.latency_mean  = 50 + $urandom_range(200);
  u_farm.latency_dist  = LAT_EXP;
  u_rec_sink.ready_pct = 70 + $urandom_range(25);
  u_mon_sink.ready_pct = 50;
  u_req_sink.ready_pct = 60;
  u_dec_sink.ready_pct = 60 + $urandom_range(40);
  u_rec_sink.beat_q.delete();
  u_rec_sink.queued_packets = 0;
  u_rec_sink.capture = 1'b1;

  // Plan: two ECRs, and in each third before them one mask window of one
  // or two links
  ecr_at[0] = events_n / 3;
  ecr_at[1] = 2 * events_n / 3;
  for (int w = 0; w < 2; w++) begin
    int unsigned lo;
    int unsigned first;
    lo = w * events_n / 3 + step + quiet + 2 * BOUND_CALM;
    mask_start[w] = lo + $urandom_range(events_n / 3 - step - quiet - 5 * BOUND_CALM - 20);
    mask_end[w] = mask_start[w] + 4 + $urandom_range(12);
    first = $urandom_range(LINKS - 1);
    mask_links[w] = LINKS'(1) << first;
    if (LINKS > 2 && $urandom_range(2) == 0) mask_links[w][(first+1)%LINKS] = 1'b1;
  end
  $display("tb: bound: TIMEOUT %0d, %0d events one every %0d cycles, ECRs at %0d and %0d",
           timeout_cycles, events_n, period, ecr_at[0], ecr_at[1]);
  for (int w = 0; w < 2; w++) begin
    $display("tb: bound: links 0x%04h disabled from event %0d to %0d", mask_links[w],
             mask_start[w], mask_end[w]);
  end

  // Main traffic
  l1id = {8'($urandom_range(200, 1)), 24'($urandom_range(4096, 64))};
  enabled = ALL_LINKS;
  foreach (cool[k]) cool[k] = 0;
  calm_until = 8;
  at = bound_now() + 100;
  for (int i = 0; i < events_n; i++) begin
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    int unsigned draw;
    bit calm;

    for (int w = 0; w < 2; w++) begin
      if (i == mask_start[w]) begin
        enabled &= ~mask_links[w];
        bound_set_mask(enabled);
      end
      if (i == mask_end[w]) begin
        enabled |= mask_links[w];
        bound_set_mask(enabled);
        calm_until = i + BOUND_CALM;
      end
    end
    if (at < bound_now() + 50) at = bound_now() + 50;

    // The links also stop once before the second ECR
    if (i == ecr_at[1]) begin
      bound_tail(l1id, at, period, step, opts);
      bound_judge(timeout_cycles);
      at = bound_now() + 100;
    end
    if (i == ecr_at[0] || i == ecr_at[1]) begin
      l1id = {l1id[31:24] + 8'd1, 24'h0};
      calm_until = i + step + BOUND_CALM;
    end
    calm = i < calm_until || i + BOUND_CALM + 1 >= events_n ||
        (i + BOUND_CALM + 1 >= ecr_at[1] && i < ecr_at[1]);
    for (int w = 0; w < 2; w++) begin
      if (i + quiet >= mask_start[w] && i < mask_start[w]) calm = 1'b1;
    end
    wait_queue_below(4);
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    draw  = calm ? 100 : $urandom_range(99);

    // Event lost on every link, or on every link but one
    if (draw < 3) begin
      bound_lost_all++;
      calm_until = i + BOUND_CALM;
    end else if (draw < 6) begin
      int lone;
      do lone = $urandom_range(LINKS - 1); while (!enabled[lone]);
      for (int k = 0; k < LINKS; k++) begin
        if (!enabled[k]) bound_send(k, l1id, l1id, BOUND_MASKED, bcid, ttype, opts, at);
        else if (k == lone) bound_send(k, l1id, l1id, BOUND_ALONE, bcid, ttype, opts, at);
      end
      calm_until = i + BOUND_CALM;
    end else begin
      for (int k = 0; k < LINKS; k++) begin
        int unsigned fault;
        if (!enabled[k]) begin
          bound_send(k, l1id, l1id, BOUND_MASKED, bcid, ttype, opts, at);
          continue;
        end
        if (cool[k] > 0) cool[k]--;
        fault = (calm || cool[k] > 0 || $urandom_range(99) >= BOUND_FAULT_PCT) ? 100 :
            $urandom_range(99);
        if (fault < 100) cool[k] = BOUND_CALM;
        if (fault < 30) begin
          bound_lost_one++;
        end else if (fault < 45) begin
          bound_send(k, l1id, l1id + $urandom_range(step, 2), BOUND_FORWARD, bcid, ttype, opts, at);
        end else if (fault < 60) begin
          logic [L1ID_W-1:0] flip;
          flip = L1ID_W'(1) << $urandom_range(23, $clog2(CFG.slots) + 2);
          bound_send(k, l1id, l1id ^ flip, BOUND_FAR, bcid, ttype, opts, at);
        end else if (fault < 75) begin
          bound_send(k, l1id, l1id - $urandom_range(step, 2), BOUND_BACKWARD, bcid, ttype, opts,
                     at);
        end else if (fault < 85) begin
          bound_send(k, l1id, l1id - 1, BOUND_PREVIOUS, bcid, ttype, opts, at);
        end else if (fault < 100) begin
          bound_send(k, l1id, l1id, BOUND_DUPLICATE, bcid, ttype, opts, at);
        end else begin
          bound_send(k, l1id, l1id, BOUND_CLEAN, bcid, ttype, opts, at);
        end
      end
    end
    at += period;
    l1id++;
  end

  bound_tail(l1id, at, period, step, opts);
  bound_judge(timeout_cycles, 1'b1);

  // The reference model's own checks, as in every test
  drain(20000 + 8 * timeout_cycles);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_bound_test(string name);
  return name.substr(0, 9) == "top_bound_";
endfunction

task automatic run_bound_test(string name);
  if (!is_bound_test(name)) $fatal(1, "tb: no bound test named %s", name);
  test_bound();
endtask
