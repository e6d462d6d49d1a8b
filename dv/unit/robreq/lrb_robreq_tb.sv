// ============================================================================
// lrb_robreq_tb.sv
// Request builder testbench with its own request model
// ============================================================================

module lrb_robreq_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL_R
);

  localparam int LINKS = CFG.links;
  localparam int Robs = CFG.rob_space;
  localparam int MapEntries = CFG.roi_map_entries;
  localparam int Piece = PIECE_ROBS;
  localparam int Watchdog = 3_000_000;

  // Pipeline depths of the drain bound
  localparam int DrainAfterMap = 17;
  localparam int DrainAfterWalk = 10;

  localparam bit [11:0] REQ_CTRL = 12'h000;
  localparam bit [11:0] REQ_STATUS = 12'h004;
  localparam bit [11:0] ROB_SPACE = 12'h008;
  localparam bit [11:0] ROI_LIMIT = 12'h00C;
  localparam bit [11:0] TABLE_ADDR = 12'h010;
  localparam bit [11:0] TABLE_DATA = 12'h014;
  localparam bit [11:0] LINK_SEL = 12'h100;
  localparam bit [31:0] TABLE_SERVER = 32'h0001_0000;

  // ==========================================================================
  // Clock, resets and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   core_rst_n = 1'b0;
  logic   dp_rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "lrb_robreq_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                     side_valid = 1'b0;
  roi_side_t                side = '0;
  logic      [  BEAT_W-1:0] rec_data = '0;
  logic                     rec_ready;
  logic                     quiesce = 1'b0;
  logic                     quiet;
  logic                     req_tvalid;
  logic                     req_tready = 1'b1;
  logic      [  BEAT_W-1:0] req_tdata;
  logic                     req_tlast;
  logic      [SERVER_W-1:0] req_tdest;
  logic                     win_valid = 1'b0;
  win_req_t                 win = '0;
  logic                     win_rsp_valid;
  win_rsp_t                 win_rsp;

  lrb_robreq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .core_rst_ni    (core_rst_n),
      .dp_rst_ni      (dp_rst_n),
      .side_valid_i   (side_valid),
      .side_i         (side),
      .rec_data_i     (rec_data),
      .rec_ready_o    (rec_ready),
      .quiesce_i      (quiesce),
      .quiet_o        (quiet),
      .req_tvalid_o   (req_tvalid),
      .req_tready_i   (req_tready),
      .req_tdata_o    (req_tdata),
      .req_tlast_o    (req_tlast),
      .req_tdest_o    (req_tdest),
      .win_valid_i    (win_valid),
      .win_i          (win),
      .win_rsp_valid_o(win_rsp_valid),
      .win_rsp_o      (win_rsp)
  );

  // ==========================================================================
  // Checks and random numbers
  // ==========================================================================

  int          checks = 0;
  int          errors = 0;
  int unsigned rng_state = 32'h2468_ACE1;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("lrb_robreq_tb: %s", what);
    end
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  // ==========================================================================
  // Model state: registers and tables as written
  // ==========================================================================

  map_entry_t        map_model      [MapEntries];
  bit          [7:0] srv_model      [      Robs];
  link_sel_t         sel_model      [     LINKS];
  int unsigned       space_model;
  int unsigned       limit_model;
  bit                enable_model;
  bit                span_err_model;

  function automatic void model_reset();
    foreach (map_model[i]) map_model[i] = '0;
    foreach (srv_model[i]) srv_model[i] = '0;
    foreach (sel_model[k]) sel_model[k] = link_sel_t'(RST_LINK_SEL);
    space_model    = 2048;
    limit_model    = 2047;
    enable_model   = 1'b0;
    span_err_model = 1'b0;
  endfunction

  function automatic int unsigned effective_space();
    return ((space_model == 0) || (space_model > Robs)) ? Robs : space_model;
  endfunction

  function automatic int unsigned map_index(input int link, input bit [31:0] word);
    link_sel_t sel;
    int unsigned pos_w;
    int unsigned type_w;
    longint unsigned pos_bits;
    longint unsigned type_bits;
    sel       = sel_model[link];
    pos_w     = (sel.pos_w > 12) ? 12 : sel.pos_w;
    type_w    = (sel.type_w > 12) ? 12 : sel.type_w;
    pos_bits  = (longint'(word) >> sel.pos_lsb) % (64'd1 << pos_w);
    type_bits = (longint'(word) >> sel.type_lsb) % (64'd1 << type_w);
    return int'(((type_bits * (64'd1 << pos_w) + pos_bits) % 4096) ^ sel.base);
  endfunction

  // ==========================================================================
  // Records and the request model
  // ==========================================================================

  int unsigned        rec_l1id                  [$];
  bit          [ 7:0] rec_node                  [$];
  bit          [13:0] rec_handle                [$];
  int                 rec_start                 [$];
  int                 rec_count                 [$];
  bit                 rec_enabled               [$];
  int                 rec_map_cycles            [$];
  int                 rec_map_lag               [$];
  bit          [31:0] roi_words                 [$];
  int                 roi_links                 [$];
  roi_beat_t          beats_q                   [$];
  int unsigned        next_l1id = 32'h0100_0000;

  // Requests of record r for a given server table, in ROB order, and the
  // walk term of the drain bound
  function automatic void predict(input int r, input bit [7:0] servers[Robs], ref req_beat_t out[$],
                                  output bit span_err, output int walk);
    bit                 wanted        [Robs];
    int                 piece_first   [   $];
    bit                 served        [ 256];
    int unsigned        space;
    int                 mapped;
    bit                 lrs;
    int                 start;
    bit                 start_virtual;
    bit          [63:0] bitmap;
    out.delete();
    span_err = 1'b0;
    walk = 0;
    if (!rec_enabled[r]) return;
    space  = effective_space();
    mapped = (rec_count[r] > int'(limit_model)) ? int'(limit_model) : rec_count[r];
    lrs    = (rec_count[r] > int'(limit_model));
    for (int i = 0; i < mapped; i++) begin
      map_entry_t  entry;
      int unsigned robs;
      entry = map_model[map_index(roi_links[rec_start[r]+i], roi_words[rec_start[r]+i])];
      robs  = (entry.count > 64) ? 64 : entry.count;
      if ((robs != 0) && (entry.first < space)) begin
        for (int j = 0; j < int'(robs); j++) begin
          wanted[(entry.first+j)%space] = 1'b1;
        end
      end
    end
    start = 0;
    start_virtual = 1'b0;
    bitmap = '0;
    for (int rob = 0; rob <= Robs; rob++) begin
      bit boundary;
      bit virtual_start;
      boundary = (rob == Robs) || (rob == 0) || (servers[rob] != servers[rob-1]);
      virtual_start = !boundary && (rob - start == Piece);
      if ((boundary || virtual_start) && (rob > 0) && (bitmap != '0)) begin
        req_beat_t beat;
        beat        = '0;
        beat.l1id   = rec_l1id[r];
        beat.node   = rec_node[r];
        beat.handle = rec_handle[r];
        beat.lrs    = lrs;
        beat.server = servers[start];
        beat.robs   = bitmap;
        if (start_virtual || served[servers[start]]) span_err = 1'b1;
        served[servers[start]] = 1'b1;
        out.push_back(beat);
        piece_first.push_back(start);
      end
      if (boundary || virtual_start || (rob == 0)) begin
        start = rob;
        start_virtual = virtual_start;
        bitmap = '0;
      end
      if ((rob < Robs) && wanted[rob]) begin
        bitmap[rob-start] = 1'b1;
      end
    end

    // Words visited by the walk, and the requests left from each
    begin
      bit visited      [Robs / Piece];
      int visited_below[Robs / Piece];
      int count;
      for (int u = 0; u < Robs / Piece; u++) begin
        for (int i = 0; i < Piece; i++) begin
          if (wanted[Piece*u+i]) begin
            visited[u] = 1'b1;
            if (u > 0) visited[u-1] = 1'b1;
          end
        end
      end
      count = 0;
      for (int u = 0; u < Robs / Piece; u++) begin
        visited_below[u] = count;
        if (visited[u]) count++;
      end
      foreach (piece_first[i]) begin
        int term;
        term = visited_below[piece_first[i]/Piece] + out.size() - i;
        if (term > walk) walk = term;
      end
    end
  endfunction

  // Builds one record as the record stream presents it, and its RoI words
  function automatic void make_record(input int p_link, input int min_data, input int max_data,
                                      input bit status_words);
    rec_hdr0_t hdr;
    int        start;
    int        count;
    int        first_beat;
    int        map_cycles;
    int        map_lag;
    hdr      = rec_hdr0_t'({rnd(), rnd(), rnd(), rnd()});
    hdr.l1id = next_l1id;
    hdr.kind = KIND_RECORD;
    next_l1id++;
    rec_l1id.push_back(hdr.l1id);
    rec_node.push_back(hdr.node);
    rec_handle.push_back(hdr.handle);
    rec_enabled.push_back(enable_model);
    start = roi_words.size();
    count = 0;
    first_beat = beats_q.size();

    beats_q.push_back('{data: BEAT_W'(hdr), roi: '0, link: '0, first: 1'b1, last: 1'b0});
    beats_q.push_back('{data: {rnd(), rnd(), rnd(), rnd()}, roi: '0, link: '0, first: 1'b0,
                      last: 1'b0});
    beats_q.push_back('{data: {rnd(), rnd(), rnd(), rnd()}, roi: '0, link: '0, first: 1'b0,
                      last: 1'b0});
    for (int k = 0; k < LINKS; k++) begin
      int data_words;
      int status_count;
      int stored;
      int low;
      if (int'(pick(0, 99)) >= p_link) continue;
      data_words   = int'(pick(min_data, max_data));
      status_count = status_words ? int'(pick(0, 2)) : 0;
      stored       = FRAG_HDR_WORDS + data_words + status_count + FRAG_TRL_WORDS;
      low          = FRAG_HDR_WORDS + ((pick(0, 1) == 1) ? status_count : 0);
      for (int b = 0; b < (stored + 3) / 4; b++) begin
        roi_beat_t beat;
        beat = '0;
        beat.link = LINK_W'(k);
        for (int i = 0; i < 4; i++) begin
          int position;
          position = 4 * b + i;
          if (position < stored) begin
            beat.data[32*i+:32] = rnd();
            if ((position >= low) && (position < low + data_words)) begin
              beat.roi[i] = 1'b1;
              roi_words.push_back(beat.data[32*i+:32]);
              roi_links.push_back(k);
              count++;
            end
          end
        end
        beats_q.push_back(beat);
      end
    end
    beats_q[beats_q.size()-1].last = 1'b1;
    rec_start.push_back(start);
    rec_count.push_back(count);

    // Mapping cycles of the queued beats, two RoI words per cycle, and the
    // most the mapping can trail the last beat
    map_cycles = 0;
    map_lag    = 0;
    for (int b = beats_q.size() - 1; b >= first_beat; b--) begin
      int words;
      words = $countones(beats_q[b].roi);
      if ((words > 0) || beats_q[b].first || beats_q[b].last) begin
        map_cycles += (words > 2) ? 2 : 1;
        if (map_cycles - (beats_q.size() - 1 - b) > map_lag) begin
          map_lag = map_cycles - (beats_q.size() - 1 - b);
        end
      end
    end
    rec_map_cycles.push_back(map_cycles);
    rec_map_lag.push_back(map_lag);
  endfunction

  // ==========================================================================
  // Record stream driver
  // ==========================================================================

  int     p_rec = 100;
  longint rec_stall_cycles = 0;
  longint rec_beats_sent = 0;
  longint last_beat_cycle = 0;
  longint rec_begin_cycle      [$];
  longint rec_end_cycle        [$];

  initial begin
    forever begin
      @(posedge clk);
      #1;
      side_valid = 1'b0;
      if ((beats_q.size() > 0) && dp_rst_n && core_rst_n) begin
        if (!rec_ready) begin
          rec_stall_cycles++;
        end else if (int'(pick(0, 99)) < p_rec) begin
          roi_beat_t beat;
          beat       = beats_q.pop_front();
          side_valid = 1'b1;
          side.roi   = beat.roi;
          side.link  = beat.link;
          side.first = beat.first;
          side.last  = beat.last;
          rec_data   = beat.data;
          rec_beats_sent++;
          if (beat.first) rec_begin_cycle.push_back(cycle);
          if (beat.last) begin
            last_beat_cycle = cycle;
            rec_end_cycle.push_back(cycle);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Request sink
  // ==========================================================================

  int        p_req_ready = 100;
  req_beat_t got_q              [$];
  int        requests_seen = 0;
  longint    last_req_cycle = 0;
  longint    req_cycle          [$];

  always @(posedge clk) begin
    if (dp_rst_n && req_tvalid && req_tready) begin
      req_beat_t beat;
      beat = req_beat_t'(req_tdata);
      got_q.push_back(beat);
      requests_seen++;
      last_req_cycle = cycle;
      req_cycle.push_back(cycle);
      check(req_tlast, "request without TLAST");
      check(req_tdest == beat.server, "TDEST differs from the server field");
      check(beat.zero == 1'b0, "request bit 63 set");
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #1 req_tready = (int'(pick(0, 99)) < p_req_ready);
    end
  end

  // Compares the requests received with the model, record by record
  int checked_records = 0;

  task automatic compare_records(input int first, input int last);
    for (int r = first; r < last; r++) begin
      req_beat_t want     [$];
      bit        span_err;
      int        walk;
      predict(r, srv_model, want, span_err, walk);
      if (span_err) span_err_model = 1'b1;
      foreach (want[i]) begin
        if (got_q.size() == 0) begin
          check(1'b0, $sformatf("record %0d: request %0d of %0d missing", r, i, want.size()));
          break;
        end
        begin
          req_beat_t got;
          got = got_q.pop_front();
          check(got == want[i], $sformatf(
                "record %0d request %0d: got server %0d robs %h l1id %h lrs %0d, want server %0d robs %h l1id %h lrs %0d",
                r,
                i,
                got.server,
                got.robs,
                got.l1id,
                got.lrs,
                want[i].server,
                want[i].robs,
                want[i].l1id,
                want[i].lrs
                ));
        end
      end
      checked_records++;
    end
  endtask

  // Drain bound of each record with the request stream ready. The builder
  // must be idle before record first, whose requests open req_cycle.
  longint drain_worst = 0;
  longint drain_slack = 0;
  longint drain_last = 0;
  longint bound_last = 0;

  task automatic check_drain(input int first, input int last);
    longint map_end;
    longint map_end_prev;
    longint bound_prev;
    longint bound_prev2;
    int     taken;
    taken        = 0;
    map_end_prev = 0;
    bound_prev   = 0;
    bound_prev2  = 0;
    drain_worst  = 0;
    drain_slack  = 1_000_000;
    check(rec_end_cycle.size() >= last, "record end missing for the drain bound");
    for (int r = first; r < last && r < rec_end_cycle.size(); r++) begin
      req_beat_t want     [$];
      bit        span_err;
      int        walk;
      longint    bound;
      predict(r, srv_model, want, span_err, walk);

      // A record that starts after every earlier bound finds the builder idle
      if ((r == first) || (rec_begin_cycle[r] > bound_prev)) begin
        map_end_prev = -1_000_000;
        bound_prev   = -1_000_000;
        bound_prev2  = -1_000_000;
      end
      map_end = rec_end_cycle[r] + rec_map_lag[r];
      if (map_end_prev + rec_map_cycles[r] > map_end) map_end = map_end_prev + rec_map_cycles[r];
      if (bound_prev2 + rec_map_cycles[r] > map_end) map_end = bound_prev2 + rec_map_cycles[r];
      bound = map_end + DrainAfterMap + walk;
      if (bound_prev + DrainAfterWalk + walk > bound) bound = bound_prev + DrainAfterWalk + walk;
      if (want.size() > 0) begin
        longint seen;
        if (taken + want.size() > req_cycle.size()) begin
          check(1'b0, $sformatf("record %0d: requests missing for the drain bound", r));
          break;
        end
        seen = req_cycle[taken+want.size()-1];
        taken += want.size();
        check(seen <= bound, $sformatf(
              "record %0d: last request %0d cycles after its last beat, bound %0d (%0d requests, walk %0d, %0d mapping cycles, lag %0d)",
              r,
              seen - rec_end_cycle[r],
              bound - rec_end_cycle[r],
              want.size(),
              walk,
              rec_map_cycles[r],
              rec_map_lag[r]
              ));
        if (seen - rec_end_cycle[r] > drain_worst) drain_worst = seen - rec_end_cycle[r];
        drain_last = seen - rec_end_cycle[r];
        bound_last = bound - rec_end_cycle[r];
        if (bound - seen < drain_slack) drain_slack = bound - seen;
      end
      map_end_prev = map_end;
      bound_prev2  = bound_prev;
      bound_prev   = bound;
    end
  endtask

  // Waits until every queued beat was taken and the requests have drained
  task automatic drain(input int quiet_cycles);
    int idle;
    idle = 0;
    while (idle < quiet_cycles) begin
      @(posedge clk);
      if ((beats_q.size() == 0) && !req_tvalid) idle++;
      else idle = 0;
    end
  endtask

  // ==========================================================================
  // Register window
  // ==========================================================================

  int        responses = 0;
  bit [31:0] rsp_data;
  bit        rsp_err;
  bit        access_open = 1'b0;

  always @(posedge clk) begin
    if (core_rst_n && win_rsp_valid) begin
      check(access_open, "window answer without an access");
      responses++;
      rsp_data = win_rsp.rdata;
      rsp_err  = win_rsp.err;
    end
  end

  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                         input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int count_before;
    int waited;
    @(posedge clk);
    #1;
    count_before = responses;
    access_open  = 1'b1;
    win_valid    = 1'b1;
    win.write    = write;
    win.addr     = addr;
    win.wdata    = wdata;
    win.strb     = strb;
    @(posedge clk);
    #1 win_valid = 1'b0;
    waited = 0;
    while (responses == count_before) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) $fatal(1, "lrb_robreq_tb: no answer to the access at %h", addr);
    end
    #1;
    check(responses == count_before + 1, "one answer per access");
    access_open = 1'b0;
    rdata = rsp_data;
    err = rsp_err;
  endtask

  task automatic write_reg(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit        err;
    access (1'b1, addr, data, 4'hF, rdata, err);
    check(!err, $sformatf("write to %h answered with an error", addr));
  endtask

  task automatic read_reg(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    access (1'b0, addr, '0, 4'hF, data, err);
    check(!err, $sformatf("read of %h answered with an error", addr));
  endtask

  task automatic expect_reg(input bit [11:0] addr, input bit [31:0] want);
    bit [31:0] data;
    read_reg(addr, data);
    check(data == want, $sformatf("register %h reads %h, want %h", addr, data, want));
  endtask

  task automatic set_space(input int unsigned value);
    write_reg(ROB_SPACE, value);
    space_model = value & 32'hFFF;
  endtask

  task automatic set_limit(input int unsigned value);
    write_reg(ROI_LIMIT, value);
    limit_model = value & 32'h7FF;
  endtask

  task automatic set_enable(input bit value);
    write_reg(REQ_CTRL, 32'(value));
    enable_model = value;
  endtask

  task automatic set_selector(input int link, input link_sel_t sel);
    sel.rsvd = '0;
    write_reg(LINK_SEL + 12'(4 * link), 32'(sel));
    sel_model[link] = sel;
  endtask

  task automatic write_map(input int index, input map_entry_t entry);
    write_reg(TABLE_ADDR, 32'(index));
    write_reg(TABLE_DATA, {9'b0, entry.count, 5'b0, entry.first});
    map_model[index] = entry;
  endtask

  // Loads the whole server table, skipping entries that already match
  task automatic load_servers(input bit [7:0] servers[Robs]);
    int next_index;
    next_index = -1;
    for (int rob = 0; rob < Robs; rob++) begin
      if (servers[rob] == srv_model[rob]) continue;
      if (rob != next_index) write_reg(TABLE_ADDR, TABLE_SERVER | 32'(rob));
      write_reg(TABLE_DATA, 32'(servers[rob]));
      srv_model[rob] = servers[rob];
      next_index = rob + 1;
    end
  endtask

  task automatic load_map_random(input int min_count, input int max_count);
    write_reg(TABLE_ADDR, 32'h0);
    for (int index = 0; index < MapEntries; index++) begin
      map_entry_t entry;
      entry.first = ROB_W'(rnd());
      entry.count = ROB_COUNT_W'(pick(min_count, max_count));
      write_reg(TABLE_DATA, {9'b0, entry.count, 5'b0, entry.first});
      map_model[index] = entry;
    end
  endtask

  task automatic wait_clear();
    bit [31:0] status;
    do begin
      read_reg(REQ_STATUS, status);
    end while (status[1]);
  endtask

  // ==========================================================================
  // Server table layouts
  // ==========================================================================

  bit [7:0] layout[Robs];

  // Contiguous spans of one length, one server each
  function automatic void layout_even(input int span);
    for (int rob = 0; rob < Robs; rob++) layout[rob] = 8'((rob / span) % 256);
  endfunction

  // Spans of random length up to 64, servers in turn
  function automatic void layout_random_spans();
    int rob;
    int server;
    rob = 0;
    server = int'(pick(0, 255));
    while (rob < Robs) begin
      int span;
      span = int'(pick(1, 64));
      for (int i = 0; i < span && rob < Robs; i++) begin
        layout[rob] = 8'(server);
        rob++;
      end
      server = (server + 1) % 256;
    end
  endfunction

  // Long spans and servers that own several spans
  function automatic void layout_broken();
    int rob;
    rob = 0;
    while (rob < Robs) begin
      int span;
      int server;
      span   = (pick(0, 3) == 0) ? int'(pick(65, 300)) : int'(pick(1, 40));
      server = int'(pick(0, 15));
      for (int i = 0; i < span && rob < Robs; i++) begin
        layout[rob] = 8'(server);
        rob++;
      end
    end
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================

  task automatic pin_reset();
    #1;
    core_rst_n = 1'b0;
    dp_rst_n   = 1'b0;
    beats_q.delete();
    repeat (3) @(posedge clk);
    #1;
    core_rst_n = 1'b1;
    dp_rst_n   = 1'b1;
    model_reset();
    got_q.delete();
  endtask

  // Quiesce, wait for a presented request, then reset the datapath alone
  task automatic flush();
    int taken;
    quiesce = 1'b1;
    @(posedge clk);
    while (beats_q.size() > 0) @(posedge clk);
    while (!quiet) @(posedge clk);
    repeat (20) @(posedge clk);
    taken = requests_seen;
    repeat (200) @(posedge clk);
    check(requests_seen == taken, "request presented under quiesce");
    #1 dp_rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      #1 check(!rec_ready && !req_tvalid, "record ready or request valid in datapath reset");
    end
    dp_rst_n = 1'b1;
    quiesce  = 1'b0;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic test_regs();
    bit [31:0] data;
    bit        err;
    bit [11:0] bad_offsets[6] = '{12'h018, 12'h002, 12'h0FC, 12'h140, 12'hFFC, 12'h101};

    read_reg(REQ_STATUS, data);
    check(data == 32'h2, $sformatf("status %h right after reset, want clearing", data));
    begin
      longint start;
      start = cycle;
      wait_clear();
      check((cycle - start) > 3900 && (cycle - start) < 4300, $sformatf(
            "clear pass took %0d cycles", cycle - start));
    end

    expect_reg(REQ_CTRL, 32'h0);
    expect_reg(REQ_STATUS, 32'h0);
    expect_reg(ROB_SPACE, 32'd2048);
    expect_reg(ROI_LIMIT, 32'd2047);
    expect_reg(TABLE_ADDR, 32'h0);
    expect_reg(TABLE_DATA, 32'h0);
    for (int k = 0; k < LINKS; k++) expect_reg(LINK_SEL + 12'(4 * k), RST_LINK_SEL);

    write_reg(REQ_CTRL, 32'hFFFF_FFFF);
    expect_reg(REQ_CTRL, 32'h1);
    write_reg(ROB_SPACE, 32'hFFFF_FFFF);
    expect_reg(ROB_SPACE, 32'hFFF);
    write_reg(ROI_LIMIT, 32'hFFFF_FFFF);
    expect_reg(ROI_LIMIT, 32'h7FF);
    write_reg(TABLE_ADDR, 32'hFFFF_FFFF);
    expect_reg(TABLE_ADDR, 32'h0001_0FFF);
    write_reg(LINK_SEL + 12'h3C, 32'hFFFF_FFFF);
    expect_reg(LINK_SEL + 12'h3C, 32'h3FFF_FFFF);
    access (1'b1, ROB_SPACE, 32'h0000_0123, 4'b0001, data, err);
    expect_reg(ROB_SPACE, 32'hF23);
    access (1'b1, LINK_SEL, 32'h1234_5678, 4'b0100, data, err);
    expect_reg(LINK_SEL, (RST_LINK_SEL & 32'hFF00_FFFF) | 32'h0034_0000);
    write_reg(REQ_STATUS, 32'h1);
    expect_reg(REQ_STATUS, 32'h0);

    // Unmapped and misaligned offsets
    foreach (bad_offsets[i]) begin
      bit [11:0] addr;
      addr = bad_offsets[i];
      access (1'b0, addr, '0, 4'hF, data, err);
      check(err && data == 0, $sformatf("read of %h not refused", addr));
      access (1'b1, addr, 32'hFFFF_FFFF, 4'hF, data, err);
      check(err, $sformatf("write to %h not refused", addr));
    end

    // Tables after the clear pass, then written and read back
    write_reg(TABLE_ADDR, 32'd4090);
    for (int i = 0; i < 6; i++) expect_reg(TABLE_DATA, 32'h0);
    expect_reg(TABLE_ADDR, 32'd0);
    write_reg(TABLE_ADDR, TABLE_SERVER | 32'd2040);
    for (int i = 0; i < 8; i++) expect_reg(TABLE_DATA, 32'h0);
    expect_reg(TABLE_ADDR, TABLE_SERVER | 32'd2048);

    write_reg(TABLE_ADDR, 32'd17);
    write_reg(TABLE_DATA, 32'hFFFF_FFFF);
    write_reg(TABLE_DATA, 32'h0012_0345);
    access (1'b1, TABLE_DATA, 32'h0000_0077, 4'b0001, data, err);
    write_reg(TABLE_ADDR, 32'd17);
    expect_reg(TABLE_DATA, 32'h007F_07FF);
    expect_reg(TABLE_DATA, 32'h0012_0345);
    expect_reg(TABLE_DATA, 32'h0012_0377);
    expect_reg(TABLE_ADDR, 32'd20);

    write_reg(TABLE_ADDR, TABLE_SERVER | 32'd2047);
    write_reg(TABLE_DATA, 32'h0000_01A5);
    write_reg(TABLE_DATA, 32'h0000_005A);
    write_reg(TABLE_ADDR, TABLE_SERVER | 32'd2047);
    expect_reg(TABLE_DATA, 32'h0000_00A5);
    expect_reg(TABLE_DATA, 32'h0000_005A);
  endtask

  // A few RoI words mapped by hand, wrapping and overlapping
  task automatic test_directed();
    link_sel_t sel;
    wait_clear();
    layout_even(12);
    load_servers(layout);
    sel = '0;
    sel.pos_w = 4'd12;
    for (int k = 0; k < LINKS; k++) set_selector(k, sel);
    write_map(1, '{count: 7'd18, first: 11'd2040});
    write_map(2, '{count: 7'd5, first: 11'd0});
    write_map(3, '{count: 7'd100, first: 11'd600});
    write_map(4, '{count: 7'd1, first: 11'd11});
    write_map(5, '{count: 7'd0, first: 11'd300});
    set_enable(1'b1);

    // One record with chosen words on two links
    for (int n = 0; n < 6; n++) begin
      make_record(30, 8, 20, n[0]);
      for (int i = rec_start[n]; i < rec_start[n] + rec_count[n]; i++) begin
        bit [31:0] word;
        word = 32'(pick(0, 6));
        roi_words[i] = word;
      end
    end
    // Patch the beats with the chosen words
    begin
      int next;
      next = 0;
      foreach (beats_q[b]) begin
        for (int i = 0; i < 4; i++) begin
          if (beats_q[b].roi[i]) begin
            beats_q[b].data[32*i+:32] = roi_words[next];
            next++;
          end
        end
      end
    end
    drain(200);
    compare_records(0, 6);
  endtask

  // Random tables, selectors, spaces and limits under random backpressure
  task automatic test_random(input int phases, input int records);
    int first;
    wait_clear();
    load_map_random(0, 30);
    set_enable(1'b1);
    first = 0;
    for (int phase = 0; phase < phases; phase++) begin
      case (phase % 4)
        0: layout_even(int'(pick(4, 64)));
        1: layout_random_spans();
        2: layout_broken();
        default: layout_random_spans();
      endcase
      load_servers(layout);
      for (int k = 0; k < LINKS; k++) begin
        link_sel_t sel;
        sel = link_sel_t'(rnd());
        if (pick(0, 1) == 0) begin
          sel.pos_lsb = 5'(pick(0, 20));
          sel.pos_w   = 4'(pick(6, 15));
        end
        set_selector(k, sel);
      end
      case (pick(
          0, 5
      ))
        0: set_space(pick(1, 100));
        1: set_space(0);
        2: set_space(pick(2049, 4095));
        default: set_space(pick(1000, 2048));
      endcase
      set_limit((pick(0, 3) == 0) ? pick(0, 40) : 2047);
      for (int i = 0; i < 30; i++) write_map(int'(pick(0, MapEntries - 1)), map_entry_t'(rnd()));
      p_rec = int'(pick(30, 100));
      p_req_ready = int'(pick(20, 100));
      for (int n = 0; n < records; n++) begin
        make_record(int'(pick(20, 100)), 0, 50, 1'b1);
      end
      drain(400);
      compare_records(first, rec_l1id.size());
      first = rec_l1id.size();
      check(got_q.size() == 0, $sformatf("%0d requests beyond the model", got_q.size()));
      got_q.delete();
      begin
        bit [31:0] status;
        read_reg(REQ_STATUS, status);
        check(status[0] == span_err_model, $sformatf(
              "phase %0d: SPAN_ERR %0d, model %0d", phase, status[0], span_err_model));
        write_reg(REQ_STATUS, 32'h1);
        span_err_model = 1'b0;
      end
    end
  endtask

  // Server table rewritten while events are walked
  task automatic test_table_traffic();
    bit [7:0] base        [Robs];
    int       write_rob   [   $];
    bit [7:0] write_server[   $];
    int       version;
    int       writes;
    wait_clear();
    load_map_random(5, 30);
    layout_even(12);
    load_servers(layout);
    base = srv_model;
    set_enable(1'b1);
    p_rec = 100;
    p_req_ready = 60;
    for (int n = 0; n < 60; n++) make_record(int'(pick(50, 100)), 8, 40, 1'b0);

    // Table writes in the background of the traffic
    writes = 0;
    while (beats_q.size() > 0 || writes < 20) begin
      int rob;
      bit [7:0] server;
      rob = int'(pick(0, Robs - 1));
      server = 8'(rnd());
      write_reg(TABLE_ADDR, TABLE_SERVER | 32'(rob));
      write_reg(TABLE_DATA, 32'(server));
      write_rob.push_back(rob);
      write_server.push_back(server);
      srv_model[rob] = server;
      writes++;
    end
    drain(400);

    // Each record must match one table version, versions in order
    version = 0;
    for (int r = 0; r < rec_l1id.size(); r++) begin
      bit       matched;
      bit [7:0] servers [Robs];
      servers = base;
      for (int w = 0; w < version; w++) servers[write_rob[w]] = write_server[w];
      matched = 1'b0;
      for (int v = version; v <= writes && !matched; v++) begin
        req_beat_t want     [$];
        bit        span_err;
        bit        same;
        int        walk;
        if (v > version) servers[write_rob[v-1]] = write_server[v-1];
        predict(r, servers, want, span_err, walk);
        same = (got_q.size() >= want.size());
        for (int i = 0; i < want.size() && same; i++) same = (got_q[i] == want[i]);
        if (same && (got_q.size() > want.size())) begin
          same = (got_q[want.size()].l1id != rec_l1id[r]);
        end
        if (same) begin
          matched = 1'b1;
          version = v;
          for (int i = 0; i < want.size(); i++) void'(got_q.pop_front());
        end
      end
      check(matched, $sformatf("record %0d matches no server table version from %0d", r, version));
      checked_records++;
      if (!matched) break;
    end
    $display("lrb_robreq_tb: %0d server writes under traffic, last version seen %0d", writes,
             version);
    check(version > 0, "no record saw a server table write");
  endtask

  // Flush under traffic, then the reset pin under traffic
  task automatic test_resets();
    bit [31:0] data;
    wait_clear();
    load_map_random(5, 30);
    layout_random_spans();
    load_servers(layout);
    set_space(1500);
    set_enable(1'b1);
    p_req_ready = 50;
    for (int n = 0; n < 20; n++) make_record(80, 8, 48, 1'b1);
    repeat (int'(pick(300, 1500))) @(posedge clk);
    flush();

    // Registers and tables survive, and an access right after the flush works
    read_reg(ROB_SPACE, data);
    check(data == 1500, "ROB_SPACE lost in the flush");
    got_q.delete();
    beats_q.delete();
    begin
      int first;
      first = rec_l1id.size();
      for (int n = 0; n < 20; n++) make_record(80, 8, 48, 1'b1);
      drain(400);
      compare_records(first, rec_l1id.size());
      check(got_q.size() == 0, "requests beyond the model after the flush");
    end

    // The reset pin under traffic clears the tables and registers
    for (int n = 0; n < 10; n++) make_record(80, 8, 48, 1'b1);
    repeat (int'(pick(100, 800))) @(posedge clk);
    pin_reset();
    @(posedge clk);
    #1 check(rec_ready, "record stream held in the first cycle after reset");
    expect_reg(REQ_STATUS, 32'h2);
    wait_clear();
    expect_reg(ROB_SPACE, 32'd2048);
    write_reg(TABLE_ADDR, TABLE_SERVER | 32'd100);
    expect_reg(TABLE_DATA, 32'h0);
    write_reg(TABLE_ADDR, 32'd100);
    expect_reg(TABLE_DATA, 32'h0);

    // Records while disabled send nothing, and the zero tables send nothing
    begin
      int first;
      first = rec_l1id.size();
      for (int n = 0; n < 5; n++) make_record(80, 8, 48, 1'b1);
      set_enable(1'b1);
      for (int n = 0; n < 5; n++) make_record(80, 8, 48, 1'b1);
      drain(300);
      check(requests_seen > 0, "no request before the reset");
      check(got_q.size() == 0, "requests from cleared tables");
      compare_records(first, rec_l1id.size());
    end
  endtask

  // Throughput at the rate of the requirements
  task automatic test_throughput(input int events);
    link_sel_t   sel;
    longint      start;
    longint      total_requests;
    longint      next_arrival;
    int unsigned traffic_seed;
    traffic_seed = rnd() | 1;
    wait_clear();
    load_map_random(13, 24);
    layout_even(12);
    load_servers(layout);
    sel = '0;
    sel.pos_w = 4'd12;
    for (int k = 0; k < LINKS; k++) set_selector(k, sel);
    set_enable(1'b1);
    p_rec = 100;
    p_req_ready = 100;
    rec_stall_cycles = 0;

    // The traffic restarts from a seed drawn before the tables were loaded,
    // so it does not move with the wait states of the table writes
    rng_state = traffic_seed;
    start = cycle;
    next_arrival = cycle;
    for (int n = 0; n < events; n++) begin
      real gap;
      while (cycle < next_arrival) @(posedge clk);
      make_record(100, 8, 48, 1'b0);
      gap = -480.0 * $ln(1.0 - real'(pick(0, 999_999)) / 1.0e6);
      next_arrival = next_arrival + longint'(gap);
    end
    drain(600);
    total_requests = requests_seen;
    compare_records(0, rec_l1id.size());
    $display("lrb_robreq_tb: throughput %0d events in %0d cycles, %0d requests (%0.1f per event)",
             events, cycle - start, total_requests, real'(total_requests) / events);
    $display(
        "lrb_robreq_tb: record stream held %0d of %0d cycles (%0.3f %%), last request %0d cycles after the last record beat",
        rec_stall_cycles, cycle - start, 100.0 * rec_stall_cycles / (cycle - start),
        last_req_cycle - last_beat_cycle);
    check(real'(total_requests) / events > 150.0, "fewer requests per event than the target load");
    check_drain(0, rec_l1id.size());
    $display(
        "lrb_robreq_tb: longest drain %0d cycles, least margin to the bound %0d cycles, last record %0d cycles against a bound of %0d",
        drain_worst, drain_slack, drain_last, bound_last);
  endtask

  // Drain bound under loads that stress each of its terms, requests ready
  task automatic test_drain(input int phases, input int records);
    int first;
    wait_clear();
    set_enable(1'b1);
    p_req_ready = 100;
    first = 0;
    for (int phase = 0; phase < phases; phase++) begin
      int shape;
      longint gap;
      shape = phase % 4;
      case (shape)
        0: layout_even(int'(pick(2, 12)));
        1: layout_random_spans();
        2: layout_broken();
        default: layout_even(int'(pick(20, 64)));
      endcase
      load_servers(layout);
      write_reg(TABLE_ADDR, 32'h0);
      for (int index = 0; index < MapEntries; index++) begin
        map_entry_t entry;
        entry.first = ROB_W'(rnd());
        entry.count = (shape == 0) ? ROB_COUNT_W'(pick(40, 127)) : ROB_COUNT_W'(pick(0, 30));
        write_reg(TABLE_DATA, {9'b0, entry.count, 5'b0, entry.first});
        map_model[index] = entry;
      end
      for (int k = 0; k < LINKS; k++) begin
        link_sel_t sel;
        sel = '0;
        sel.pos_w = 4'd12;
        set_selector(k, sel);
      end
      set_space((pick(0, 2) == 0) ? pick(300, 2047) : 2048);
      set_limit((pick(0, 3) == 0) ? pick(1, 40) : 2047);
      p_rec = (pick(0, 1) == 0) ? 100 : int'(pick(40, 99));
      gap   = (phase % 2 == 0) ? 0 : longint'(pick(50, 400));
      for (int n = 0; n < records; n++) begin
        if (shape == 0) make_record(int'(pick(5, 30)), 0, 6, 1'b1);
        else make_record(int'(pick(20, 100)), 0, 48, 1'b1);
        if (gap > 0) repeat (int'(pick(0, 2 * gap))) @(posedge clk);
      end
      drain(400);
      check_drain(first, rec_l1id.size());
      $display(
          "lrb_robreq_tb: phase %0d, %0d records, longest drain %0d cycles, least margin to the bound %0d cycles",
          phase, rec_l1id.size() - first, drain_worst, drain_slack);
      compare_records(first, rec_l1id.size());
      first = rec_l1id.size();
      check(got_q.size() == 0, $sformatf("%0d requests beyond the model", got_q.size()));
      got_q.delete();
      req_cycle.delete();
      write_reg(REQ_STATUS, 32'h1);
      span_err_model = 1'b0;
    end
  endtask

  // Latency of an isolated record
  task automatic test_latency();
    link_sel_t sel;
    longint    first_req;
    wait_clear();
    write_map(0, '{count: 7'd3, first: 11'd500});
    sel = '0;
    for (int k = 0; k < LINKS; k++) set_selector(k, sel);
    set_enable(1'b1);
    make_record(100, 4, 4, 1'b0);
    while (beats_q.size() > 0) @(posedge clk);
    while (!req_tvalid) @(posedge clk);
    first_req = cycle;
    $display("lrb_robreq_tb: first request %0d cycles after the last record beat",
             first_req - last_beat_cycle);
    check(first_req - last_beat_cycle <= 24, "latency of an isolated record above 24 cycles");
    drain(50);
    compare_records(0, 1);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  function automatic void split(input string list, ref string parts[$]);
    string part = "";
    parts.delete();
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        parts.push_back(part);
        part = "";
      end else begin
        part = {part, string'(list[i])};
      end
    end
    parts.push_back(part);
  endfunction

  initial begin
    string name;
    string test;
    string scenarios[$];
    int unsigned seed;

    if (!$value$plusargs("LRB_TEST=%s", name)) name = "robreq";
    if (!$value$plusargs("test=%s", test)) test = name;
    if ($value$plusargs("seed=%d", seed)) rng_state = seed * 32'h9E37_79B9 + 1;
    else rng_state = $urandom() | 1;

    split(test, scenarios);
    foreach (scenarios[i]) begin
      pin_reset();
      rec_l1id.delete();
      rec_node.delete();
      rec_handle.delete();
      rec_start.delete();
      rec_count.delete();
      rec_enabled.delete();
      rec_map_cycles.delete();
      rec_map_lag.delete();
      rec_begin_cycle.delete();
      rec_end_cycle.delete();
      req_cycle.delete();
      roi_words.delete();
      roi_links.delete();
      checked_records = 0;
      p_rec = 100;
      p_req_ready = 100;
      $display("lrb_robreq_tb: scenario %s", scenarios[i]);
      case (scenarios[i])
        "robreq_regs":          test_regs();
        "robreq_directed":      test_directed();
        "robreq_random":        test_random(8, 25);
        "robreq_table_traffic": test_table_traffic();
        "robreq_resets":        test_resets();
        "robreq_throughput":    test_throughput(300);
        "robreq_latency":       test_latency();
        "robreq_drain":         test_drain(8, 30);
        default:                $fatal(1, "lrb_robreq_tb: unknown scenario %s", scenarios[i]);
      endcase
      $display("lrb_robreq_tb: %s done, %0d records compared", scenarios[i], checked_records);
    end

    if (errors == 0) begin
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule
