// ============================================================================
// lrb_tb_req_tests.svh
// Request stream tests of the RoIB-R build
// ============================================================================

// ============================================================================
// Table contents
// ============================================================================

int unsigned req_space = 2048;
logic [31:0] req_map[MAP_ENTRIES];
int unsigned req_servers[ROB_LIMIT];

// Map entries by half of the map: the lower half takes CP words, the upper
// half the words of jet links
typedef struct {
  int unsigned first_lo;
  int unsigned first_hi;
  int unsigned cp_count_lo;
  int unsigned cp_count_hi;
  int unsigned jet_count_lo;
  int unsigned jet_count_hi;
  int unsigned zero_pct;
  int unsigned beyond_pct;
} map_opts_t;

// e/gamma RoIs over 13 to 16 ROBs, others over about 18
function automatic map_opts_t default_map(int unsigned space);
  map_opts_t opts;
  opts.first_lo     = 0;
  opts.first_hi     = space - 1;
  opts.cp_count_lo  = 13;
  opts.cp_count_hi  = 16;
  opts.jet_count_lo = 16;
  opts.jet_count_hi = 20;
  opts.zero_pct     = 0;
  opts.beyond_pct   = 0;
  return opts;
endfunction

function automatic logic [31:0] map_entry(int unsigned first, int unsigned count);
  return (32'(count & 7'h7F) << 16) | 32'(first & 11'h7FF);
endfunction

function automatic logic [31:0] draw_map_entry(int unsigned index, map_opts_t opts);
  int unsigned first;
  int unsigned count;
  if ($urandom_range(99) < opts.zero_pct) return map_entry($urandom_range(2047), 0);
  first = $urandom_range(opts.first_hi, opts.first_lo);
  if ($urandom_range(99) < opts.beyond_pct) first = $urandom_range(2047, req_space);
  if (index < JET_MAP_FIRST) count = $urandom_range(opts.cp_count_hi, opts.cp_count_lo);
  else count = $urandom_range(opts.jet_count_hi, opts.jet_count_lo);
  return map_entry(first, count);
endfunction

task automatic wait_clear_pass();
  logic [31:0] value;
  int unsigned polls;
  polls = 0;
  do begin
    apb_read(REG_REQ_STATUS, value);
    polls++;
  end while (value[REQ_STATUS_CLEARING] && polls < 3000);
  tb_check(!value[REQ_STATUS_CLEARING], "REQ_STATUS.CLEARING still set after 3,000 reads");
endtask

