// ============================================================================
// lrb_bfm_selftest_tb.sv
// Self-test of the link, APB, stream and node models
// ============================================================================

module lrb_bfm_selftest_tb;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;

  localparam longint unsigned WATCHDOG = 200_000;
  localparam int unsigned NODES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned failures = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WATCHDOG);
    $fatal(1, "LRB-TEST FAIL bfm_selftest watchdog at cycle %0d", cycle);
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("bfm_selftest: %s", what);
    end
  endfunction

  // ==========================================================================
  // Link model and word capture
  // ==========================================================================

  logic [WORD_W-1:0] link_data;
  logic link_ctrl;
  logic link_valid;
  logic link_xoff = 1'b0;
  link_word_t seen_q[$];
  longint unsigned seen_cycle_q[$];

  lrb_link_bfm #(
      .LINK(3)
  ) link_bfm (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .data_o (link_data),
      .ctrl_o (link_ctrl),
      .valid_o(link_valid),
      .xoff_i (link_xoff)
  );

  always @(posedge clk) begin
    if (rst_n && link_valid) begin
      seen_q.push_back({link_ctrl, link_data});
      seen_cycle_q.push_back(cycle);
    end
  end

  task automatic wait_link_idle();
    repeat (4) @(posedge clk);
  endtask

  function automatic bit same_words(link_word_t a[$], link_word_t b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_link();
    lrb_frag frag;
    link_word_t words[$];
    link_word_t damaged[$];
    word_q_t body;
    longint unsigned xoff_edge;
    int unsigned after_xoff;
    int unsigned first_index;

    // Clean fragment, bit for bit
    frag = new(3, 32'h0100_0007);
    frag.bcid = 12'h5A5;
    frag.ttype = 8'h3C;
    frag.evtype = 32'h0000_0011;
    frag.fill(12, 3);
    words = frag.build();
    body  = frag.stored();
    check(words.size() == 13 + 12 + 3, "word count of a clean fragment");
    check(body.size() == frag.stored_words(), "stored word count");
    check(words[0] == {1'b1, RST_START_WORD}, "start control word");
    check(words[words.size()-1] == {1'b1, RST_END_WORD}, "end control word");
    check(
        words[1] == {1'b0, RST_HDR_MARKER} && words[2] == {1'b0, RST_HDR_SIZE} &&
          words[3] == {1'b0, RST_FMT_VERSION} && words[4] == 33'd3,
        "header words 0 to 3");
    check(
        words[5] == {1'b0, 32'h0100_0007} && words[6] == {1'b0, 32'h5A5} &&
          words[7] == {1'b0, 32'h3C} && words[8] == {1'b0, 32'h11},
        "header words 4 to 7");
    check(words[9] == {1'b0, frag.data[0]} && words[9+12] == {1'b0, frag.status[0]},
          "data before status");
    check(
        words[words.size()-4] == 33'd3 && words[words.size()-3] == 33'd12 &&
          words[words.size()-2] == 33'd1,
        "trailer counts and flag");
    check(frag.status[0][4:0] == 5'd0 && frag.status[1][1] == 1'b0,
          "clean status words carry no error bit");
    frag.data_first = 1'b0;
    body = frag.stored();
    check(body[8] == frag.status[0] && body[11] == frag.data[0] && body[body.size()-1] == 0,
          "status before data");
    frag.data_first = 1'b1;

    seen_q.delete();
    seen_cycle_q.delete();
    link_bfm.send(words);
    link_bfm.send(words);
    wait_link_idle();
    check(seen_q.size() == 2 * words.size(), "two fragments sent whole");
    check(seen_cycle_q[seen_q.size()-1] - seen_cycle_q[0] == 2 * words.size() - 1,
          "back-to-back fragments at one word per cycle");
    for (int i = 0; i < words.size(); i++) begin
      if (seen_q[i] !== words[i] || seen_q[i+words.size()] !== words[i]) begin
        check(1'b0, $sformatf("word %0d differs", i));
        break;
      end
    end
    checks++;

    // Second send one edge after the first ends. The two ways of waiting
    // wake the second sender on either side of the link model's release of
    // the end word, since the order of processes at one edge is free.
    for (int order = 0; order < 2; order++) begin
      bit first_done;
      first_done = 1'b0;
      seen_q.delete();
      seen_cycle_q.delete();
      fork
        begin
          link_bfm.send(words);
          first_done = 1'b1;
        end
        begin
          if (order == 0) begin
            repeat (words.size() + 1) @(posedge clk);
          end else begin
            wait (first_done);
            @(posedge clk);
          end
          link_bfm.send(words);
        end
      join
      wait_link_idle();
      check(same_words(seen_q, {words, words}), $sformatf(
            "late second fragment, no word twice, order %0d", order));
      check(seen_cycle_q[words.size()] - seen_cycle_q[words.size()-1] == 2, $sformatf(
            "one idle cycle before a late send, order %0d", order));
    end

    // XOFF reaction, at several delays
    for (int delay = 0; delay <= 6; delay += 2) begin
      link_bfm.xoff_delay = delay;
      frag.fill(48, 2);
      words = frag.build();
      seen_q.delete();
      seen_cycle_q.delete();
      fork
        link_bfm.send(words);
        begin
          repeat (20) @(posedge clk);
          link_xoff <= 1'b1;
          @(posedge clk);
          xoff_edge = cycle;
          repeat (30) @(posedge clk);
          link_xoff <= 1'b0;
        end
      join
      wait_link_idle();
      after_xoff = 0;
      foreach (seen_cycle_q[i]) if (seen_cycle_q[i] > xoff_edge) after_xoff++;
      first_index = 0;
      foreach (seen_cycle_q[i]) if (seen_cycle_q[i] <= xoff_edge + 25) first_index = i;
      check(after_xoff > 0, "words resume after XOFF falls");
      check(same_words(seen_q, words), $sformatf("words intact across XOFF, delay %0d", delay));
      check(
          seen_cycle_q[first_index] <= xoff_edge + longint'(delay), $sformatf(
          "last word %0d cycles after XOFF, delay %0d", seen_cycle_q[first_index] - xoff_edge, delay
          ));
      check(seen_cycle_q[first_index] >= xoff_edge + longint'(delay) - 1, $sformatf(
            "link stopped early, delay %0d", delay));
    end
    check(link_bfm.late_words == 0, "no late word counted");
    check(link_bfm.xoff_cycles >= 4 * 30, "XOFF cycles counted");
    link_bfm.xoff_delay = 4;

    // Damage kinds
    frag.fill(10, 2);
    words = frag.build();
    for (int field = 0; field <= 5; field++) begin
      int unsigned position;
      seen_q.delete();
      link_bfm.send_bad_header(words, field);
      wait_link_idle();
      position = (field == 5) ? 6 : field + 1;
      check(seen_q.size() == words.size(), "bad header keeps the length");
      for (int i = 0; i < words.size(); i++) begin
        if (i == position) begin
          check(seen_q[i] !== words[i], $sformatf("field %0d corrupted", field));
          if (field == 5) check(seen_q[i][31:12] == words[i][31:12], "BCID flip within 11:0");
        end else if (seen_q[i] !== words[i]) begin
          check(1'b0, $sformatf("field %0d damage touched word %0d", field, i));
        end
      end
    end

    seen_q.delete();
    link_bfm.send_truncated(words, 6);
    wait_link_idle();
    damaged = words[0:6];
    damaged.push_back(words[words.size()-1]);
    check(same_words(seen_q, damaged), "truncated fragment");

    seen_q.delete();
    link_bfm.send_oversize(words, 5);
    wait_link_idle();
    check(seen_q.size() == FRAG_MAX_WORDS + 5, "oversize length");
    check(seen_q[seen_q.size()-3] == {1'b0, 32'(FRAG_MAX_WORDS + 5 - 13 - 2)},
          "oversize data count matches the words sent");
    check(same_words(seen_q[0:8], words[0:8]), "oversize keeps the header");
    check(seen_q[seen_q.size()-1] == words[words.size()-1], "oversize ends with the end word");

    seen_q.delete();
    link_bfm.send_no_end(words);
    wait_link_idle();
    check(same_words(seen_q, words[0:words.size()-2]), "end word missing");

    seen_q.delete();
    link_bfm.send_garbage(200);
    wait_link_idle();
    check(seen_q.size() == 200, "garbage word count");
    foreach (seen_q[i]) if (seen_q[i] == {1'b1, RST_START_WORD}) check(1'b0, "garbage start word");

    seen_q.delete();
    link_bfm.send_duplicate(words);
    wait_link_idle();
    check(same_words(seen_q, {words, words}), "duplicated fragment");

    seen_q.delete();
    link_bfm.go_silent(100);
    link_bfm.send(words);
    link_bfm.send_at(link_bfm.cycles + 120, words);
    wait_link_idle();
    check(same_words(seen_q, words), "send discarded while silent, then sent");
    check(link_bfm.frags_silenced == 1, "silenced fragment counted");
  endtask

  // ==========================================================================
  // APB model against a small register file
  // ==========================================================================

  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr;
  logic [31:0] regs[4];
  int unsigned wait_states = 0;
  int unsigned waited = 0;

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

  // Four registers at 0x10 to 0x1C. Register 3 is read-only.
  always_comb begin
    logic mapped;
    mapped  = paddr[15:4] == 12'h001 && paddr[1:0] == 2'b00;
    pready  = psel && penable && waited >= wait_states;
    pslverr = pready && !mapped;
    prdata  = (pready && mapped && !pwrite) ? regs[paddr[3:2]] : '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) regs[i] <= 32'h1000_0000 * (i + 1);
      waited <= 0;
    end else begin
      waited <= (psel && penable && !pready) ? waited + 1 : 0;
      if (pready && !pslverr && pwrite && paddr[3:2] != 2'd3) begin
        for (int b = 0; b < 4; b++) begin
          if (pstrb[b]) regs[paddr[3:2]][8*b+:8] <= pwdata[8*b+:8];
        end
      end
    end
  end

  task automatic test_apb();
    logic [31:0] data;
    logic [31:0] model[4];
    bit err;
    for (int i = 0; i < 4; i++) model[i] = 32'h1000_0000 * (i + 1);
    for (int trial = 0; trial < 200; trial++) begin
      logic [15:0] addr;
      logic [31:0] value;
      logic [3:0] strb;
      int unsigned index;
      wait_states <= $urandom_range(3);
      index = $urandom_range(3);
      addr  = 16'h0010 + 16'(4 * index);
      if ($urandom_range(9) == 0) addr = 16'h0020 + 16'(4 * index);
      value = $urandom;
      strb  = 4'($urandom_range(15));
      if ($urandom_range(1) == 1) begin
        apb.write(addr, value, strb, err);
        check(err == (addr[5]), $sformatf("write error flag at 0x%04h", addr));
        if (!addr[5] && index != 3) begin
          for (int b = 0; b < 4; b++) if (strb[b]) model[index][8*b+:8] = value[8*b+:8];
        end
      end else begin
        apb.read(addr, data, err);
        check(err == (addr[5]), $sformatf("read error flag at 0x%04h", addr));
        if (!addr[5])
          check(data == model[index], $sformatf(
                "read 0x%08h at 0x%04h, model 0x%08h", data, addr, model[index]));
      end
    end
    apb.write(16'h0014, 32'hCAFE_F00D, 4'hF, err);
    apb.read(16'h0014, data, err);
    check(data == 32'hCAFE_F00D && !err, "default strobe writes the whole word");
    check(apb.accesses == 202, "access count");
    wait_states <= 0;
  endtask

  // ==========================================================================
  // Stream sink against a small master
  // ==========================================================================

  logic s_valid = 1'b0;
  logic s_ready;
  logic [BEAT_W-1:0] s_data = '0;
  logic [KEEP_W-1:0] s_keep = '0;
  logic s_last = 1'b0;
  logic [NODE_W-1:0] s_dest = '0;

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(s_valid),
      .tready_o(s_ready),
      .tdata_i (s_data),
      .tkeep_i (s_keep),
      .tlast_i (s_last),
      .tdest_i (s_dest)
  );

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [NODE_W-1:0] dest;
  } sent_beat_t;
  sent_beat_t sent_beats[$];

  task automatic master_packet(input int unsigned beats, input logic [NODE_W-1:0] dest,
                               input int unsigned gap_pct);
    for (int unsigned i = 0; i < beats; i++) begin
      sent_beat_t beat;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        @(posedge clk);
        s_valid <= 1'b0;
        s_data  <= 'x;
      end
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      beat.keep = (i == beats - 1) ? KEEP_W'(16'h0FFF) : '1;
      beat.last = (i == beats - 1);
      beat.dest = dest;
      @(posedge clk);
      s_valid <= 1'b1;
      s_data  <= beat.data;
      s_keep  <= beat.keep;
      s_last  <= beat.last;
      s_dest  <= beat.dest;
      sent_beats.push_back(beat);
      do @(posedge clk); while (!s_ready);
      s_valid <= 1'b0;
      s_data  <= '0;
    end
  endtask

  task automatic test_sink();
    axis_packet_t packet;
    int unsigned  total = 0;
    sink.ready_pct = 40;
    for (int p = 0; p < 40; p++) begin
      int unsigned beats;
      beats = $urandom_range(1, 9);
      total += beats;
      master_packet(beats, NODE_W'($urandom), 30);
    end
    repeat (4) @(posedge clk);
    check(sink.packets == 40, $sformatf("sink counted %0d packets", sink.packets));
    check(sink.beat_q.size() == total, "sink captured every beat");
    check(sink.stall_cycles > 0, "backpressure stalled the master");
    for (int p = 0; p < 40; p++) begin
      sink.get_packet(packet);
      foreach (packet[i]) begin
        sent_beat_t beat;
        beat = sent_beats.pop_front();
        check(
            packet[i].tdata == beat.data && packet[i].tkeep == beat.keep &&
              packet[i].tlast == beat.last && packet[i].tdest == beat.dest,
            $sformatf("packet %0d beat %0d", p, i));
        if (i > 0) check(packet[i].cycle > packet[i-1].cycle, "beat cycles increase");
      end
    end
    check(sent_beats.size() == 0 && sink.beat_q.size() == 0, "every beat matched");
    sink.ready_pct = 100;
  endtask

  // ==========================================================================
  // Node farm against hand-made records
  // ==========================================================================

  logic r_fire = 1'b0;
  logic [BEAT_W-1:0] r_data = '0;
  logic [NODE_W-1:0] r_dest = '0;
  logic r_last = 1'b0;
  logic d_valid;
  logic d_ready = 1'b1;
  logic [DEC_DATA_W-1:0] d_data;
  dec_word_t got_q[$];

  lrb_node_farm #(
      .NODES(NODES)
  ) farm (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rec_fire_i  (r_fire),
      .rec_tdata_i (r_data),
      .rec_tdest_i (r_dest),
      .rec_tlast_i (r_last),
      .dec_tvalid_o(d_valid),
      .dec_tready_i(d_ready),
      .dec_tdata_o (d_data)
  );

  always @(posedge clk) begin
    d_ready <= 1'($urandom_range(1));
    if (rst_n && d_valid && d_ready) got_q.push_back(dec_word_t'(d_data));
  end

  task automatic put_record(input rec_hdr0_t hdr, input int unsigned beats);
    for (int unsigned i = 0; i < beats; i++) begin
      @(posedge clk);
      r_fire <= 1'b1;
      r_data <= (i == 0) ? BEAT_W'(hdr) : {$urandom, $urandom, $urandom, $urandom};
      r_dest <= hdr.node;
      r_last <= (i == beats - 1);
    end
    @(posedge clk);
    r_fire <= 1'b0;
    r_last <= 1'b0;
  endtask

  function automatic rec_hdr0_t make_header(logic [L1ID_W-1:0] l1id, int unsigned node,
                                            int unsigned beats, beat_kind_e kind);
    rec_hdr0_t hdr;
    hdr = '0;
    hdr.l1id = l1id;
    hdr.bcid = BCID_W'($urandom);
    hdr.handle = HANDLE_W'(l1id * 3);
    hdr.gen = (kind == KIND_NOTICE) ? 3'd1 : 3'd0;
    hdr.epoch = 2'd2;
    hdr.node = NODE_W'(node);
    hdr.kind = kind;
    hdr.beats = (kind == KIND_NOTICE) ? REC_BEATS_W'(1) : REC_BEATS_W'(beats);
    return hdr;
  endfunction

  task automatic test_farm();
    rec_hdr0_t   hdr;
    int unsigned answers[logic [L1ID_W-1:0]];

    // Every node answers once, fixed latency
    farm.latency_dist = LAT_FIXED;
    farm.latency_mean = 50;
    got_q.delete();
    for (int unsigned i = 0; i < 24; i++) begin
      hdr = make_header(32'h0200_0000 + i, i % NODES, 3 + i % 5,
                        (i % 6 == 5) ? KIND_NOTICE : KIND_RECORD);
      put_record(hdr, (hdr.kind == KIND_NOTICE) ? 1 : 3 + i % 5);
    end
    repeat (200) @(posedge clk);
    check(farm.records == 20 && farm.notices == 4, "records and notices parsed");
    check(farm.header_errors == 0, "no header error on good records");
    check(got_q.size() == 24, $sformatf("%0d decisions for 24 packets", got_q.size()));
    foreach (got_q[i]) begin
      logic [L1ID_W-1:0] l1id;
      l1id = got_q[i].l1id;
      answers[l1id]++;
      check(
          got_q[i].node == NODE_W'(l1id[15:0] % NODES) && got_q[i].handle == HANDLE_W'(l1id * 3)
            && got_q[i].epoch == 2'd2 && got_q[i].forced == 1'b0,
          "decision fields");
      check(got_q[i].gen == ((l1id[15:0] % 6 == 5) ? 3'd1 : 3'd0), "generation echoed");
      check(got_q[i].decision == farm.decision_bits(l1id), "decision bits from the hash");
    end
    check(answers.size() == 24, "one answer per packet");

    // Exponential latency has about the mean asked
    farm.latency_dist = LAT_EXP;
    farm.latency_mean = 400;
    begin
      real sum;
      sum = 0.0;
      for (int i = 0; i < 4000; i++) sum += real'(farm.draw_latency());
      check(sum / 4000.0 > 360.0 && sum / 4000.0 < 440.0, $sformatf(
            "exponential mean %0.1f for 400", sum / 4000.0));
      farm.latency_dist = LAT_UNIFORM;
      sum = 0.0;
      for (int i = 0; i < 4000; i++) sum += real'(farm.draw_latency());
      check(sum / 4000.0 > 370.0 && sum / 4000.0 < 430.0, $sformatf(
            "uniform mean %0.1f for 400", sum / 4000.0));
    end

    // Misbehaving nodes
    farm.latency_dist = LAT_FIXED;
    farm.latency_mean = 10;
    farm.mode[1] = NODE_TWICE;
    farm.mode[2] = NODE_WRONG_NODE;
    farm.mode[3] = NODE_WRONG_GEN;
    farm.mode[4] = NODE_SILENT;
    farm.alive[5] = 1'b0;
    got_q.delete();
    for (int unsigned n = 0; n < 6; n++)
      put_record(make_header(32'h0300_0000 + n, n, 3, KIND_RECORD), 3);
    repeat (100) @(posedge clk);
    check(got_q.size() == 5, $sformatf("%0d decisions from the misbehaving set", got_q.size()));
    foreach (got_q[i]) begin
      case (got_q[i].l1id)
        32'h0300_0000: check(got_q[i].node == 0 && got_q[i].gen == 0, "good node");
        32'h0300_0001: check(got_q[i].node == 1, "twice node");
        32'h0300_0002: check(got_q[i].node == 3, "wrong node answers as the next node");
        32'h0300_0003: check(got_q[i].gen == 1 && got_q[i].node == 3, "wrong generation");
        default: check(1'b0, $sformatf("answer from a silent or dead node 0x%08h", got_q[i].l1id));
      endcase
    end
    for (int n = 0; n < NODES; n++) begin
      farm.mode[n]  = NODE_ANSWER;
      farm.alive[n] = 1'b1;
    end

    // Held answers leave only when released
    farm.hold = 1'b1;
    got_q.delete();
    for (int unsigned i = 0; i < 8; i++)
      put_record(make_header(32'h0400_0000 + i, i, 3, KIND_RECORD), 3);
    repeat (100) @(posedge clk);
    check(got_q.size() == 0 && farm.pending_count() == 8, "answers held");
    farm.hold = 1'b0;
    repeat (40) @(posedge clk);
    check(got_q.size() == 8, "held answers released");

    // Directed word and bad length field
    got_q.delete();
    farm.send_decision(64'h8123_4567_89AB_CDEF);
    repeat (10) @(posedge clk);
    check(got_q.size() == 1 && got_q[0] == 64'h8123_4567_89AB_CDEF, "directed decision word");
    check(farm.sent_q.size() == 24 + 5 + 8 + 1, "decision log");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    test_link();
    test_apb();
    test_sink();
    test_farm();
    repeat (10) @(posedge clk);
    if (failures == 0 && checks > 0) $display("LRB-TEST PASS bfm_selftest checks=%0d", checks);
    else $display("LRB-TEST FAIL bfm_selftest failures=%0d checks=%0d", failures, checks);
    $finish;
  end

endmodule
