// ============================================================================
// lrb_gate_tb.sv
// One event through the synthesized netlist from unknown state
// ============================================================================

module lrb_gate_tb;
  import lrb_pkg::*;
  import lrb_frag_pkg::*;

  localparam int unsigned LINKS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned RELEASE_CYCLES = 16;

  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_NODE_CFG = 16'h0400;

  localparam logic [L1ID_W-1:0] EVENT_L1ID = 32'h0000_0001;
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

  // The netlist has no parameters: it was built for the reduced RoIB-D
  // Chip straps of a single chip unless a test sets them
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
      .req_tready_i    (1'b1),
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
  endfunction

  // From the release of reset on, every control output is known in every
  // cycle, and the streams that this test does not use stay idle.
  always @(negedge clk) begin
    if (released) begin
      check_known($sformatf("at cycle %0d", cycle));
      check(mon_tvalid === 1'b0, "monitor copy with the monitor disabled");
      check(req_tvalid === 1'b0, "request beat from RoIB-D");
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "gate tb: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Expected record
  // ==========================================================================

  lrb_frag frags[LINKS];

  function automatic int unsigned beats_of(int unsigned words);
    return (words + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
  endfunction

  task automatic check_record(input axis_packet_t packet, output logic [HANDLE_W-1:0] handle);
    int unsigned length;
    int unsigned beat;
    logic [BEAT_W-1:0] head;

    length = 3;
    foreach (frags[k]) length += beats_of(frags[k].stored_words());
    check(packet.size() == length, $sformatf(
          "record of %0d beats, %0d expected", packet.size(), length));
    if (packet.size() != length) return;

    head   = packet[0].tdata;
    handle = head[65:52];
    check(head[31:0] === EVENT_L1ID, $sformatf("record L1ID %h", head[31:0]));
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

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    axis_packet_t record;
    axis_packet_t decision;
    logic [HANDLE_W-1:0] handle;
    logic [DEC_DATA_W-1:0] answer;
    logic [31:0] value;

    // Every register and input starts unknown; reset alone must settle them
    repeat (4) @(posedge clk);
    $display(
        "gate tb: before reset XOFF %b, record valid %b, decision valid %b, BUSY %b, PREADY %b",
        link_xoff, rec_tvalid, dec_out_tvalid, busy, pready);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge clk);
    released = 1'b1;

    // Reset values predicted from the register map
    check(link_xoff === '0, $sformatf("link_xoff_o %b after reset", link_xoff));
    check(rec_tvalid === 1'b0 && dec_out_tvalid === 1'b0, "stream valid after reset");
    check(busy === 1'b1, "BUSY low after reset with every node disabled");
    u_apb.read_ok(REG_STATUS, value);
    check(value === 32'h4, $sformatf("STATUS %h after reset, 4 expected", value));

    // One node, then one event on every link
    u_apb.write_ok(REG_NODE_CFG, (32'd1 << 16) | (32'(RST_WEIGHT) << 8) | 32'(RST_CREDIT));
    repeat (32) @(posedge clk);
    check(busy === 1'b0, "BUSY high with a node enabled and the block idle");

    foreach (frags[k]) begin
      frags[k] = new(k, EVENT_L1ID);
      frags[k].bcid = EVENT_BCID;
      frags[k].ttype = EVENT_TTYPE;
      frags[k].fill(4 + 3 * k, 2);
    end
    fork
      g_link[0].u_bfm.send(frags[0].build());
      g_link[1].u_bfm.send(frags[1].build());
      g_link[2].u_bfm.send(frags[2].build());
      g_link[3].u_bfm.send(frags[3].build());
    join

    u_rec_sink.get_packet(record);
    $display("gate tb: record of %0d beats at cycle %0d", record.size(), cycle);
    check_record(record, handle);

    // The node accepts the event
    answer = '0;
    answer[31:0] = EVENT_L1ID;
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

    repeat (64) @(posedge clk);
    check(u_rec_sink.packets == 1, $sformatf("%0d records", u_rec_sink.packets));
    check(u_dec_sink.packets == 1, $sformatf("%0d decisions", u_dec_sink.packets));
    check(busy === 1'b0, "BUSY high after the event");

    $display("gate tb: checked link_xoff_o, dec_in_tready_o, dec_out_tvalid_o, rec_tvalid_o,",
             " mon_tvalid_o, req_tvalid_o, busy_o, pready_o and pslverr_o known in every cycle",
             " after reset");
    if (errors != 0) $fatal(1, "gate tb: FAIL, %0d errors", errors);
    $display("gate tb: PASS at cycle %0d", cycle);
    $finish;
  end

endmodule
