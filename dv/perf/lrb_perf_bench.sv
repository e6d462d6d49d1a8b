// ============================================================================
// lrb_perf_bench.sv
// Latency, throughput and capacity bench around lrb_top
// ============================================================================

module lrb_perf_bench
  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_perf_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL_D
) ();

`ifdef LRB_ROIB_R
  import lrb_tb_req_pkg::*;
`endif

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;
  localparam int unsigned HANDLES = CFG.handles;
  localparam int unsigned ERRORS_SHOWN = 20;

  // Targets of the specification
  localparam int unsigned LATENCY_LIMIT = 48;
  localparam real XOFF_LIMIT_PCT = 1.0;

  // Throughput stimulus of the requirements, at 480 MHz
  localparam real EVENT_SPACING = 480.0;
  localparam int unsigned SKEW_CYCLES = 9_600;
  localparam int unsigned DATA_MIN = 8;
  localparam int unsigned DATA_MAX = 48;
  localparam int unsigned STATUS_WORDS = 2;
  localparam int unsigned NODE_LATENCY = 4_800_000;
  localparam int unsigned THROUGHPUT_CREDIT = 64;

  // ==========================================================================
  // Clock, reset and bookkeeping
  // ==========================================================================

  // Reset starts high so that its fall at time zero resets the flops at once
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 1_000_000;
  string test_name = "none";
  int unsigned checks = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle >= watchdog);
    $display("LRB-TEST FAIL %s watchdog at cycle %0d", test_name, cycle);
    $fatal(1, "%s: watchdog", test_name);
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= ERRORS_SHOWN) $error("%s: %s", test_name, what);
    end
  endfunction

  function automatic void figure(string name, string value);
    $display("LRB-FIGURE %s.%s %s", test_name, name, value);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [                LINKS-1:0][WORD_W-1:0] link_data;
  logic [                LINKS-1:0]             link_ctrl;
  logic [                LINKS-1:0]             link_valid;
  logic [                LINKS-1:0]             link_xoff;

  logic                                         dec_in_tvalid;
  logic                                         dec_in_tready;
  logic [           DEC_DATA_W-1:0]             dec_in_tdata;
  logic                                         dec_out_tvalid;
  logic                                         dec_out_tready;
  logic [           DEC_DATA_W-1:0]             dec_out_tdata;

  logic                                         rec_tvalid;
  logic                                         rec_tready;
  logic [               BEAT_W-1:0]             rec_tdata;
  logic [               KEEP_W-1:0]             rec_tkeep;
  logic                                         rec_tlast;
  logic [               NODE_W-1:0]             rec_tdest;

  logic                                         mon_tvalid;
  logic                                         mon_tready;
  logic [               BEAT_W-1:0]             mon_tdata;
  logic [               KEEP_W-1:0]             mon_tkeep;
  logic                                         mon_tlast;

  logic                                         req_tvalid;
  logic                                         req_tready;
  logic [               BEAT_W-1:0]             req_tdata;
  logic                                         req_tlast;
  logic [             SERVER_W-1:0]             req_tdest;

  logic                                         busy;

  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic [           APB_ADDR_W-1:0]             paddr;
  logic [           APB_DATA_W-1:0]             pwdata;
  logic [                      3:0]             pstrb;
  logic [                      2:0]             pprot;
  logic [           APB_DATA_W-1:0]             prdata;
  logic                                         pready;
  logic                                         pslverr;

  // Chip straps of a single chip unless a test sets them
  logic [lrb_pkg::CHIP_COUNT_W-1:0]             chip_count = lrb_pkg::CHIP_COUNT_W'(1);
  logic [lrb_pkg::CHIP_INDEX_W-1:0]             chip_index = '0;

  lrb_top #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_count_i    (chip_count),
      .chip_index_i    (chip_index),
      .link_data_i     (link_data),
      .link_ctrl_i     (link_ctrl),
      .link_valid_i    (link_valid),
      .link_xoff_o     (link_xoff),
      .dec_in_tvalid_i (dec_in_tvalid),
      .dec_in_tready_o (dec_in_tready),
      .dec_in_tdata_i  (dec_in_tdata),
      .dec_out_tvalid_o(dec_out_tvalid),
      .dec_out_tready_i(dec_out_tready),
      .dec_out_tdata_o (dec_out_tdata),
      .rec_tvalid_o    (rec_tvalid),
      .rec_tready_i    (rec_tready),
      .rec_tdata_o     (rec_tdata),
      .rec_tkeep_o     (rec_tkeep),
      .rec_tlast_o     (rec_tlast),
      .rec_tdest_o     (rec_tdest),
      .mon_tvalid_o    (mon_tvalid),
      .mon_tready_i    (mon_tready),
      .mon_tdata_o     (mon_tdata),
      .mon_tkeep_o     (mon_tkeep),
      .mon_tlast_o     (mon_tlast),
      .req_tvalid_o    (req_tvalid),
      .req_tready_i    (req_tready),
      .req_tdata_o     (req_tdata),
      .req_tlast_o     (req_tlast),
      .req_tdest_o     (req_tdest),
      .busy_o          (busy),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr)
  );

  // ==========================================================================
  // Models
  // ==========================================================================

  lrb_link_item link_q[LINKS][$];
  bit link_sending[LINKS];

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    lrb_link_bfm #(
        .LINK(k)
    ) bfm (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .data_o (link_data[k]),
        .ctrl_o (link_ctrl[k]),
        .valid_o(link_valid[k]),
        .xoff_i (link_xoff[k])
    );

    initial begin
      lrb_link_item item;
      link_sending[k] = 1'b0;
      forever begin
        while (link_q[k].size() == 0) @(posedge clk);
        link_sending[k] = 1'b1;
        item = link_q[k].pop_front();
        bfm.send_at(item.cycle, item.words);
        link_sending[k] = 1'b0;
      end
    end
  end

  lrb_apb_bfm apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) rec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(rec_tvalid),
      .tready_o(rec_tready),
      .tdata_i (rec_tdata),
      .tkeep_i (rec_tkeep),
      .tlast_i (rec_tlast),
      .tdest_i (rec_tdest)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) mon_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(mon_tvalid),
      .tready_o(mon_tready),
      .tdata_i (mon_tdata),
      .tkeep_i (mon_tkeep),
      .tlast_i (mon_tlast),
      .tdest_i ('0)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(SERVER_W)
  ) req_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(req_tvalid),
      .tready_o(req_tready),
      .tdata_i (req_tdata),
      .tkeep_i ('1),
      .tlast_i (req_tlast),
      .tdest_i (req_tdest)
  );

  lrb_axis_sink #(
      .DATA_W(DEC_DATA_W),
      .DEST_W(1)
  ) dec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(dec_out_tvalid),
      .tready_o(dec_out_tready),
      .tdata_i (dec_out_tdata),
      .tkeep_i ('1),
      .tlast_i (1'b1),
      .tdest_i (1'b0)
  );

  lrb_node_farm #(
      .NODES(NODES)
  ) farm (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rec_fire_i  (rec_tvalid && rec_tready),
      .rec_tdata_i (rec_tdata),
      .rec_tdest_i (rec_tdest),
      .rec_tlast_i (rec_tlast),
      .dec_tvalid_o(dec_in_tvalid),
      .dec_tready_i(dec_in_tready),
      .dec_tdata_o (dec_in_tdata)
  );

  // ==========================================================================
  // Expected events and dispatch state
  // ==========================================================================

  lrb_event expect_q[logic [L1ID_W-1:0]];
  bit recorded[logic [L1ID_W-1:0]];
  dispatch_t dispatched[logic [HANDLE_W-1:0]];

  longint unsigned records = 0;
  longint unsigned notices = 0;
  longint unsigned forwarded = 0;
  longint unsigned forced = 0;
  longint unsigned accepted_in = 0;
  longint unsigned node_records[NODES];
  longint unsigned rec_starts = 0;
  longint unsigned node_starts[NODES];
  longint unsigned node_accepted[NODES];

  initial begin
    for (int n = 0; n < NODES; n++) begin
      node_starts[n]   = 0;
      node_records[n]  = 0;
      node_accepted[n] = 0;
    end
  end

`ifdef LRB_ROIB_R
  // ==========================================================================
  // Request tables and counts
  // ==========================================================================

  localparam int unsigned SPAN_ROBS = 12;
  localparam int unsigned ROBS_MIN = 16;
  localparam int unsigned ROBS_MAX = 20;
  localparam int unsigned REQUEST_READY_PCT = 90;

  logic [31:0] perf_map[MAP_ENTRIES];
  int unsigned perf_servers[ROB_LIMIT];
  logic [31:0] perf_sel[MAX_LINKS];
  longint unsigned requests_expected = 0;
  longint unsigned requests = 0;
  longint unsigned request_stall_cycles = 0;
  longint unsigned record_hold_cycles = 0;

  initial begin
    foreach (perf_map[i]) perf_map[i] = '0;
    foreach (perf_servers[r]) perf_servers[r] = 0;
    foreach (perf_sel[k]) perf_sel[k] = RESET_LINK_SEL;
  end

  // The builder holds the record stream through the top-level ready
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_tvalid && req_tready) requests++;
      if (req_tvalid && !req_tready) request_stall_cycles++;
      if (dut.rec_tvalid && !dut.robreq_ready) record_hold_cycles++;
    end
  end

  // Map of 16 to 20 ROBs per RoI anywhere in the ROB space, twelve ROBs per
  // server, every data word an RoI word
  task automatic load_request_tables();
    logic [31:0] value;
    int unsigned polls;
    polls = 0;
    do begin
      apb.read_ok(REG_REQ_STATUS, value);
      polls++;
    end while (value[REQ_STATUS_CLEARING] && polls < 3000);
    check(!value[REQ_STATUS_CLEARING], "request tables cleared after reset");
    apb.write_ok(REG_ROB_SPACE, ROB_LIMIT);
    for (int k = 0; k < LINKS; k++) begin
      perf_sel[k] = k < (LINKS * 5) / 8 ? RESET_LINK_SEL : JET_LINK_SEL;
      apb.write_ok(REG_LINK_SEL + 16'(4 * k), perf_sel[k]);
    end
    apb.write_ok(REG_TABLE_ADDR, 32'h0);
    for (int unsigned i = 0; i < MAP_ENTRIES; i++) begin
      perf_map[i] = (32'($urandom_range(ROBS_MAX, ROBS_MIN)) << 16) |
          32'($urandom_range(ROB_LIMIT - 1));
      apb.write_ok(REG_TABLE_DATA, perf_map[i]);
    end
    apb.write_ok(REG_TABLE_ADDR, 32'h1 << TABLE_SEL_BIT);
    for (int unsigned r = 0; r < ROB_LIMIT; r++) begin
      perf_servers[r] = r / SPAN_ROBS;
      apb.write_ok(REG_TABLE_DATA, perf_servers[r]);
    end
    apb.write_ok(REG_REQ_CTRL, 32'h1);
    req_sink.ready_pct = REQUEST_READY_PCT;
  endtask
`endif

  function automatic lrb_event make_event(logic [L1ID_W-1:0] l1id, int unsigned data_min,
                                          int unsigned data_max, int unsigned status_words,
                                          output link_word_q_t words[MAX_LINKS]);
    lrb_event event_exp;
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
`ifdef LRB_ROIB_R
    rob_set_t event_robs;
    event_robs = '{default: 1'b0};
`endif
    event_exp = new(l1id);
    bcid = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    event_exp.bcid = bcid;
    event_exp.ttype = ttype;
    for (int unsigned k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      frag = new(k, l1id);
      frag.bcid = bcid;
      frag.ttype = ttype;
      frag.evtype = $urandom;
      frag.data_first = 1'($urandom_range(1));
      frag.fill($urandom_range(data_max, data_min), status_words);
`ifdef LRB_ROIB_R
      frag.data = roi_words(k < (LINKS * 5) / 8, frag.data.size(), 1);
      foreach (frag.data[i]) begin
        add_range(event_robs, perf_map[map_index(perf_sel[k], frag.data[i])], ROB_LIMIT);
      end
`endif
      words[k] = frag.build();
      event_exp.words[k] = frag.stored();
      event_exp.present[k] = 1'b1;
    end
`ifdef LRB_ROIB_R
    requests_expected += split_requests(event_robs, perf_servers, l1id, 0, 0, 1'b0).size();
`endif
    expect_q[l1id] = event_exp;
    return event_exp;
  endfunction

  // ==========================================================================
  // Record checks
  // ==========================================================================

  longint unsigned rec_start_q[$];
  longint unsigned end_cycle[logic [L1ID_W-1:0]];
  int unsigned latency_max = 0;
  longint unsigned latency_sum = 0;
  longint unsigned latency_count = 0;
  int unsigned last_latency = 0;

  function automatic void check_record(axis_packet_t packet);
    rec_hdr0_t header;
    lrb_event event_exp;
    longint unsigned start;
    int unsigned beat;

    header = rec_hdr0_t'(packet[0].tdata);
    start  = (rec_start_q.size() > 0) ? rec_start_q.pop_front() : 0;
    check(packet[0].tdest == header.node, $sformatf(
          "L1ID 0x%08h header node %0d on TDEST %0d", header.l1id, header.node, packet[0].tdest));

    if (header.kind == KIND_NOTICE) begin
      check(packet.size() == 1 && header.beats == 1, "notice of one beat");
      return;
    end

    // Record header
    check(header.kind == KIND_RECORD, $sformatf("packet kind %0d", header.kind));
    check(int'(header.beats) == packet.size(), $sformatf(
          "L1ID 0x%08h length field %0d, %0d beats seen", header.l1id, header.beats, packet.size()
          ));
    check(!recorded.exists(header.l1id), $sformatf("L1ID 0x%08h recorded twice", header.l1id));
    check(expect_q.exists(header.l1id), $sformatf("L1ID 0x%08h was never sent", header.l1id));
    recorded[header.l1id] = 1'b1;
    records++;
    if (header.node < NODES) node_records[header.node]++;
    check(header.gen == '0 && header.epoch == '0 && header.rsvd == '0,
          "generation, epoch and reserved bits zero");
    if (!expect_q.exists(header.l1id)) return;
    event_exp = expect_q[header.l1id];
    expect_q.delete(header.l1id);

    // Latency from the last end word
    if (end_cycle.exists(header.l1id)) begin
      last_latency = int'(start - end_cycle[header.l1id]);
      end_cycle.delete(header.l1id);
      latency_sum += last_latency;
      latency_count++;
      if (last_latency > latency_max) latency_max = last_latency;
    end

    // Every link delivers every event in these tests
    check(!header.tout && header.missing == '0, $sformatf(
          "L1ID 0x%08h TOUT %0b missing 0x%04h", header.l1id, header.tout, header.missing));
    check(header.present == event_exp.present, $sformatf(
          "L1ID 0x%08h present 0x%04h, sent 0x%04h", header.l1id, header.present, event_exp.present
          ));
    check(header.bcid == event_exp.bcid && header.ttype == event_exp.ttype, $sformatf(
          "L1ID 0x%08h BCID 0x%03h type 0x%02h", header.l1id, header.bcid, header.ttype));
    if (packet.size() < REC_HDR_BEATS) return;

    // Word counts and error summaries
    for (int unsigned b = 0; b < REC_HDR_BEATS; b++) begin
      check(packet[b].tkeep == '1 && !packet[b].tlast, $sformatf(
            "L1ID 0x%08h header beat %0d TKEEP 0x%04h", header.l1id, b, packet[b].tkeep));
    end
    for (int unsigned k = 0; k < MAX_LINKS; k++) begin
      int unsigned count;
      count = header.present[k] ? event_exp.words[k].size() : 0;
      check(packet[1].tdata[8*k+:8] == 8'(count), $sformatf(
            "L1ID 0x%08h link %0d count %0d for %0d", header.l1id, k, packet[1].tdata[8*k+:8], count
            ));
      check(packet[2].tdata[8*k+:8] == 8'h00, $sformatf(
            "L1ID 0x%08h link %0d error summary 0x%02h", header.l1id, k, packet[2].tdata[8*k+:8]));
    end

    // Fragments bit for bit, in link order
    beat = REC_HDR_BEATS;
    for (int unsigned k = 0; k < LINKS; k++) begin
      if (!header.present[k]) continue;
      for (int unsigned w = 0; w < event_exp.words[k].size(); w += WORDS_PER_BEAT) begin
        logic [BEAT_W-1:0] data;
        logic [KEEP_W-1:0] keep;
        data = '0;
        keep = '0;
        for (int unsigned i = 0; i < WORDS_PER_BEAT; i++) begin
          if (w + i < event_exp.words[k].size()) begin
            data[WORD_W*i+:WORD_W] = event_exp.words[k][w+i];
            keep[4*i+:4] = 4'hF;
          end
        end
        if (beat >= packet.size()) begin
          check(1'b0, $sformatf("L1ID 0x%08h record short at link %0d", header.l1id, k));
          return;
        end
        check(packet[beat].tdata == data && packet[beat].tkeep == keep, $sformatf(
              "L1ID 0x%08h link %0d words %0d+ differ", header.l1id, k, w));
        beat++;
      end
    end
    check(beat == packet.size(), $sformatf(
          "L1ID 0x%08h record of %0d beats, %0d expected", header.l1id, packet.size(), beat));
    check(packet[packet.size()-1].tlast, "TLAST on the last beat");
  endfunction

  // Dispatch is noted at the first beat, because a decision may come back
  // before the record has ended.
  function automatic void note_header(rec_hdr0_t header);
    dispatch_t entry;
    if (header.kind == KIND_NOTICE) begin
      notices++;
      check(dispatched.exists(header.handle), $sformatf(
            "notice for unknown handle %0d", header.handle));
      if (dispatched.exists(header.handle)) begin
        check(dispatched[header.handle].l1id == header.l1id, "notice L1ID");
        dispatched[header.handle].node = header.node;
        dispatched[header.handle].gen  = header.gen;
      end
      return;
    end
    check(!dispatched.exists(header.handle), $sformatf("handle %0d in use twice", header.handle));
    entry.l1id = header.l1id;
    entry.node = header.node;
    entry.gen = header.gen;
    dispatched[header.handle] = entry;
  endfunction

  function automatic void check_decision(logic [DEC_DATA_W-1:0] raw);
    dec_word_t word;
    word = dec_word_t'(raw);
    check(dispatched.exists(word.handle), $sformatf(
          "decision for handle %0d not outstanding", word.handle));
    if (!dispatched.exists(word.handle)) return;
    check(
        dispatched[word.handle].l1id == word.l1id && dispatched[word.handle].node == word.node
          && dispatched[word.handle].gen == word.gen && word.epoch == '0,
        $sformatf("decision fields for L1ID 0x%08h", word.l1id));
    if (word.forced) forced++;
    else begin
      check(word.decision == farm.decision_bits(word.l1id), $sformatf(
            "L1ID 0x%08h decision bits 0x%0h", word.l1id, word.decision));
      forwarded++;
    end
    dispatched.delete(word.handle);
  endfunction

  initial begin
    axis_packet_t packet;
    rec_sink.capture = 1'b1;
    forever begin
      rec_sink.get_packet(packet);
      check_record(packet);
    end
  end

  initial begin
    axis_packet_t packet;
    forever begin
      dec_sink.get_packet(packet);
      check_decision(packet[0].tdata[DEC_DATA_W-1:0]);
    end
  end

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  function automatic beat_kind_e rec_header_kind();
    rec_hdr0_t header;
    header = rec_hdr0_t'(rec_tdata);
    return header.kind;
  endfunction

  int unsigned word_pos[LINKS];
  logic [L1ID_W-1:0] frag_l1id[LINKS];
  logic rec_in_packet = 1'b0;
  logic rec_start_logged = 1'b0;
  longint unsigned idle_output_violations = 0;
  longint unsigned unknown_level_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_in_packet    = 1'b0;
      rec_start_logged = 1'b0;
      for (int k = 0; k < LINKS; k++) word_pos[k] = 0;
    end else begin
      for (int k = 0; k < LINKS; k++) begin
        if (link_valid[k]) begin
          if (link_ctrl[k] && link_data[k] == RST_START_WORD) word_pos[k] = 0;
          else if (link_ctrl[k] && link_data[k] == RST_END_WORD) end_cycle[frag_l1id[k]] = cycle;
          else begin
            word_pos[k]++;
            if (word_pos[k] == HDR_POS_L1ID + 1) frag_l1id[k] = link_data[k];
          end
        end
      end

      if (rec_tvalid && !rec_in_packet && !rec_start_logged) begin
        rec_start_q.push_back(cycle);
        rec_start_logged = 1'b1;
        if (rec_header_kind() == KIND_RECORD) begin
          rec_starts++;
          if (rec_tdest < NODES) node_starts[rec_tdest]++;
        end
      end
      if (rec_tvalid && rec_tready) begin
        if (!rec_in_packet) note_header(rec_hdr0_t'(rec_tdata));
        rec_in_packet    = !rec_tlast;
        rec_start_logged = 1'b0;
      end

      if (dec_in_tvalid && dec_in_tready) begin
        dec_word_t word;
        word = dec_word_t'(dec_in_tdata);
        accepted_in++;
        if (word.node < NODES) node_accepted[word.node]++;
      end

      if ($isunknown({link_xoff, busy})) unknown_level_cycles++;
      if (mon_tvalid) idle_output_violations++;
      if (req_tvalid && !CFG.robreq) idle_output_violations++;
    end
  end

  // XOFF and BUSY statistics over the measured window
  bit measuring = 1'b0;
  longint unsigned link_cycles = 0;
  longint unsigned xoff_link_cycles = 0;
  longint unsigned busy_cycles = 0;
  longint unsigned busy_rises = 0;
  logic busy_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      link_cycles += LINKS;
      xoff_link_cycles += $countones(link_xoff);
      if (busy) busy_cycles++;
      if (busy && !busy_seen) busy_rises++;
      busy_seen = busy;
    end else begin
      busy_seen = busy;
    end
  end

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
  endtask

  task automatic set_node(input int unsigned node, input bit enable, input int unsigned weight,
                          input int unsigned credit);
    apb.write_ok(REG_NODE_CFG + 16'(4 * node), {15'b0, enable, 4'b0, 4'(weight), 8'(credit)});
  endtask

  task automatic wait_cycles(input longint unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_links_idle();
    bit idle;
    do begin
      @(posedge clk);
      idle = 1'b1;
      for (int k = 0; k < LINKS; k++) if (link_q[k].size() != 0 || link_sending[k]) idle = 1'b0;
    end while (!idle);
  endtask

  // Waits for every sent event to leave as a record, up to a limit
  task automatic wait_records(input longint unsigned limit, output bit done);
    longint unsigned deadline;
    deadline = cycle + limit;
    while (expect_q.size() != 0 && cycle < deadline) @(posedge clk);
    done = (expect_q.size() == 0);
  endtask

  task automatic wait_decisions(input longint unsigned limit, output bit done);
    longint unsigned deadline;
    deadline = cycle + limit;
    while (dispatched.size() != 0 && cycle < deadline) @(posedge clk);
    done = (dispatched.size() == 0);
  endtask

  task automatic schedule_event(input lrb_event event_exp, input link_word_q_t words[MAX_LINKS],
                                input longint unsigned start[MAX_LINKS]);
    for (int k = 0; k < LINKS; k++) begin
      lrb_link_item item;
      item = new(start[k], words[k]);
      link_q[k].push_back(item);
    end
  endtask

  task automatic final_checks();
    check(idle_output_violations == 0, "monitor or request stream left idle");
    check(unknown_level_cycles == 0, $sformatf(
          "XOFF or BUSY unknown in %0d cycles", unknown_level_cycles));
    check(rec_sink.reset_valid_cycles == 0 && dec_sink.reset_valid_cycles == 0,
          "outputs idle in reset");
    check(farm.header_errors == 0, "node farm saw well-formed headers");
    for (int k = 0; k < LINKS; k++) check(link_q[k].size() == 0, "link schedule drained");
  endtask

  // ==========================================================================
  // Latency
  // ==========================================================================

  // Stored sizes of 11, 41 and 61 words: empty, average and maximum
  task automatic test_latency(input bit all_links);
    string names[3] = '{"empty", "average", "maximum"};
    int unsigned data_words[3] = '{0, 28, 48};
    int unsigned status_words[3] = '{0, 2, 2};
    logic [L1ID_W-1:0] l1id;
    int unsigned trials;
    bit done;

    watchdog = 200_000;
    trials   = 4;
    void'($value$plusargs("trials=%d", trials));
    for (int n = 0; n < NODES; n++) set_node(n, 1'b1, 1, RST_CREDIT);
    farm.latency_dist = LAT_FIXED;
    farm.latency_mean = 100;
    wait_cycles(50);
    l1id = '0;
    for (int size = 0; size < 3; size++) begin
      int unsigned worst;
      worst = 0;
      for (int trial = 0; trial < trials; trial++) begin
        lrb_event event_exp;
        link_word_q_t words[MAX_LINKS];
        longint unsigned start[MAX_LINKS];
        int unsigned last_link;
        event_exp = make_event(l1id, data_words[size], data_words[size], status_words[size], words);
        last_link = $urandom_range(LINKS - 1);
        for (int k = 0; k < LINKS; k++) begin
          start[k] = cycle + 20;
          if (!all_links && k == last_link) start[k] += 400;
        end
        check(!rec_tvalid, "record stream idle before the event");
        schedule_event(event_exp, words, start);
        wait_records(5_000, done);
        check(done, $sformatf("record for L1ID 0x%08h", l1id));
        if (last_latency > worst) worst = last_latency;
        $display("%s: %s L1ID 0x%08h latency %0d", test_name, names[size], l1id, last_latency);
        wait_decisions(5_000, done);
        check(done, "decision returned");
        wait_cycles(50);
        l1id++;
      end
      figure(names[size], $sformatf("%0d", worst));
      check(worst <= LATENCY_LIMIT, $sformatf(
            "%s latency %0d above %0d", names[size], worst, LATENCY_LIMIT));
    end
    check(latency_count == 3 * trials, "every latency measured");
    final_checks();
  endtask

  // ==========================================================================
  // Throughput
  // ==========================================================================

  bit sampling_done = 1'b0;
  int unsigned occupancy_max_slots = 0;
  int unsigned occupancy_min_pages = CFG.pages;
  int unsigned occupancy_max_used = 0;

  // Datapath occupancy read over APB every thousand cycles
  task automatic sample_occupancy();
    logic [31:0] value;
    while (!sampling_done) begin
      apb.read_ok(REG_SLOTS_USED, value);
      if (value > occupancy_max_slots) occupancy_max_slots = value;
      apb.read_ok(REG_FREE_PAGES, value);
      if (value < occupancy_min_pages) occupancy_min_pages = value;
      apb.read_ok(REG_DEC_USED, value);
      if (value > occupancy_max_used) occupancy_max_used = value;
      wait_cycles(1000);
    end
  endtask

  task automatic test_throughput(input int unsigned default_events);
    int unsigned events;
    real next_time;
    longint unsigned traffic_start;
    longint unsigned traffic_end;
    bit done;
    real xoff_pct;

    events = default_events;
    void'($value$plusargs("events=%d", events));
    watchdog = longint'(events) * 480 * 3 / 2 + 400_000;

    for (int n = 0; n < NODES; n++) set_node(n, 1'b1, 1, THROUGHPUT_CREDIT);
    farm.latency_dist = LAT_EXP;
    farm.latency_mean = NODE_LATENCY;
    farm.log_en = 1'b0;
`ifdef LRB_ROIB_R
    load_request_tables();
`endif
    for (int unsigned wait_busy = 0; busy && wait_busy < 1000; wait_busy++) @(posedge clk);
    check(!busy, "BUSY low once the nodes are enabled");

    traffic_start = cycle;
    measuring = 1'b1;
    fork
      sample_occupancy();
    join_none

    next_time = real'(cycle + 100);
    for (int unsigned e = 0; e < events; e++) begin
      lrb_event event_exp;
      link_word_q_t words[MAX_LINKS];
      longint unsigned start[MAX_LINKS];
      next_time += draw_exp(EVENT_SPACING);
      while (real'(cycle) + 2.0 * SKEW_CYCLES < next_time) @(posedge clk);
      event_exp = make_event(e, DATA_MIN, DATA_MAX, STATUS_WORDS, words);
      for (int k = 0; k < LINKS; k++) start[k] = longint'(next_time) + $urandom_range(SKEW_CYCLES);
      schedule_event(event_exp, words, start);
    end
    wait_links_idle();
    traffic_end = cycle;
    measuring   = 1'b0;

    wait_records(200_000, done);
    check(done, $sformatf("%0d events never left as records", expect_q.size()));
    wait_cycles(2000);
    sampling_done = 1'b1;
    wait_cycles(2000);

    xoff_pct = 100.0 * real'(xoff_link_cycles) / real'(link_cycles);
    figure("events", $sformatf("%0d", events));
    figure("cycles", $sformatf("%0d", traffic_end - traffic_start));
    figure("event_rate_mhz", $sformatf("%0.3f", 480.0 * events / real'(traffic_end - traffic_start)
           ));
    figure("xoff_pct", $sformatf("%0.4f", xoff_pct));
    figure("busy_rose", $sformatf("%0d", busy_rises > 0));
    figure("busy_cycles", $sformatf("%0d", busy_cycles));
    figure("latency_max_under_load", $sformatf("%0d", latency_max));
    figure("latency_mean_under_load", $sformatf("%0.1f", real'(latency_sum) / latency_count));
    figure("max_slots_used", $sformatf("%0d", occupancy_max_slots));
    figure("min_free_pages", $sformatf("%0d", occupancy_min_pages));
    figure("max_decisions_used", $sformatf("%0d", occupancy_max_used));
    figure("decisions_forwarded", $sformatf("%0d", forwarded));
    figure("decisions_outstanding", $sformatf("%0d", dispatched.size()));
`ifdef LRB_ROIB_R
    for (int unsigned waited = 0; requests < requests_expected && waited < 200_000; waited++) begin
      @(posedge clk);
    end
    figure("requests", $sformatf("%0d", requests));
    figure("requests_expected", $sformatf("%0d", requests_expected));
    figure("requests_per_event", $sformatf("%0.1f", real'(requests) / events));
    figure("request_stall_cycles", $sformatf("%0d", request_stall_cycles));
    figure("record_hold_cycles", $sformatf("%0d", record_hold_cycles));
    check(requests == requests_expected, $sformatf(
          "%0d requests, the tables give %0d", requests, requests_expected));
`endif

    check(xoff_pct < XOFF_LIMIT_PCT, $sformatf("XOFF on %0.4f%% of link cycles", xoff_pct));
    check(busy_rises == 0, $sformatf("BUSY rose %0d times", busy_rises));
    check(records == events, $sformatf("%0d records for %0d events", records, events));
    check(forced == 0 && notices == 0, "no overdue decision within the run");
    check(forwarded == farm.decisions, $sformatf(
          "%0d decisions forwarded, nodes sent %0d", forwarded, farm.decisions));
    check(dispatched.size() == farm.pending_count(), $sformatf(
          "%0d records without a decision, nodes still hold %0d",
          dispatched.size(),
          farm.pending_count()
          ));
    final_checks();
  endtask

  // ==========================================================================
  // Decision capacity
  // ==========================================================================

  longint unsigned busy_rise_records = 0;
  longint unsigned busy_rise_in_use = 0;
  longint unsigned busy_fall_in_use = 0;
  longint unsigned busy_rise_count = 0;
  longint unsigned busy_fall_count = 0;
  bit track_busy = 1'b0;
  logic busy_previous = 1'b0;

  // Entries in use seen from the ports. Allocation comes before the first
  // record beat and release no earlier than decision acceptance, so the
  // device holds at least this many.
  function automatic longint unsigned in_use_floor();
    return rec_starts - accepted_in;
  endfunction

  always @(posedge clk) begin
    if (rst_n && track_busy) begin
      if (busy && !busy_previous) begin
        busy_rise_count++;
        busy_rise_records = rec_starts;
        busy_rise_in_use  = in_use_floor();
      end
      if (!busy && busy_previous) begin
        busy_fall_count++;
        busy_fall_in_use = in_use_floor();
      end
    end
    busy_previous = busy;
  end

  task automatic test_capacity_decisions();
    logic [31:0] value;
    int unsigned dec_hi;
    int unsigned dec_lo;
    int unsigned extra;
    int unsigned credit;
    int unsigned spacing;
    longint unsigned stopped_records;
    bit done;

    // Events spaced so that each record leaves before the next closes
    extra   = 80;
    credit  = (2 * HANDLES + NODES - 1) / NODES;
    spacing = REC_HDR_BEATS + LINKS * 4 + 10;
    if (spacing < 40) spacing = 40;
    watchdog = longint'(HANDLES + extra) * spacing + 300_000;

    apb.read_ok(REG_DEC_MARKS, value);
    dec_hi = value[14:0];
    dec_lo = value[30:16];
    check(dec_hi == HANDLES - 64 && dec_lo == HANDLES - 256, $sformatf(
          "DEC_MARKS reset HI %0d LO %0d", dec_hi, dec_lo));
    for (int n = 0; n < NODES; n++) set_node(n, 1'b1, 1, credit);
    farm.hold = 1'b1;
    farm.latency_dist = LAT_FIXED;
    farm.latency_mean = 20;
    wait_cycles(50);
    check(!busy, "BUSY low before traffic");
    track_busy = 1'b1;

    // Fill the table
    for (int unsigned e = 0; e < HANDLES + extra; e++) begin
      lrb_event event_exp;
      link_word_q_t words[MAX_LINKS];
      longint unsigned start[MAX_LINKS];
      event_exp = make_event(e, 0, 2, 0, words);
      for (int k = 0; k < LINKS; k++) start[k] = cycle + 2;
      schedule_event(event_exp, words, start);
      if (records < HANDLES) wait_cycles(spacing);
      else wait_cycles(2);
      if (e == dec_hi + 8) begin
        check(busy_rise_count == 1, $sformatf(
              "BUSY rose %0d times by %0d records", busy_rise_count, records));
      end
    end
    while (records < HANDLES && cycle < watchdog - 100_000) @(posedge clk);
    wait_cycles(5_000);
    stopped_records = records;
    figure("records_when_full", $sformatf("%0d", stopped_records));
    figure("busy_rise_records", $sformatf("%0d", busy_rise_records));
    check(stopped_records == HANDLES, $sformatf(
          "dispatch stopped at %0d records, table %0d", stopped_records, HANDLES));
    check(busy_rise_records >= dec_hi - 1 && busy_rise_records <= dec_hi, $sformatf(
          "BUSY rose at %0d records, DEC_HI %0d", busy_rise_records, dec_hi));
    check(busy, "BUSY high with the table full");
    apb.read_ok(REG_DEC_USED, value);
    figure("dec_used_when_full", $sformatf("%0d", value));
    check(value == HANDLES, $sformatf("DEC_USED %0d with the table full", value));
    check(expect_q.size() == extra, $sformatf(
          "%0d records waiting, %0d expected", expect_q.size(), extra));

    // Release the decisions
    farm.hold = 1'b0;
    wait_records(200_000, done);
    check(done, $sformatf("%0d waiting records never left", expect_q.size()));
    wait_decisions(50_000, done);
    check(done, $sformatf("%0d decisions never forwarded", dispatched.size()));
    wait_cycles(500);
    figure("busy_fall_in_use", $sformatf("%0d", busy_fall_in_use));
    check(records == HANDLES + extra && forwarded == HANDLES + extra, $sformatf(
          "%0d records, %0d decisions", records, forwarded));
    check(busy_fall_count >= 1 && !busy, "BUSY fell after the decisions returned");
    check(busy_fall_in_use < dec_lo, $sformatf(
          "BUSY fell with %0d entries in use, DEC_LO %0d", busy_fall_in_use, dec_lo));
    apb.read_ok(REG_DEC_USED, value);
    check(value == 0, $sformatf("DEC_USED %0d after every decision", value));
    final_checks();
  endtask

  // ==========================================================================
  // Credit bound
  // ==========================================================================

  int unsigned credit_nodes[$];
  longint unsigned credit_violations = 0;
  longint unsigned credit_peak = 0;
  bit track_credit = 1'b0;

  always @(posedge clk) begin
    if (rst_n && track_credit) begin
      longint unsigned total;
      total = 0;
      foreach (credit_nodes[i]) begin
        longint unsigned held;
        held = node_starts[credit_nodes[i]] - node_accepted[credit_nodes[i]];
        total += held;
        if (held > RST_CREDIT) credit_violations++;
      end
      if (total > credit_peak) credit_peak = total;
    end
  end

  task automatic test_capacity_credits();
    logic [31:0] value;
    int unsigned events;
    bit done;

    events = 40;
    watchdog = 200_000;
    credit_nodes = '{0, 3, NODES / 3, NODES / 2 + 1, NODES - 1};
    foreach (credit_nodes[i]) begin
      apb.read_ok(REG_NODE_CFG + 16'(4 * credit_nodes[i]), value);
      check(value == {15'b0, 1'b0, 4'b0, RST_WEIGHT, RST_CREDIT}, $sformatf(
            "NODE_CFG[%0d] reset 0x%08h", credit_nodes[i], value));
      value[NODE_CFG_ENABLE_BIT] = 1'b1;
      apb.write_ok(REG_NODE_CFG + 16'(4 * credit_nodes[i]), value);
    end
    farm.hold = 1'b1;
    farm.latency_dist = LAT_FIXED;
    farm.latency_mean = 20;
    track_credit = 1'b1;
    wait_cycles(50);

    for (int unsigned e = 0; e < events; e++) begin
      lrb_event event_exp;
      link_word_q_t words[MAX_LINKS];
      longint unsigned start[MAX_LINKS];
      event_exp = make_event(e, 0, 8, 2, words);
      for (int k = 0; k < LINKS; k++) start[k] = cycle + 2;
      schedule_event(event_exp, words, start);
      wait_cycles(60);
    end
    wait_cycles(3_000);
    figure("records_held", $sformatf("%0d", records));
    check(records == RST_CREDIT * credit_nodes.size(), $sformatf(
          "%0d records with %0d nodes of %0d credits", records, credit_nodes.size(), RST_CREDIT));
    foreach (credit_nodes[i]) begin
      apb.read_ok(REG_NODE_STAT + 16'(4 * credit_nodes[i]), value);
      check(value[7:0] == RST_CREDIT && value[16], $sformatf(
            "NODE_STAT[%0d] 0x%08h", credit_nodes[i], value));
      check(node_records[credit_nodes[i]] == RST_CREDIT, $sformatf(
            "node %0d took %0d records", credit_nodes[i], node_records[credit_nodes[i]]));
    end
    check(busy, "BUSY high with no node eligible");

    farm.hold = 1'b0;
    wait_records(100_000, done);
    check(done, $sformatf("%0d records never left", expect_q.size()));
    wait_decisions(20_000, done);
    check(done, $sformatf("%0d decisions never forwarded", dispatched.size()));
    figure("outstanding_peak", $sformatf("%0d", credit_peak));
    check(credit_violations == 0, $sformatf(
          "a node held more than %0d records in %0d cycles", RST_CREDIT, credit_violations));
    check(credit_peak <= RST_CREDIT * credit_nodes.size(), "outstanding within the credits");
    check(records == events && forwarded == events, $sformatf(
          "%0d records, %0d decisions", records, forwarded));
    final_checks();
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    void'($value$plusargs("test=%s", test_name));
    reset_dut();
    case (test_name)
      "top_latency_isolated": test_latency(1'b0);
      "top_latency_all_links": test_latency(1'b1);
      "top_throughput": test_throughput(400);
      "top_throughput_long": test_throughput(20_000);
      "top_throughput_r": test_throughput(400);
      "top_throughput_r_long": test_throughput(20_000);
      "top_capacity_decisions", "top_capacity_decisions_full": test_capacity_decisions();
      "top_capacity_credits", "top_capacity_credits_full": test_capacity_credits();
      default: check(1'b0, "unknown test");
    endcase
    if (failures == 0 && checks > 0) begin
      $display("LRB-TEST PASS %s checks=%0d", test_name, checks);
    end else begin
      $display("LRB-TEST FAIL %s failures=%0d checks=%0d", test_name, failures, checks);
    end
    $finish;
  end

endmodule
