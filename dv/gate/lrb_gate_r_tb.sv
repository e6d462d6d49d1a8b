// ============================================================================
// lrb_gate_r_tb.sv
// RoIB-R netlist events and requests from unknown state
// ============================================================================

module lrb_gate_r_tb;
  import lrb_pkg::*;
  import lrb_frag_pkg::*;

  localparam int unsigned LINKS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned RELEASE_CYCLES = 16;
  localparam int unsigned DRAIN_CYCLES = 256;

  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_NODE_CFG = 16'h0400;
  localparam logic [15:0] REG_REQ_CTRL = 16'h3000;
  localparam logic [15:0] REG_REQ_STATUS = 16'h3004;
  localparam logic [15:0] REG_ROB_SPACE = 16'h3008;
  localparam logic [15:0] REG_ROI_LIMIT = 16'h300C;
  localparam logic [15:0] REG_TABLE_ADDR = 16'h3010;
  localparam logic [15:0] REG_TABLE_DATA = 16'h3014;

  localparam int unsigned TABLE_SERVER_BIT = 16;
  localparam int unsigned MAP_COUNT_LSB = 16;
  localparam int unsigned REQ_STATUS_CLEARING = 32'h2;

  // Longest wait of a table access set up during the clear pass
  localparam int unsigned CLEAR_WAIT_MAX = 4100;

  localparam int unsigned ROB_SLOTS = 2048;
  localparam int unsigned PIECE_ROBS = 64;
  localparam int unsigned ROB_SPACE = 128;
  localparam int unsigned ROI_LIMIT_RESET = 2047;
  localparam int unsigned ROI_LIMIT_CUT = 2;

  // Field selector of every link at reset: index = w[27:16]
  localparam int unsigned SEL_BASE = 0;
  localparam int unsigned SEL_POS_LSB = 16;
  localparam int unsigned SEL_POS_W = 12;
  localparam int unsigned SEL_TYPE_LSB = 28;
  localparam int unsigned SEL_TYPE_W = 0;

  localparam logic [BCID_W-1:0] EVENT_BCID = 12'h2A5;
  localparam logic [TTYPE_W-1:0] EVENT_TTYPE = 8'h81;
  localparam int unsigned RECORD_KIND = 1;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [LINKS-1:0][WORD_W-1:0] link_data;
  logic [LINKS-1:0] link_ctrl;
  logic [LINKS-1:0] link_valid;
  logic [LINKS-1:0] link_xoff;

  logic dec_in_tvalid = 1'b0;
  logic dec_in_tready;
  logic [DEC_DATA_W-1:0] dec_in_tdata = '0;

  logic dec_out_tvalid;
  logic dec_out_tready;
  logic [DEC_DATA_W-1:0] dec_out_tdata;

  logic rec_tvalid;
  logic rec_tready;
  logic [BEAT_W-1:0] rec_tdata;
  logic [KEEP_W-1:0] rec_tkeep;
  logic rec_tlast;
  logic [NODE_W-1:0] rec_tdest;

  logic mon_tvalid;
  logic [BEAT_W-1:0] mon_tdata;
  logic [KEEP_W-1:0] mon_tkeep;
  logic mon_tlast;

  logic req_tvalid;
  logic req_tready;
  logic [BEAT_W-1:0] req_tdata;
  logic req_tlast;
  logic [SERVER_W-1:0] req_tdest;

  logic busy;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // The netlist has no parameters: it was built for the reduced RoIB-R
  logic [4:0] chip_count = 5'd1;
  logic [3:0] chip_index = 4'd0;

  lrb_top u_dut (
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
      .mon_tready_i    (1'b1),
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

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    lrb_link_bfm #(
        .LINK(k)
    ) u_bfm (
        .clk_i  (clk),
        .rst_ni (rst_n === 1'b1),
        .data_o (link_data[k]),
        .ctrl_o (link_ctrl[k]),
        .valid_o(link_valid[k]),
        .xoff_i (link_xoff[k])
    );
  end

  lrb_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n === 1'b1),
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
  ) u_rec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n === 1'b1),
      .tvalid_i(rec_tvalid),
      .tready_o(rec_tready),
      .tdata_i (rec_tdata),
      .tkeep_i (rec_tkeep),
      .tlast_i (rec_tlast),
      .tdest_i (rec_tdest)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(SERVER_W)
  ) u_req_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n === 1'b1),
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
  ) u_dec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n === 1'b1),
      .tvalid_i(dec_out_tvalid),
      .tready_o(dec_out_tready),
      .tdata_i (dec_out_tdata),
      .tkeep_i ('1),
      .tlast_i (1'b1),
      .tdest_i (1'b0)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  int unsigned errors = 0;
  bit released = 1'b0;

  function automatic void check(bit ok, string text);
    if (!ok) begin
      errors++;
      $error("gate tb: %s", text);
    end
  endfunction

  function automatic void check_known(string when);
    check(!$isunknown(link_xoff), $sformatf("link_xoff_o %b %s", link_xoff, when));
    check(!$isunknown(dec_in_tready), $sformatf("dec_in_tready_o %b %s", dec_in_tready, when));
    check(!$isunknown(dec_out_tvalid), $sformatf("dec_out_tvalid_o %b %s", dec_out_tvalid, when));
    check(!$isunknown(rec_tvalid), $sformatf("rec_tvalid_o %b %s", rec_tvalid, when));
    check(!$isunknown(mon_tvalid), $sformatf("mon_tvalid_o %b %s", mon_tvalid, when));
    check(!$isunknown(req_tvalid), $sformatf("req_tvalid_o %b %s", req_tvalid, when));
    check(!$isunknown(busy), $sformatf("busy_o %b %s", busy, when));
    check(!$isunknown(pready), $sformatf("pready_o %b %s", pready, when));
    check(!$isunknown(pslverr), $sformatf("pslverr_o %b %s", pslverr, when));
    if (req_tvalid === 1'b1) begin
      check(!$isunknown({req_tdata, req_tlast, req_tdest}), $sformatf(
            "request beat with unknown bits %s", when));
    end
  endfunction

  // From the release of reset on, every control output is known in every
  // cycle, and the monitor stream stays idle.
  always @(negedge clk) begin
    if (released) begin
      check_known($sformatf("at cycle %0d", cycle));
      check(mon_tvalid === 1'b0, "monitor copy with the monitor disabled");
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "gate tb: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Request prediction from the register and table contents
  // ==========================================================================

  typedef struct {
    logic [L1ID_W-1:0]   l1id;
    logic [NODE_W-1:0]   node;
    logic [SERVER_W-1:0] server;
    logic [HANDLE_W-1:0] handle;
    logic                lrs;
    logic [63:0]         robs;
  } request_t;

  typedef request_t request_q_t[$];

  // Table contents as written. Every entry not written holds the clear pass's
  // zero: no ROB for a map entry, server 0 for a ROB.
  int unsigned map_first[int unsigned];
  int unsigned map_count[int unsigned];
  logic [SERVER_W-1:0] server_of[ROB_SLOTS] = '{default: '0};
  int unsigned rob_space = ROB_SLOTS;
  int unsigned roi_limit = ROI_LIMIT_RESET;

  function automatic int unsigned map_index(logic [WORD_W-1:0] word);
    int unsigned position;
    int unsigned kind;
    position = int'((64'(word) >> SEL_POS_LSB) % (64'd1 << SEL_POS_W));
    kind = int'((64'(word) >> SEL_TYPE_LSB) % (64'd1 << SEL_TYPE_W));
    return ((kind * (1 << SEL_POS_W) + position) % 4096) ^ SEL_BASE;
  endfunction

  function automatic int unsigned space_of(int unsigned value);
    return (value == 0 || value > ROB_SLOTS) ? ROB_SLOTS : value;
  endfunction

  // First ROB of the piece that holds a ROB
  function automatic int unsigned piece_of(int unsigned rob);
    int unsigned start;
    start = rob;
    while (start > 0 && server_of[start-1] == server_of[rob]) start--;
    return start + PIECE_ROBS * ((rob - start) / PIECE_ROBS);
  endfunction

  // RoI words of a record: the data words of its fragments in link order
  function automatic word_q_t roi_words(lrb_frag frags[LINKS]);
    word_q_t words;
    foreach (frags[k]) foreach (frags[k].data[i]) words.push_back(frags[k].data[i]);
    return words;
  endfunction

  function automatic request_q_t predict(word_q_t words, logic [L1ID_W-1:0] l1id,
                                         logic [NODE_W-1:0] node, logic [HANDLE_W-1:0] handle);
    request_q_t requests;
    bit requested[ROB_SLOTS];
    logic [63:0] piece_robs[int unsigned];
    int unsigned space;
    bit lrs;

    space = space_of(rob_space);
    lrs   = words.size() > roi_limit;
    foreach (words[w]) begin
      int unsigned index;
      int unsigned first;
      int unsigned count;
      if (w >= roi_limit) break;
      index = map_index(words[w]);
      first = map_first.exists(index) ? map_first[index] : 0;
      count = map_count.exists(index) ? map_count[index] : 0;
      if (count > PIECE_ROBS) count = PIECE_ROBS;
      if (count == 0 || first >= space) continue;
      for (int unsigned i = 0; i < count && i < space; i++) requested[(first+i)%space] = 1'b1;
    end

    for (int unsigned rob = 0; rob < space; rob++) begin
      int unsigned piece;
      if (!requested[rob]) continue;
      piece = piece_of(rob);
      if (!piece_robs.exists(piece)) piece_robs[piece] = '0;
      piece_robs[piece][rob-piece] = 1'b1;
    end

    // Associative arrays iterate in ascending key order, the order of P
    foreach (piece_robs[piece]) begin
      request_t request;
      request.l1id   = l1id;
      request.node   = node;
      request.server = server_of[piece];
      request.handle = handle;
      request.lrs    = lrs;
      request.robs   = piece_robs[piece];
      requests.push_back(request);
    end
    return requests;
  endfunction

  // ==========================================================================
  // Register and table access
  // ==========================================================================

  task automatic write_map(int unsigned index, int unsigned first, int unsigned count);
    u_apb.write_ok(REG_TABLE_ADDR, 32'(index));
    u_apb.write_ok(REG_TABLE_DATA, (32'(count) << MAP_COUNT_LSB) | 32'(first));
    map_first[index] = first;
    map_count[index] = count;
  endtask

  // Consecutive ROBs of one server, through the index increment
  task automatic write_servers(int unsigned first, int unsigned last, int unsigned server);
    u_apb.write_ok(REG_TABLE_ADDR, (32'd1 << TABLE_SERVER_BIT) | 32'(first));
    for (int unsigned rob = first; rob <= last; rob++) begin
      u_apb.write_ok(REG_TABLE_DATA, 32'(server));
      server_of[rob] = SERVER_W'(server);
    end
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    u_apb.read_ok(addr, value);
    check(value === expected, $sformatf("%s %h, %h expected", name, value, expected));
  endtask

  // ==========================================================================
  // Record, decision and requests of one event
  // ==========================================================================

  function automatic int unsigned beats_of(int unsigned words);
    return (words + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
  endfunction

  task automatic check_record(input axis_packet_t packet, input lrb_frag frags[LINKS],
                              input logic [L1ID_W-1:0] l1id, output logic [HANDLE_W-1:0] handle);
    int unsigned length;
    int unsigned beat;
    logic [BEAT_W-1:0] head;

    length = 3;
    foreach (frags[k]) length += beats_of(frags[k].stored_words());
    check(packet.size() == length, $sformatf(
          "record %0d of %0d beats, %0d expected", l1id, packet.size(), length));
    if (packet.size() != length) return;

    head   = packet[0].tdata;
    handle = head[65:52];
    check(head[31:0] === l1id, $sformatf("record L1ID %h, %h expected", head[31:0], l1id));
    check(head[43:32] === EVENT_BCID, $sformatf("record BCID %h", head[43:32]));
    check(head[51:44] === EVENT_TTYPE, $sformatf("record trigger type %h", head[51:44]));
    check(!$isunknown(handle) && handle < 1024, $sformatf("record handle %h", handle));
    check(head[68:66] === 3'd0, $sformatf("record generation %0d", head[68:66]));
    check(head[70:69] === 2'd0, $sformatf("record epoch %0d", head[70:69]));
    check(head[71] === 1'b0, "record TOUT set");
    check(head[79:72] === 8'd0, $sformatf("record node %0d", head[79:72]));
    check(head[95:80] === 16'h000F, $sformatf("present bitmap %h", head[95:80]));
    check(head[111:96] === 16'h0000, $sformatf("missing bitmap %h", head[111:96]));
    check(head[115:112] === 4'(RECORD_KIND), $sformatf("record kind %0d", head[115:112]));
    check(head[124:116] === 9'(length), $sformatf("record length %0d", head[124:116]));
    check(head[127:125] === 3'd0, "header beat 0 top bits set");

    for (int unsigned k = 0; k < 16; k++) begin
      logic [7:0] count;
      count = (k < LINKS) ? 8'(frags[k].stored_words()) : 8'd0;
      check(packet[1].tdata[8*k+:8] === count, $sformatf(
            "link %0d word count %0d, %0d expected", k, packet[1].tdata[8*k+:8], count));
      check(packet[2].tdata[8*k+:8] === 8'd0, $sformatf(
            "link %0d error summary %h", k, packet[2].tdata[8*k+:8]));
    end

    beat = 3;
    foreach (frags[k]) begin
      word_q_t words;
      words = frags[k].stored();
      for (int unsigned first = 0; first < words.size(); first += WORDS_PER_BEAT) begin
        for (int unsigned i = 0; i < WORDS_PER_BEAT; i++) begin
          logic [WORD_W-1:0] expected;
          logic [3:0] keep;
          expected = (first + i < words.size()) ? words[first+i] : '0;
          keep = (first + i < words.size()) ? 4'hF : 4'h0;
          check(packet[beat].tdata[WORD_W*i+:WORD_W] === expected, $sformatf(
                "link %0d word %0d is %h, %h expected",
                k,
                first + i,
                packet[beat].tdata[WORD_W*i+:WORD_W],
                expected
                ));
          check(packet[beat].tkeep[4*i+:4] === keep, $sformatf(
                "link %0d beat %0d TKEEP %h", k, first / 4, packet[beat].tkeep));
        end
        beat++;
      end
    end

    foreach (packet[i]) begin
      check(packet[i].tdest === 8'd0, $sformatf("beat %0d TDEST %0d", i, packet[i].tdest));
      check(packet[i].tlast === (i == packet.size() - 1), $sformatf(
            "beat %0d TLAST %b", i, packet[i].tlast));
    end
  endtask

  // The node accepts the event
  task automatic decide(logic [L1ID_W-1:0] l1id, logic [HANDLE_W-1:0] handle);
    axis_packet_t decision;
    logic [DEC_DATA_W-1:0] answer;
    answer = '0;
    answer[31:0] = l1id;
    answer[45:32] = handle;
    answer[53:46] = 8'd0;
    answer[56:54] = 3'd0;
    answer[60:57] = 4'b0011;
    answer[62:61] = 2'd0;
    @(posedge clk);
    dec_in_tvalid <= 1'b1;
    dec_in_tdata  <= answer;
    do @(posedge clk); while (dec_in_tready !== 1'b1);
    dec_in_tvalid <= 1'b0;
    dec_in_tdata  <= '0;

    u_dec_sink.get_packet(decision);
    check(decision.size() == 1, $sformatf("decision of %0d beats", decision.size()));
    check(decision[0].tdata[DEC_DATA_W-1:0] === answer, $sformatf(
          "decision %h, %h expected", decision[0].tdata[DEC_DATA_W-1:0], answer));
  endtask

  function automatic string request_text(request_t request);
    return $sformatf(
        "L1ID %0d node %0d server %0d handle %0d LRS %b ROBs %h",
        request.l1id,
        request.node,
        request.server,
        request.handle,
        request.lrs,
        request.robs
    );
  endfunction

  task automatic check_requests(request_q_t expected, axis_beat_t record_end);
    foreach (expected[i]) begin
      axis_packet_t packet;
      request_t seen;
      u_req_sink.get_packet(packet);
      check(packet.size() == 1, $sformatf("request of %0d beats", packet.size()));
      seen.l1id   = packet[0].tdata[31:0];
      seen.node   = packet[0].tdata[39:32];
      seen.server = packet[0].tdata[47:40];
      seen.handle = packet[0].tdata[61:48];
      seen.lrs    = packet[0].tdata[62];
      seen.robs   = packet[0].tdata[127:64];
      check(seen == expected[i], $sformatf(
            "request %0d: %s, %s expected", i, request_text(seen), request_text(expected[i])));
      check(packet[0].tdata[63] === 1'b0, $sformatf("request %0d bit 63 set", i));
      check(packet[0].tdest === NODE_W'(expected[i].server), $sformatf(
            "request %0d TDEST %0d, server %0d expected", i, packet[0].tdest, expected[i].server));
      check(packet[0].cycle > record_end.cycle, $sformatf(
            "request %0d accepted at %0d, record ended at %0d", i, packet[0].cycle, record_end.cycle
            ));
      $display("gate tb: request %0d %s at cycle %0d", i, request_text(seen), cycle);
    end
  endtask

  // One event on every link. RoI words take their map index from bits 27:16
  // and random other bits.
  task automatic run_event(logic [L1ID_W-1:0] l1id, int unsigned indices[LINKS][$],
                           bit expect_requests, output int unsigned request_count);
    int unsigned seen_count;
    lrb_frag frags[LINKS];
    axis_packet_t record;
    logic [HANDLE_W-1:0] handle;
    request_q_t expected;
    int unsigned requests_before;

    foreach (frags[k]) begin
      frags[k] = new(k, l1id);
      frags[k].bcid = EVENT_BCID;
      frags[k].ttype = EVENT_TTYPE;
      frags[k].fill(0, 1 + k % 3);
      frags[k].data_first = (k != 2);
      for (int unsigned i = 0; i < indices[k].size(); i++) begin
        logic [WORD_W-1:0] word;
        word = $urandom;
        word[27:16] = 12'(indices[k][i]);
        frags[k].data.push_back(word);
      end
    end

    requests_before = u_req_sink.packets;
    fork
      g_link[0].u_bfm.send(frags[0].build());
      g_link[1].u_bfm.send(frags[1].build());
      g_link[2].u_bfm.send(frags[2].build());
      g_link[3].u_bfm.send(frags[3].build());
    join

    u_rec_sink.get_packet(record);
    $display("gate tb: record %0d of %0d beats at cycle %0d", l1id, record.size(), cycle);
    check_record(record, frags, l1id, handle);

    if (expect_requests) begin
      expected = predict(roi_words(frags), l1id, 8'd0, handle);
      check(expected.size() > 0, "event without a predicted request");
    end
    check_requests(expected, record[record.size()-1]);
    decide(l1id, handle);

    repeat (DRAIN_CYCLES) @(posedge clk);
    seen_count = u_req_sink.packets - requests_before;
    request_count = expected.size();
    check(seen_count == request_count, $sformatf(
          "event %0d sent %0d requests, %0d expected", l1id, seen_count, request_count));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic [31:0] value;
    longint unsigned released_at;
    longint unsigned table_done;
    int unsigned clear_wait;
    int unsigned indices[LINKS][$];
    int unsigned requests_a;
    int unsigned requests_b;
    int unsigned requests_c;

    u_req_sink.ready_pct = 60;
    u_apb.ready_limit = CLEAR_WAIT_MAX + 100;

    // Every register and input starts unknown; reset alone must settle them
    repeat (4) @(posedge clk);
    $display("gate tb: before reset XOFF %b, record valid %b, request valid %b, BUSY %b, PREADY %b",
             link_xoff, rec_tvalid, req_tvalid, busy, pready);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    released_at = cycle;
    repeat (RELEASE_CYCLES) @(posedge clk);
    released = 1'b1;

    // Reset values predicted from the register map
    check(link_xoff === '0, $sformatf("link_xoff_o %b after reset", link_xoff));
    check(rec_tvalid === 1'b0 && dec_out_tvalid === 1'b0 && req_tvalid === 1'b0,
          "stream valid after reset");
    check(busy === 1'b1, "BUSY low after reset with every node disabled");
    read_expect(REG_STATUS, 32'h4, "STATUS after reset");
    read_expect(REG_REQ_STATUS, REQ_STATUS_CLEARING, "REQ_STATUS in the clear pass");

    // One node and the request builder, while the tables are cleared
    u_apb.write_ok(REG_NODE_CFG, (32'd1 << 16) | (32'(RST_WEIGHT) << 8) | 32'(RST_CREDIT));
    u_apb.write_ok(REG_REQ_CTRL, 32'd1);
    u_apb.write_ok(REG_ROB_SPACE, 32'(ROB_SPACE));
    rob_space = ROB_SPACE;
    repeat (32) @(posedge clk);
    check(busy === 1'b0, "BUSY high with a node enabled and the block idle");

    // Event A meets the clear pass. Its map entries are never written, so it
    // requests no ROB whenever its RoI words are looked up.
    indices[0] = '{12'hFFF, 12'h800};
    indices[1] = '{12'h801};
    indices[2] = {};
    indices[3] = '{12'hFFE, 12'h802, 12'h803};
    run_event(1, indices, 1'b0, requests_a);

    // A table access set up in the pass waits for its end. Event A can end
    // after the pass if the record stream was held.
    u_apb.read_ok(REG_REQ_STATUS, value);
    check(value === 32'h0 || value === REQ_STATUS_CLEARING, $sformatf(
          "REQ_STATUS %h after event A", value));
    $display("gate tb: event A done %0d cycles after reset, REQ_STATUS %h", cycle - released_at,
             value);
    write_map(12'h012, 30, 20);
    clear_wait = u_apb.access_cycles - 1;
    table_done = cycle;
    $display("gate tb: first table write done after %0d wait states, %0d cycles after reset",
             clear_wait, table_done - released_at);
    check(clear_wait <= CLEAR_WAIT_MAX, $sformatf(
          "table write waited %0d wait states in the clear pass", clear_wait));
    read_expect(REG_REQ_STATUS, 32'h0, "REQ_STATUS after the first table write");

    // RoI map: overlap, wrap past ROB_SPACE, a first ROB beyond it, a zero
    // count and a count above 64
    write_map(12'h678, 45, 3);
    write_map(12'h345, 120, 12);
    write_map(12'hABC, 200, 5);
    write_map(12'h0C0, 10, 0);
    write_map(12'h777, 90, 80);
    write_map(12'h999, 60, 2);

    // Server table: spans of 40 ROBs (server 0 from the clear pass), 64, 8
    // and 16 below ROB_SPACE
    write_servers(40, 103, 5);
    write_servers(104, 111, 9);
    write_servers(112, 127, 3);

    // Read back one entry of each table
    u_apb.write_ok(REG_TABLE_ADDR, 32'h0000_0345);
    read_expect(REG_TABLE_DATA, (32'd12 << MAP_COUNT_LSB) | 32'd120, "RoI map entry 0x345");
    u_apb.write_ok(REG_TABLE_ADDR, (32'd1 << TABLE_SERVER_BIT) | 32'd104);
    read_expect(REG_TABLE_DATA, 32'd9, "server of ROB 104");

    // Event B maps every RoI word
    indices[0] = '{12'h012, 12'h678, 12'hABC};
    indices[1] = '{12'h345, 12'h012, 12'h0C0};
    indices[2] = '{12'h777, 12'h999};
    indices[3] = {};
    run_event(2, indices, 1'b1, requests_b);

    // Event C stops at the RoI limit, so every request carries LRS
    u_apb.write_ok(REG_ROI_LIMIT, 32'(ROI_LIMIT_CUT));
    roi_limit  = ROI_LIMIT_CUT;
    indices[0] = '{12'h345};
    indices[1] = '{12'h999};
    indices[2] = '{12'h012};
    indices[3] = '{12'h777};
    run_event(3, indices, 1'b1, requests_c);

    check(u_req_sink.packets == requests_b + requests_c, $sformatf(
          "%0d requests, %0d expected", u_req_sink.packets, requests_b + requests_c));
    check(u_rec_sink.packets == 3, $sformatf("%0d records", u_rec_sink.packets));
    check(u_dec_sink.packets == 3, $sformatf("%0d decisions", u_dec_sink.packets));
    check(busy === 1'b0, "BUSY high after the events");
    read_expect(REG_REQ_STATUS, 32'h0, "REQ_STATUS at the end");

    $display("gate tb: events A, B and C sent %0d, %0d and %0d requests as predicted", requests_a,
             requests_b, requests_c);
    $display("gate tb: checked link_xoff_o, dec_in_tready_o, dec_out_tvalid_o, rec_tvalid_o,",
             " mon_tvalid_o, req_tvalid_o, busy_o, pready_o and pslverr_o known in every cycle",
             " after reset");
    if (errors != 0) $fatal(1, "gate tb: FAIL, %0d errors", errors);
    $display("gate tb: PASS at cycle %0d", cycle);
    $finish;
  end

endmodule