task automatic load_map(map_opts_t opts);
  apb_write(REG_TABLE_ADDR, 32'h0);
  for (int unsigned i = 0; i < MAP_ENTRIES; i++) begin
    req_map[i] = draw_map_entry(i, opts);
    apb_write(REG_TABLE_DATA, req_map[i]);
  end
endtask

// Spans of equal length, one server each
task automatic load_servers(int unsigned span_robs);
  apb_write(REG_TABLE_ADDR, 32'h1 << TABLE_SEL_BIT);
  for (int unsigned r = 0; r < ROB_LIMIT; r++) begin
    req_servers[r] = (r / span_robs) % 256;
    apb_write(REG_TABLE_DATA, 32'(req_servers[r]));
  end
endtask

task automatic set_selectors();
  for (int k = 0; k < LINKS; k++) begin
    apb_write(REG_LINK_SEL + 16'(4 * k), is_cp_link(k) ? RESET_LINK_SEL : JET_LINK_SEL);
  end
endtask

function automatic bit is_cp_link(int k);
  return k < (LINKS * 5) / 8;
endfunction

// Tables of the usual test: ROB space, selectors, map, spans, enable
task automatic req_setup(int unsigned space, int unsigned span_robs, map_opts_t opts);
  wait_clear_pass();
  req_space = space;
  apb_write(REG_ROB_SPACE, 32'(space));
  set_selectors();
  load_map(opts);
  load_servers(span_robs);
  apb_write(REG_REQ_CTRL, 32'h1);
endtask

// ============================================================================
// Traffic
// ============================================================================

// Map entries of the RoI words sent last, for table writes that meet them
int unsigned recent_indexes[$];

function automatic int unsigned recent_index();
  if (recent_indexes.size() == 0) return $urandom_range(MAP_ENTRIES - 1);
  return recent_indexes[$urandom_range(recent_indexes.size()-1)];
endfunction

// Fragment whose data words are RoI words
function automatic lrb_frag roi_frag(int k, logic [L1ID_W-1:0] l1id, logic [BCID_W-1:0] bcid,
                                     logic [TTYPE_W-1:0] ttype, int unsigned data_words,
                                     int unsigned status_words, bit data_first);
  lrb_frag frag;
  frag = new_frag(k, l1id, bcid, ttype, 0, status_words, data_first);
  frag.data = roi_words(is_cp_link(k), data_words, 1);
  return frag;
endfunction

function automatic void send_roi_event(logic [L1ID_W-1:0] l1id, int unsigned max_data,
                                       int unsigned skew = 4, logic [LINKS-1:0] mask = ALL_LINKS);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    if (!mask[k]) continue;
    frag =
        roi_frag(k, l1id, bcid, ttype, $urandom_range(max_data), $urandom_range(4), 1'($urandom));
    foreach (frag.data[i]) begin
      recent_indexes.push_back(map_index(req_model.link_sel[k], frag.data[i]));
      if (recent_indexes.size() > 64) void'(recent_indexes.pop_front());
    end
    if (skew > 0) push_gap(k, $urandom_range(skew));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

// One RoI word on each of the first `count` links, none on the others
function automatic void send_spread_event(logic [L1ID_W-1:0] l1id, int unsigned count);
  logic [BCID_W-1:0] bcid;
  bcid = BCID_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = roi_frag(k, l1id, bcid, 8'h33, (k < count) ? 1 : 0, $urandom_range(2), 1'($urandom));
    push_job(k, JOB_SEND, frag.build());
  end
endfunction

task automatic roi_traffic(logic [L1ID_W-1:0] first, int unsigned events, int unsigned max_data,
                           int unsigned skew = 4);
  for (int unsigned i = 0; i < events; i++) begin
    wait_queue_below(4);
    send_roi_event(first + i, max_data, skew);
  end
endtask

// Waits until every record has had its requests
task automatic drain_requests(longint unsigned limit = 400000);
  longint unsigned start;
  longint unsigned quiet;
  drain(limit);
  start = cycle;
  quiet = 0;
  while (req_model.pending.size() > 0 && quiet < 2000) begin
    @(posedge clk);
    quiet = (req_tvalid === 1'b1) ? 0 : quiet + 1;
    if (cycle - start > limit) break;
  end
  repeat (16) @(posedge clk);
endtask

task automatic expect_span_err(bit value);
  logic [31:0] status;
  apb_read(REG_REQ_STATUS, status);
  tb_check(status[REQ_STATUS_SPAN_ERR] == value, $sformatf(
           "REQ_STATUS 0x%08h, SPAN_ERR expected %0b", status, value));
endtask

function automatic void req_sinks(int unsigned rec_lo, int unsigned rec_hi, int unsigned req_lo,
                                  int unsigned req_hi);
  if (u_apb.ready_limit < 10000) u_apb.ready_limit = 10000;
  u_rec_sink.ready_pct = $urandom_range(rec_hi, rec_lo);
  u_req_sink.ready_pct = $urandom_range(req_hi, req_lo);
  u_mon_sink.ready_pct = 50;
  u_dec_sink.ready_pct = 80;
  $display("tb: record ready %0d%%, request ready %0d%%", u_rec_sink.ready_pct,
           u_req_sink.ready_pct);
endfunction

function automatic void req_summary(string what);
  $display("tb: %s: %0d records, %0d requests, %0d with LRS", what, req_model.events_checked,
           req_model.requests_seen, req_model.lrs_events);
endfunction

// ============================================================================
// top_req_random
// ============================================================================

// e/gamma RoIs of 13 to 16 ROBs, others of 16 to 20, twelve ROBs per server
// and a ROB space below the table, so ranges wrap
task automatic test_req_random();
  int unsigned events;
  events = 120;
  void'($value$plusargs("events=%d", events));
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean = 200;
  u_farm.latency_dist = LAT_EXP;
  req_sinks(60, 95, 25, 90);
  req_setup(1200 + $urandom_range(848), 12, default_map(req_space));
  $display("tb: ROB space %0d", req_space);
  roi_traffic(32'h0100_0000, events, 6);
  roi_traffic(32'h0100_0000 + events, events / 4, 48);
  drain_requests();

  // Records of some links only
  begin
    logic [LINKS-1:0] mask;
    mask = LINKS'($urandom) | LINKS'(16'h0F0F);
    set_links(mask);
    for (int i = 0; i < 20; i++) begin
      wait_queue_below(4);
      send_roi_event(32'h0100_1000 + i, 8, 4, mask);
    end
    drain_requests();
    set_links(ALL_LINKS);
  end

  // First request within 24 cycles of a record whose beats hold at most two
  // RoI words, with the builder idle
  u_rec_sink.ready_pct = 100;
  u_req_sink.ready_pct = 100;
  req_model.latency_limit = 24;
  for (int i = 0; i < 12; i++) begin
    send_roi_event(32'h0100_2000 + i, 2, 0);
    drain_requests();
  end
  req_model.latency_limit = 0;
  $display("tb: first request at most %0d cycles after its record", req_model.latency_max);
  tb_check(req_model.requests_seen > events, $sformatf(
           "%0d requests for %0d events", req_model.requests_seen, events));
  expect_span_err(1'b0);
  req_summary("random");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_overlap_wrap
// ============================================================================

// Ranges crowded into a few ROBs so that they overlap, ranges across the end
// of the ROB space, counts above 64, first ROBs beyond the space, and ROB
// spaces of 0, above 2,048, below 64 and of one ROB
task automatic test_req_overlap_wrap();
  map_opts_t   opts;
  int unsigned spaces[5] = '{1000, 0, 4095, 40, 1};
  reset_block();
  enable_nodes(8, 3);
  u_farm.latency_mean = 100;
  req_sinks(70, 100, 40, 100);
  wait_clear_pass();
  set_selectors();
  load_servers(12);
  load_map(default_map(2048));

  // Records that leave with ENABLE clear send no request
  roi_traffic(32'h0200_F000, 10, 8);
  drain_requests();
  tb_check(req_model.requests_seen == 0, $sformatf(
           "%0d requests with REQ_CTRL.ENABLE clear", req_model.requests_seen));
  apb_write(REG_REQ_CTRL, 32'h1);

  // Random selectors: any position and type fields, widths above 12, bases
  for (int k = 0; k < LINKS; k++) begin
    apb_write(REG_LINK_SEL + 16'(4 * k), link_sel_value(
              $urandom_range(
                  4095
              ),
              $urandom_range(
                  31
              ),
              $urandom_range(
                  15
              ),
              $urandom_range(
                  31
              ),
              $urandom_range(
                  15)
              ));
  end
  roi_traffic(32'h0200_E000, 20, 8);
  drain_requests();
  req_summary("random selectors");
  set_selectors();

  foreach (spaces[i]) begin
    int unsigned space;
    space = rob_space(32'(spaces[i]));
    req_space = space;
    apb_write(REG_ROB_SPACE, 32'(spaces[i]));
    opts = default_map(space);
    opts.first_lo = space > 80 ? space - 80 : 0;
    opts.first_hi = space - 1;
    opts.cp_count_lo = 1;
    opts.cp_count_hi = 127;
    opts.jet_count_lo = 0;
    opts.jet_count_hi = 70;
    opts.zero_pct = 5;
    opts.beyond_pct = space < ROB_LIMIT ? 10 : 0;
    load_map(opts);
    roi_traffic(32'h0200_0000 + 32'(1000 * i), 30, 8);
    drain_requests();
    req_summary($sformatf("ROB space register %0d", spaces[i]));
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_req_limit
// ============================================================================

// RoI limit with LRS, damaged fragments whose RoI words come from their
// stored words, and status words that would map to ROBs if taken as RoIs
task automatic test_req_limit();
  int unsigned limits[5] = '{5, 16, 0, 1, 2047};
  logic [L1ID_W-1:0] l1id;
  reset_block();
  enable_nodes(8, 3);
  u_farm.latency_mean = 100;
  req_sinks(70, 100, 50, 100);
  req_setup(2048, 12, default_map(2048));
  l1id = 32'h0300_0000;
  foreach (limits[i]) begin
    apb_write(REG_ROI_LIMIT, 32'(limits[i]));
    for (int e = 0; e < 12; e++) begin
      wait_queue_below(4);
      send_roi_event(l1id, (e % 3 == 0) ? 0 : 3);
      l1id++;
    end

    // Exactly the limit, and one word more on the last link
    if (limits[i] < LINKS) begin
      for (int extra = 0; extra < 2; extra++) begin
        send_spread_event(l1id, limits[i] + extra);
        l1id++;
      end
    end
    drain_requests();
    req_summary($sformatf("RoI limit %0d", limits[i]));
  end

  // Status words made of CP RoI words, before and after the data
  apb_write(REG_ROI_LIMIT, 32'd2047);
  for (int e = 0; e < 16; e++) begin
    logic [BCID_W-1:0] bcid;
    bcid = BCID_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = roi_frag(k, l1id, bcid, 8'h11, $urandom_range(4), 0, e[0]);
      repeat ($urandom_range(4, 1)) frag.status.push_back({cp_roi_word(1)} & 32'hFFFF_FFE0);
      push_job(k, JOB_SEND, frag.build());
    end
    l1id++;
  end
  drain_requests();

  // Damaged fragments on most links: truncated, oversize, trailer counts
  // wrong and end word missing carry no status words, and their stored words
  // from position 8 to n - 4 count as RoI words. A header field error, a
  // BCID error and garbage before the fragment keep the status words, and a
  // duplicate adds nothing.
  for (int e = 0; e < 12; e++) begin
    logic [BCID_W-1:0] bcid;
    bcid = BCID_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      link_word_t words[$];
      frag  = roi_frag(k, l1id, bcid, 8'h22, $urandom_range(20, 4), 2, 1'($urandom));
      words = frag.build();
      case ((k + e) % 12)
        0: push_job(k, JOB_TRUNCATED, words, $urandom_range(words.size() - 3, 6));
        1: push_job(k, JOB_OVERSIZE, words, $urandom_range(6, 1));
        2: begin
          words[words.size()-3][3:0] = words[words.size()-3][3:0] + 4'd1;
          push_job(k, JOB_SEND, words);
        end
        3: push_job(k, JOB_BAD_HEADER, words, $urandom_range(3));
        4: push_job(k, JOB_BAD_HEADER, words, 5);
        5: push_job(k, JOB_NO_END, words);
        6: begin
          push_plain(k, JOB_GARBAGE, $urandom_range(5, 1));
          push_job(k, JOB_SEND, words);
        end
        7: push_job(k, JOB_DUPLICATE, words);
        default: push_job(k, JOB_SEND, words);
      endcase
    end
    l1id++;
    wait_queue_below(3);
  end

  // A clean event ends the fragments left without an end word
  send_roi_event(l1id, 3);
  drain_requests();
  req_summary("limit and damaged fragments");
  tb_check(req_model.lrs_events > 0, "no event reached the RoI limit");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_spans
// ============================================================================

// A well-formed table first, then three broken ones in turn, each with the
// map pointed at the broken part: a span of 150 ROBs (three pieces), a
// server that owns two spans, and spans of one ROB on two servers
task automatic write_servers(int unsigned first, int unsigned count, int kind);
  apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'(first));
  for (int unsigned r = first; r < first + count; r++) begin
    case (kind)
      0: req_servers[r] = r / 12;
      1: req_servers[r] = 200;
      2: req_servers[r] = 3;
      default: req_servers[r] = r % 2;
    endcase
    apb_write(REG_TABLE_DATA, 32'(req_servers[r]));
  end
endtask

task automatic map_near(int unsigned lo, int unsigned hi, int unsigned other_lo,
                        int unsigned other_hi);
  apb_write(REG_TABLE_ADDR, 32'h0);
  for (int unsigned i = 0; i < MAP_ENTRIES; i++) begin
    int unsigned first;
    first = i[0] ? $urandom_range(hi, lo) : $urandom_range(other_hi, other_lo);
    apb_write(REG_TABLE_DATA, map_entry(first, $urandom_range(40, 8)));
  end
endtask

task automatic test_req_spans();
  int unsigned area_first[3] = '{100, 600, 1000};
  int unsigned area_count[3] = '{150, 12, 40};
  reset_block();
  enable_nodes(8, 3);
  u_farm.latency_mean = 100;
  req_sinks(70, 100, 40, 100);
  req_setup(2048, 12, default_map(2048));
  roi_traffic(32'h0400_0000, 20, 4);
  drain_requests();
  expect_span_err(1'b0);

  for (int phase = 0; phase < 3; phase++) begin
    write_servers(area_first[phase], area_count[phase], phase + 1);
    case (phase)
      0: map_near(90, 240, 90, 240);
      1: map_near(590, 615, 30, 45);
      default: map_near(990, 1040, 0, 20);
    endcase
    roi_traffic(32'h0400_0100 + 32'(100 * phase), 20, 4);
    drain_requests();
    expect_span_err(1'b1);
    apb_write(REG_REQ_STATUS, 32'h1);
    expect_span_err(1'b0);
    write_servers(area_first[phase], area_count[phase], 0);
    roi_traffic(32'h0400_0150 + 32'(100 * phase), 10, 4);
    drain_requests();
    expect_span_err(1'b0);
    req_summary($sformatf("broken spans, case %0d", phase));
  end
  check_quiet_registers();
endtask

// ============================================================================
// top_req_backpressure
// ============================================================================

// The request stream held off until the builder holds the record stream,
// then released at random rates
bit server_written = 1'b0;

task automatic test_req_backpressure();
  longint unsigned beats_before;
  reset_block();
  u_apb.ready_limit = 100000;
  enable_nodes(16, 3);
  u_farm.latency_mean = 200;
  req_sinks(100, 100, 0, 0);
  req_setup(2048, 12, default_map(2048));
  roi_traffic(32'h0500_0000, 24, 24, 0);
  wait_links();
  repeat (20000) @(posedge clk);
  beats_before = rec_beats;
  repeat (5000) @(posedge clk);
  tb_check(rec_beats == beats_before, $sformatf(
           "%0d record beats accepted with the request stream held for 20,000 cycles",
           rec_beats - beats_before
           ));
  tb_check(model.emitted < 24, $sformatf(
           "all %0d records left with the request stream held", model.emitted));
  $display("tb: %0d records out, %0d requests accepted while held", model.emitted,
           req_model.requests_seen);

  // Map and server table writes both complete while the builder is held
  begin
    longint unsigned start;
    start = cycle;
    apb_write(REG_TABLE_ADDR, 32'd5);
    apb_write(REG_TABLE_DATA, req_map[5]);
    tb_check(cycle - start < 64, $sformatf(
             "map write took %0d cycles with the builder held", cycle - start));
  end
  fork
    begin
      apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'd2047);
      apb_write(REG_TABLE_DATA, 32'(req_servers[2047]));
      server_written = 1'b1;
    end
  join_none
  repeat (3000) @(posedge clk);
  tb_check(server_written, "server table write still open with the builder held");
  for (int phase = 0; phase < 6; phase++) begin
    u_req_sink.ready_pct = $urandom_range(60, 5);
    repeat (3000) @(posedge clk);
  end
  u_req_sink.ready_pct = 70;
  roi_traffic(32'h0500_0000 + 24, 40, 12);
  drain_requests();
  tb_check(server_written, "server table write never completed");
  req_summary("backpressure");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_reset
// ============================================================================

// Pin reset with requests queued, a write in the first cycle after it, then
// the clear pass: cleared tables request nothing until they are loaded again
task automatic test_req_reset();
  logic [31:0] value;
  bit err;
  longint unsigned requests_before;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean = 3000;
  u_farm.latency_dist = LAT_UNIFORM;
  req_sinks(80, 100, 10, 20);
  req_setup(2048, 12, default_map(2048));
  roi_traffic(32'h0600_0000, 12, 24, 0);
  while (req_model.requests_seen < 20) @(posedge clk);
  repeat ($urandom_range(40)) @(posedge clk);
  tb_check(req_model.pending.size() > 0, "no event owed requests at the reset");
  $display("tb: reset at cycle %0d with %0d events owed requests", cycle, req_model.pending.size());

  clear_jobs();
  rst_n <= 1'b0;
  repeat (100) @(posedge clk);
  clear_jobs();
  farm_forget();
  requests_before = req_model.requests_seen;
  rst_n <= 1'b1;
  fork
    begin
      @(negedge clk);
      direct_access(1'b1, REG_REQ_CTRL, 32'h1, value, err);
      tb_check(!err, "REQ_CTRL write in the first cycle after the reset failed");
    end
    begin
      wait_datapath_out();
      direct_event(32'h0700_0000, fixed_opts(6, 1, 1));
    end
  join

  // The clear pass is running: the cleared map requests nothing
  apb_read(REG_REQ_STATUS, value);
  tb_check(value[REQ_STATUS_CLEARING], $sformatf("REQ_STATUS 0x%08h after the reset", value));
  apb_read(REG_REQ_CTRL, value);
  enable_nodes(16, 3);
  u_farm.latency_mean  = 100;
  u_req_sink.ready_pct = 60;
  for (int i = 1; i < 10; i++) begin
    wait_queue_below(4);
    send_roi_event(32'h0700_0000 + i, 8);
  end
  drain_requests();
  tb_check(req_model.requests_seen == requests_before, $sformatf(
           "%0d requests from the cleared tables", req_model.requests_seen - requests_before));
  req_summary("after the reset, tables cleared");

  // Tables read back as cleared, then loaded again
  apb_write(REG_TABLE_ADDR, 32'd77);
  apb_read(REG_TABLE_DATA, value);
  apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'd1500);
  apb_read(REG_TABLE_DATA, value);
  req_setup(1800, 12, default_map(1800));
  roi_traffic(32'h0700_0010, 30, 6);
  drain_requests();
  req_summary("after the reset, tables loaded");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_flush
// ============================================================================

// Flush with the request stream stalled: the presented request holds the
// flush until it is accepted, requests not yet presented are lost, tables
// and registers survive, and an access and traffic follow in the first cycle
// after the flush
int unsigned req_old_after_flush = 0;

task automatic test_req_flush();
  logic [31:0] value;
  bit err;
  reset_block();
  enable_nodes(8, 3);
  u_farm.latency_mean = 100;
  req_sinks(90, 100, 30, 30);
  req_setup(1900, 12, default_map(1900));
  roi_traffic(32'h0800_0000, 10, 24, 0);
  while (req_model.requests_seen < 30) @(posedge clk);
  u_req_sink.ready_pct = 0;
  u_farm.hold = 1'b1;
  while (dec_in_tvalid === 1'b1 || u_farm.out_q.size() > 0) @(posedge clk);
  repeat (20) @(posedge clk);
  tb_check(req_tvalid === 1'b1, "no request presented at the flush");
  tb_check(req_model.pending.size() > 0, "no event owed requests at the flush");
  apb_write(REG_CTRL, 32'h1);
  fork
    begin
      @(flush_released);
      forever begin
        @(posedge clk);
        if (req_tvalid === 1'b1 && req_tready === 1'b1 && req_tdata[31:8] == 24'h080000) begin
          req_old_after_flush++;
        end
      end
    end
  join_none

  // The presented request stays presented and holds the flush until it is
  // accepted. No request of the events before the flush follows it.
  repeat (250) @(posedge clk);
  apb_read(REG_ROB_SPACE, value);
  apb_read(REG_LINK_SEL, value);
  repeat (250) @(posedge clk);
  tb_check(req_tvalid === 1'b1, "presented request withdrawn during the flush");
  tb_check(flush_active && !xoff_all(1'b0), "flush ended with a request presented and TREADY low");
  expect_reg(REG_STATUS, 32'h0, 32'h1, "FLUSH_DONE with a request presented");
  u_req_sink.ready_pct = 100;
  wait_datapath_out();
  farm_forget();
  u_farm.hold = 1'b0;
  @(negedge clk);
  fork
    begin
      direct_access(1'b0, REG_ROB_SPACE, '0, value, err);
      tb_check(!err && value == 32'd1900, $sformatf(
               "ROB_SPACE read in the first cycle after the flush: 0x%08h, error %0b", value, err));
    end
    direct_event(32'h0800_0100, fixed_opts(4, 1, 1));
  join
  repeat (50) @(posedge clk);
  u_req_sink.ready_pct = 60;
  repeat (400) @(posedge clk);
  tb_check(req_old_after_flush == 0, $sformatf(
           "%0d requests of events before the flush accepted after it", req_old_after_flush));
  roi_traffic(32'h0800_0101, 30, 6);
  drain_requests();
  req_summary("flush");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_table_writes
// ============================================================================

// Map and server table writes and table reads while records flow. Events
// still owed requests may use the old or the new entry of a map write, and
// the old or the new server table as a whole.
task automatic test_req_table_writes();
  logic [31:0] value;
  int unsigned writes;
  bit sending;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean = 200;
  req_sinks(70, 100, 40, 90);
  req_setup(2048, 12, default_map(2048));
  writes  = 0;
  sending = 1'b1;
  fork
    begin
      for (int unsigned i = 0; i < 150; i++) begin
        wait_queue_below(2);
        send_roi_event(32'h0900_0000 + i, 4);
        repeat ($urandom_range(300, 50)) @(posedge clk);
      end
      sending = 1'b0;
    end
    while (sending) begin
      int unsigned index;
      repeat ($urandom_range(120, 20)) @(posedge clk);
      case ($urandom_range(
          5
      ))
        0, 1, 2: begin
          index = recent_index();
          apb_write(REG_TABLE_ADDR, 32'(index));
          apb_write(REG_TABLE_DATA, draw_map_entry(index, default_map(2048)));
        end
        3: begin
          int unsigned span;
          span = $urandom_range(169);
          apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'(12 * span));
          for (int r = 0; r < 12; r++) apb_write(REG_TABLE_DATA, 32'(200 + span % 50));
        end
        default: begin
          if ($urandom_range(1)) apb_write(REG_TABLE_ADDR, 32'(recent_index()));
          else apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'($urandom_range(2047)));
          apb_read(REG_TABLE_DATA, value);
        end
      endcase
      writes++;
    end
  join
  drain_requests();
  $display("tb: %0d table accesses under traffic", writes);
  req_summary("table writes");
  tb_check(req_model.ambiguous_events > 0, "no map write met a record in flight");
  check_quiet_registers();
endtask

// ============================================================================
// top_req_notices
// ============================================================================

// Reassignment notices merged between records while requests flow: a
// notice carries no RoI word and sends no request
task automatic test_req_notices();
  logic [L1ID_W-1:0] l1id;
  int unsigned silent_node;
  silent_node = 0;
  l1id = 32'h0A00_0000;
  reset_block();
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd2);
  u_farm.latency_mean = 4000;
  u_farm.latency_dist = LAT_FIXED;
  u_farm.mode[silent_node] = NODE_SILENT;
  req_sinks(90, 100, 40, 60);
  req_setup(2048, 12, default_map(2048));

  // The silent node takes four records, then events keep coming while the
  // sweep moves those four to the other nodes
  enable_nodes(1, 4, silent_node);
  for (int i = 0; i < 4; i++) send_roi_event(l1id++, 4);
  wait_records(4);
  enable_nodes(3, 16, 1);
  begin
    longint unsigned start;
    int unsigned after;
    start = cycle;
    after = 0;
    while (after < 10 && cycle - start < 5 * DEC_UNIT) begin
      wait_queue_below(2);
      send_roi_event(l1id++, 4);
      repeat ($urandom_range(800, 200)) @(posedge clk);
      if (model.block_count[BC_NOTICES] >= 4) after++;
    end
  end
  wait_entries_free(5 * DEC_UNIT);
  drain_requests();
  tb_check(count_overdue(1'b0) > 0 && count_overdue(1'b0) + count_overdue(1'b1) == 4, $sformatf(
           "%0d notices and %0d forced accepts for the four events of the silent node",
           count_overdue(
               1'b0
           ),
           count_overdue(
               1'b1
           )
           ));
  req_summary("notices");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_req_registers
// ============================================================================

// Reset values, writable fields, PSLVERR in the window, the clear pass and
// table read-back with index increment and wrap
task automatic test_req_registers();
  logic [31:0] value;
  bit err;
  logic [15:0] bad[$];
  u_apb.ready_limit = 10000;
  reset_block();

  // Reset values, during and after the clear pass
  apb_read(REG_REQ_STATUS, value);
  tb_check(value == 32'h2, $sformatf("REQ_STATUS 0x%08h during the clear pass", value));
  apb_read(REG_REQ_CTRL, value);
  apb_read(REG_ROB_SPACE, value);
  apb_read(REG_ROI_LIMIT, value);
  apb_read(REG_TABLE_ADDR, value);
  for (int k = 0; k < LINKS; k++) apb_read(REG_LINK_SEL + 16'(4 * k), value);
  apb_read(REG_TABLE_DATA, value);
  tb_check(value == 0, $sformatf("map entry 0 reads 0x%08h after the clear pass", value));
  apb_read(REG_REQ_STATUS, value);

  // Unmapped offsets and misaligned addresses
  bad = '{16'h3002, 16'h3105, 16'h3013};
  for (int a = WINDOW_FIRST; a <= WINDOW_LAST; a += 4) begin
    if (!req_model.window_mapped(16'(a))) bad.push_back(16'(a));
  end
  foreach (bad[i]) begin
    u_apb.read(bad[i], value, err);
    u_apb.write(bad[i], 32'($urandom), 4'($urandom), err);
  end
  $display("tb: %0d unmapped or misaligned window addresses probed", bad.size());

  // Writable fields
  apb_write(REG_REQ_CTRL, 32'hFFFF_FFFF);
  apb_write(REG_ROB_SPACE, 32'hFFFF_FFFF);
  apb_write(REG_ROI_LIMIT, 32'hFFFF_FFFF);
  apb_write(REG_LINK_SEL + 16'(4 * (LINKS - 1)), 32'hFFFF_FFFF);
  apb_write(REG_REQ_STATUS, 32'hFFFF_FFFF);
  apb_read(REG_REQ_CTRL, value);
  apb_read(REG_ROB_SPACE, value);
  apb_read(REG_ROI_LIMIT, value);
  apb_read(REG_LINK_SEL + 16'(4 * (LINKS - 1)), value);
  apb_read(REG_REQ_STATUS, value);
  apb_write(REG_REQ_CTRL, 32'h0);

  // Map and server entries, index increment and wrap
  apb_write(REG_TABLE_ADDR, 32'hFFFF_0FFE);
  apb_read(REG_TABLE_ADDR, value);
  apb_write(REG_TABLE_DATA, 32'hFFFF_FFFF);
  apb_write(REG_TABLE_DATA, map_entry(1234, 99));
  apb_write(REG_TABLE_DATA, map_entry(7, 1));
  apb_read(REG_TABLE_ADDR, value);
  apb_write(REG_TABLE_ADDR, 32'h0000_0FFE);
  for (int i = 0; i < 4; i++) apb_read(REG_TABLE_DATA, value);
  apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'h0FFF);
  apb_write(REG_TABLE_DATA, 32'hFFFF_FF5A);
  apb_write(REG_TABLE_DATA, 32'h0000_0033);
  apb_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'h07FF);
  apb_read(REG_TABLE_DATA, value);
  apb_read(REG_TABLE_DATA, value);
  apb_read(REG_TABLE_ADDR, value);

  // Registers after the probes
  apb_read(REG_REQ_CTRL, value);
  apb_read(REG_ROB_SPACE, value);
  apb_read(REG_ROI_LIMIT, value);
  for (int k = 0; k < LINKS; k++) apb_read(REG_LINK_SEL + 16'(4 * k), value);

  // Partial strobes on TABLE_DATA
  apb_write(REG_TABLE_ADDR, 32'd10);
  u_apb.write(REG_TABLE_DATA, 32'h0012_0345, 4'b0100, err);
  apb_write(REG_TABLE_ADDR, 32'd10);
  apb_read(REG_TABLE_DATA, value);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_req_test(string name);
  return name inside {"top_req_random", "top_req_overlap_wrap", "top_req_limit",
                      "top_req_spans", "top_req_backpressure", "top_req_reset",
                      "top_req_flush", "top_req_table_writes", "top_req_notices", "top_req_registers"};
endfunction

task automatic run_req_test(string name);
  case (name)
    "top_req_random":       test_req_random();
    "top_req_overlap_wrap": test_req_overlap_wrap();
    "top_req_limit":        test_req_limit();
    "top_req_spans":        test_req_spans();
    "top_req_backpressure": test_req_backpressure();
    "top_req_reset":        test_req_reset();
    "top_req_flush":        test_req_flush();
    "top_req_table_writes": test_req_table_writes();
    "top_req_notices":      test_req_notices();
    "top_req_registers":    test_req_registers();
    default:                $fatal(1, "tb: no request test named %s", name);
  endcase
endtask
