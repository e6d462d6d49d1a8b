// ============================================================================
// link_rx_bench.sv
// Link receiver stimulus and checks at one configuration
// ============================================================================

module link_rx_bench
  import lrb_pkg::*;
  import link_rx_tb_pkg::*;
#(
    parameter cfg_t  CFG   = CFG_FULL,
    parameter string LABEL = "full"
);

  localparam int unsigned Entries = CFG.fifo_words / WORDS_PER_BEAT;
  localparam int unsigned Watchdog = 400000;
  // Cycles from a word on the link to its event pulse at the bench
  localparam int unsigned EventLatency = 2;
  // Cycles from a word to its error-log report, at most
  localparam int unsigned ReportLatency = 4;
  // Cycles from the end word to the tail entry, receiver budget. The first
  // status read-back of a data-first fragment starts a cycle after the end
  // word, which sets the worst case.
  localparam int unsigned LatencyBudget = 6;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;
  logic      [WORD_W-1:0] link_data = '0;
  logic                   link_ctrl = 1'b0;
  logic                   link_valid = 1'b0;
  rx_cfg_t                cfg;
  logic      [WORD_W-1:0] src_id;
  logic                   link_en = 1'b1;
  chip_t                  chip = CHIP_SINGLE;
  logic                   skid_xoff;
  logic                   entry_valid;
  logic                   entry_ready = 1'b1;
  rx_entry_t              entry;
  rx_evt_t                evt;
  rx_rpt_t                rpt;

  lrb_link_rx #(
      .CFG    (CFG),
      .entry_t(rx_entry_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .chip_i       (chip),
      .link_data_i  (link_data),
      .link_ctrl_i  (link_ctrl),
      .link_valid_i (link_valid),
      .cfg_i        (cfg),
      .src_id_i     (src_id),
      .link_en_i    (link_en),
      .skid_xoff_o  (skid_xoff),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_ready),
      .entry_o      (entry),
      .evt_o        (evt),
      .rpt_o        (rpt)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  string      test_name;
  bit         active = 1'b0;
  int         cycle = 0;

  // Driver controls
  int         gap_percent = 0;
  int         ready_percent = 100;
  bit         obey_xoff = 1'b0;
  int         xoff_delay = 0;
  bit         xoff_history         [$];
  bit         check_xoff = 1'b0;

  // Source that keeps the skid margin rule: besides the word of the first
  // cycle in which it sees XOFF, at most reaction words until XOFF falls.
  // XOFF at the link pins is one register after the receiver, so the value
  // read at the clock edge, before it updates, is the one the pins show in
  // the cycle being driven.
  bit         margin_source = 1'b0;
  int         margin_reaction = 0;
  int         margin_allowance = 0;
  int         margin_blocked = 0;

  link_rx_env env;

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================

  bit         entry_held_q = 1'b0;
  rx_entry_t  entry_seen_q;

  always @(posedge clk) begin
    if (active) begin
      cycle++;
      env.cycle = cycle;
      if (cycle > int'(Watchdog)) begin
        $fatal(1, "link_rx %s: watchdog expired at cycle %0d", LABEL, cycle);
      end
    end
    if (rst_n) begin
      // XOFF lags the model by one cycle more than the events.
      env.n_xoff_cycles += int'(skid_xoff);
      if (check_xoff && env.xoff_expect_valid) begin
        env.check(skid_xoff == env.xoff_expect, $sformatf(
                  "XOFF %0b, model %0b", skid_xoff, env.xoff_expect));
      end
      xoff_history.push_back(skid_xoff);
      if (xoff_history.size() > xoff_delay + 1) begin
        void'(xoff_history.pop_front());
      end

      // Output handshake seen from the bench
      if (entry_held_q) begin
        env.check(entry_valid && entry === entry_seen_q, "entry changed before it was taken");
      end
      entry_held_q = entry_valid && !entry_ready;
      entry_seen_q = entry;
      if (entry_valid && entry_ready) begin
        env.got_q.push_back(entry);
        env.got_cycle_q.push_back(cycle);
      end

      // Words reach the model with their event pulses
      if (link_valid) begin
        seen_word_t w;
        w.data   = link_data;
        w.ctrl   = link_ctrl;
        w.enable = link_en;
        w.cycle  = cycle;
        env.seen_q.push_back(w);
      end
      if (env.seen_q.size() > 0 && env.seen_q[0].cycle + int'(EventLatency) == cycle) begin
        env.model_word(env.seen_q.pop_front(), evt.fifo_ovf, evt.garbage, evt.short_drop);
      end else begin
        env.check(!evt.fifo_ovf && !evt.garbage && !evt.short_drop, "event pulse without a word");
      end
      env.compare_report(rpt);
      env.compare_entries();
    end else begin
      entry_held_q = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else begin
      automatic bit stop = obey_xoff && xoff_history.size() > 0 && xoff_history[0];
      if (margin_source) begin
        if (!skid_xoff) begin
          margin_allowance = margin_reaction + 1;
        end
        stop = skid_xoff && margin_allowance == 0;
        margin_blocked += int'(stop && env.send_q.size() > 0);
      end
      if (env.send_q.size() > 0 && !stop && ($urandom_range(99, 0) >= gap_percent)) begin
        automatic link_word_t w = env.send_q.pop_front();
        if (margin_source && skid_xoff) begin
          margin_allowance--;
        end
        link_valid <= 1'b1;
        link_data  <= w.data;
        link_ctrl  <= w.ctrl;
      end else begin
        // Idle cycles carry junk that must be ignored
        link_valid <= 1'b0;
        link_data  <= cfg.start_word;
        link_ctrl  <= $urandom_range(1, 0);
      end
      entry_ready <= ($urandom_range(99, 0) < ready_percent);
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (env.send_q.size() == 0 && env.seen_q.size() == 0 && !entry_valid && !link_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    env.check(env.rpt_q.size() == 0, $sformatf(
              "after traffic: %0d reports expected but not seen", env.rpt_q.size()));
    env.check(env.expect_q.size() == 0 && env.got_q.size() == 0, $sformatf(
              "after traffic: %0d entries expected but not seen, %0d seen but not expected",
              env.expect_q.size(),
              env.got_q.size()
              ));
  endtask

  task automatic reset_dut();
    #1 rst_n = 1'b0;
    wait_cycles(3);
    #1 rst_n = 1'b1;
    env.m_in_frag = 1'b0;
    env.m_mark = 1'b0;
    env.m_entries_done = 0;
    env.m_last_header = '0;
    env.m_run_reported = 1'b0;
    env.rpt_q = {};
    env.seen_q = {};
    env.expect_q = {};
    env.got_q = {};
    env.got_cycle_q = {};
  endtask

  task automatic set_config(input bit programmed);
    if (programmed) begin
      cfg.start_word  = 32'hA55A_0001;
      cfg.end_word    = 32'h5AA5_0002;
      cfg.hdr_marker  = 32'hCAFE_0EE1;
      cfg.hdr_size    = 32'h0000_0009;
      cfg.fmt_version = 32'h0301_0000;
      src_id          = 32'h0071_0013;
    end else begin
      cfg.start_word  = RST_START_WORD;
      cfg.end_word    = RST_END_WORD;
      cfg.hdr_marker  = RST_HDR_MARKER;
      cfg.hdr_size    = RST_HDR_SIZE;
      cfg.fmt_version = RST_FMT_VERSION;
      src_id          = 32'h0000_0003;
    end
    cfg.skid_margin = RST_SKID_MARGIN;
    sync_cfg();
  endtask

  // The model and the fragment builder read their own copy of the registers.
  function automatic void sync_cfg();
    env.cfg = cfg;
    env.src_id = src_id;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_good();
    env.measure_latency = 1'b1;
    for (int i = 0; i < 300; i++) begin
      env.send_random_good();
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(20, 1)) env.push_word(env.rnd32(), 1'b0);
      end
    end
    gap_percent = 10;
    drain();
  endtask

  task automatic test_header();
    logic [WORD_W-1:0] words[$];
    for (int field = 0; field < 4; field++) begin
      for (int i = 0; i < 8; i++) begin
        env.build_words(words, $urandom_range(20, 0), $urandom_range(4, 0), i % 2, env.rnd32());
        words[field] = words[field] ^ (32'h1 << $urandom_range(31, 0));
        env.send_words(words, 1'b1);
        env.send_random_good();
      end
    end
    // Every field wrong at once, and each register value moved
    env.build_words(words, 5, 2, 1'b1, env.rnd32());
    for (int field = 0; field < 4; field++) begin
      words[field] = ~words[field];
    end
    env.send_words(words, 1'b1);
    drain();
    src_id = src_id ^ 32'h0000_0100;
    sync_cfg();
    env.send_random_good();
    drain();
    cfg.hdr_marker = ~cfg.hdr_marker;
    cfg.hdr_size = cfg.hdr_size + 1;
    cfg.fmt_version = cfg.fmt_version ^ 32'h8000_0000;
    sync_cfg();
    env.send_random_good();
    drain();
  endtask

  task automatic test_oversize();
    logic [WORD_W-1:0] words[$];
    int lengths[$] = '{61, 62, 63, 64, 65, 70, 100, 61, 62};
    foreach (lengths[i]) begin
      env.build_words(words, 10, 2, i % 2, env.rnd32());
      while (words.size() < lengths[i]) begin
        words.insert(10, env.rnd32());
      end
      env.send_words(words, 1'b1);
      env.send_random_good();
    end
    // A well-formed 61-word fragment with both orders
    env.send_good(48, 2, 1'b1);
    env.send_good(48, 2, 1'b0);
    env.send_good(0, 50, 1'b1);
    drain();
  endtask

  task automatic test_count();
    logic [WORD_W-1:0] words[$];
    for (int i = 0; i < 40; i++) begin
      env.build_words(words, $urandom_range(30, 0), $urandom_range(8, 0), i % 2, env.rnd32());
      case (i % 5)
        0: words[words.size()-2] = words[words.size()-2] + 1;
        1: words[words.size()-3] = words[words.size()-3] - 1;
        2: words[words.size()-2] = words[words.size()-2] | 32'h40;
        3: words[words.size()-3] = words[words.size()-3] | 32'h8000_0000;
        default: words.delete(8);
      endcase
      env.send_words(words, 1'b1);
    end
    // Five to ten stored words always fail the count env.check.
    for (int n = 5; n <= 12; n++) begin
      env.build_words(words, 0, 0, 1'b0, env.rnd32());
      words = words[0:n-1];
      env.send_words(words, 1'b1);
    end
    // Eleven words that happen to satisfy the env.check with no header
    words = {};
    for (int i = 1; i <= 8; i++) begin
      words.push_back(WORD_W'(i));
    end
    words.push_back('0);
    words.push_back('0);
    words.push_back(WORD_W'(1));
    env.send_words(words, 1'b1);
    drain();
  endtask

  task automatic test_truncated();
    logic [WORD_W-1:0] words[$];
    for (int i = 0; i < 30; i++) begin
      env.build_words(words, $urandom_range(40, 0), $urandom_range(6, 0), i % 2, env.rnd32());
      if (i % 3 == 0) begin
        words = words[0:$urandom_range(words.size()-1, 0)];
      end
      env.send_words(words, 1'b0);
    end
    // Back-to-back start words and a cut oversize fragment
    env.push_start();
    env.push_start();
    env.build_words(words, 58, 0, 1'b0, env.rnd32());
    env.send_words(words, 1'b0);
    env.send_random_good();
    drain();
  endtask

  task automatic test_garbage();
    repeat (5) env.push_word(env.rnd32(), 1'b0);
    for (int i = 0; i < 40; i++) begin
      env.send_random_good();
      if (i % 2 == 0) begin
        repeat ($urandom_range(
            5, 1
        )) begin
          case ($urandom_range(
              3, 0
          ))
            0: env.push_word(cfg.end_word, 1'b1);
            1: env.push_word(env.rnd32(), 1'b1);
            2: env.push_word(cfg.start_word, 1'b0);
            default: env.push_word(env.rnd32(), 1'b0);
          endcase
        end
      end
    end
    drain();
  endtask

  task automatic test_short();
    logic [WORD_W-1:0] words[$];
    for (int i = 0; i < 40; i++) begin
      int n = i % 6;
      env.build_words(words, 3, 1, 1'b0, env.rnd32());
      if (n == 0) begin
        words = {};
      end else if (n < 5) begin
        words = words[0:n-1];
      end else begin
        words = words[0:4];
      end
      // Short fragments ended by an end word or by the next start word
      env.send_words(words, i % 4 != 3);
      if (i % 3 == 0) begin
        env.send_random_good();
      end
    end
    env.send_random_good();
    drain();
  endtask

  task automatic test_status();
    // Every position of the status block in the FIFO entries, both orders
    for (int data_count = 0; data_count < 8; data_count++) begin
      for (int status_count = 0; status_count < 5; status_count++) begin
        env.send_good(data_count, status_count, 1'b1);
        env.send_good(data_count, status_count, 1'b0);
      end
    end
    for (int i = 0; i < 60; i++) begin
      int total = $urandom_range(50, 0);
      int status_count = $urandom_range(total, 0);
      env.send_good(total - status_count, status_count, 1'b1);
    end
    env.send_good(48, 2, 1'b1);
    env.send_good(49, 1, 1'b1);
    env.send_good(0, 50, 1'b1);
    gap_percent = 0;
    drain();
    env.check(env.n_readback > 80, $sformatf("only %0d status read-backs", env.n_readback));
  endtask

  task automatic test_empty_max();
    env.measure_latency = 1'b1;
    gap_percent = 0;
    for (int i = 0; i < 40; i++) begin
      env.send_good(0, 0, i % 2);
      env.send_good(50 - (i % 51), i % 51, (i / 2) % 2);
    end
    for (int i = 0; i < 20; i++) begin
      env.send_good(48, 2, 1'b1);
      env.send_good(0, 0, 1'b0);
      env.send_good(0, 0, 1'b1);
    end
    drain();
  endtask

  // Fill to one and two entries short of full, then send more.
  task automatic fill_exact();
    env.drop_mode = DROPS_PREDICT;
    ready_percent = 0;
    for (int gap = 1; gap <= 2; gap++) begin
      if (int'(Entries) - gap >= 3) begin
        env.send_entries(int'(Entries) - gap);
        env.send_good(48, 2, 1'b1);
        env.send_random_good();
        while (env.send_q.size() > 0 || env.seen_q.size() > 0) begin
          @(posedge clk);
        end
        wait_cycles(4);
        ready_percent = 100;
        drain();
        ready_percent = 0;
        env.m_entries_done = 0;
      end
    end
    ready_percent = 100;
    env.drop_mode = DROPS_NONE;
  endtask

  task automatic test_overflow();
    fill_exact();
    env.n_drops = 0;
    env.xoff_expect_valid = 1'b0;
    // Tiny margin and no reader: words past the FIFO are dropped.
    env.drop_mode = DROPS_PREDICT;
    cfg.skid_margin = 10'd4;
    sync_cfg();
    check_xoff = 1'b1;
    ready_percent = 0;
    for (int i = 0; i < 2 * Entries / 8 + 4; i++) begin
      env.send_random_good();
      env.send_good(48, 2, i % 2);
      // Oversize while words are being dropped
      if (i % 4 == 3) begin
        env.send_damaged(5);
      end
    end
    while (env.send_q.size() > 0 || env.seen_q.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
    env.check(env.n_drops > 0, "no word was dropped");
    env.check(skid_xoff, "XOFF low with a full FIFO");
    check_xoff = 1'b0;
    env.drop_mode = DROPS_NONE;
    ready_percent = 100;
    drain();
    env.check(!skid_xoff, "XOFF still high with the FIFO drained");
    // The link recovers
    for (int i = 0; i < 10; i++) begin
      env.send_random_good();
    end
    drain();
  endtask

  task automatic test_xoff();
    int rises = 0;
    // Exact XOFF against the model's fill level with no reader
    env.drop_mode = DROPS_PREDICT;
    check_xoff = 1'b1;
    cfg.skid_margin = 10'(4 * Entries / 2 + 4);
    sync_cfg();
    ready_percent = 0;
    for (int i = 0; i < (Entries + 7) / 8 + 1; i++) begin
      env.send_random_good();
    end
    while (env.send_q.size() > 0 || env.seen_q.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
    env.check(skid_xoff, "XOFF not raised past the margin");
    ready_percent = 100;
    check_xoff = 1'b0;
    env.drop_mode = DROPS_NONE;
    drain();
    env.check(!skid_xoff, "XOFF high with an empty FIFO");

    // A source that stops within the margin never loses a word.
    env.n_drops = 0;
    cfg.skid_margin = 10'(32);
    sync_cfg();
    obey_xoff = 1'b1;
    xoff_delay = 6;
    ready_percent = 0;
    fork
      begin
        for (int i = 0; i < Entries / 4 + 4; i++) begin
          env.send_good(48, 2, i % 2);
        end
      end
      begin
        repeat (8) begin
          wait_cycles(4 * int'(Entries) + 200);
          ready_percent = 100;
          wait_cycles(40);
          ready_percent = 0;
        end
        ready_percent = 100;
      end
      begin
        bit prev = 1'b0;
        repeat (8 * (4 * int'(Entries) + 240)) begin
          @(posedge clk);
          rises += int'(skid_xoff && !prev);
          prev = skid_xoff;
        end
      end
    join
    drain();
    env.check(rises >= 4, $sformatf("XOFF rose only %0d times", rises));
    env.check(env.n_drops == 0, "a source obeying XOFF lost words");
  endtask

  // A source that keeps the skid margin rule, with the reader stopped for
  // long spells and then let go for a few cycles, loses no word. Each spell
  // catches the fragments at another point when XOFF rises.
  task automatic margin_spells(input int margin, input int reaction, input int first_hold);
    int rises = 0;
    int spells = 0;
    bit prev = 1'b0;
    env.n_drops = 0;
    margin_blocked = 0;
    cfg.skid_margin = 10'(margin);
    sync_cfg();
    gap_percent = 0;
    ready_percent = 0;
    margin_reaction = reaction;
    margin_source = 1'b1;
    while (env.send_q.size() > 0) begin
      int hold = (spells == 0) ? first_hold : $urandom_range(400, 20);
      int held = 0;
      // Wait for the source to be stopped by XOFF, then hold the reader
      while (held < hold && env.send_q.size() > 0) begin
        @(posedge clk);
        rises += int'(skid_xoff && !prev);
        prev = skid_xoff;
        held += int'(skid_xoff && margin_allowance == 0);
      end
      spells++;

      // Read until XOFF falls, and a little more
      ready_percent = 100;
      held = 0;
      while (skid_xoff && held < 4 * int'(Entries)) begin
        @(posedge clk);
        held++;
      end
      repeat ($urandom_range(
          60, 0
      )) begin
        @(posedge clk);
        rises += int'(skid_xoff && !prev);
        prev = skid_xoff;
      end
      ready_percent = 0;
    end
    ready_percent = 100;
    drain();
    margin_source = 1'b0;
    $display("link_rx %s: margin %0d, reaction %0d: %0d spells, %0d XOFF rises, %0d cycles held",
             LABEL, margin, reaction, spells, rises, margin_blocked);
    env.check(rises >= spells / 2 && spells >= 2, $sformatf(
              "margin %0d: XOFF rose %0d times in %0d spells", margin, rises, spells));
    env.check(margin_blocked >= first_hold, $sformatf(
              "margin %0d: source held only %0d cycles", margin, margin_blocked));
    env.check(env.n_drops == 0, $sformatf(
              "margin %0d, reaction %0d: %0d words dropped", margin, reaction, env.n_drops));
  endtask

  // Fragments of 11 stored words back to back, 13 link words each
  function automatic void queue_eleven(input int count);
    repeat (count) env.send_good(0, 0, 1'b1);
  endfunction

  // Fragments of 1 to 40 stored words, those that pack the FIFO densest
  // (five words cut by the next start word, one word), oversize ones and
  // garbage
  function automatic void queue_mixed(input int count);
    logic [WORD_W-1:0] words[$];
    repeat (count) begin
      int pick = $urandom_range(9, 0);
      int stored = $urandom_range(40, 1);
      if (pick < 3) begin
        stored = 5;
      end else if (pick == 3) begin
        stored = 1;
      end else if (pick == 4) begin
        stored = 4 * $urandom_range(3, 1) + 1;
      end
      if (stored >= 11) begin
        int status_count = $urandom_range(stored - 11, 0);
        env.build_words(words, stored - 11 - status_count, status_count, $urandom_range(1, 0),
                        env.rnd32());
      end else begin
        env.build_words(words, 0, 0, 1'b0, env.rnd32());
        words = words[0:stored-1];
      end
      if (pick == 5 && $urandom_range(3, 0) == 0) begin
        while (words.size() < 64) words.push_back(env.rnd32());
      end
      if (pick == 6 && $urandom_range(1, 0) == 0) begin
        repeat ($urandom_range(3, 1)) env.push_word(env.rnd32(), 1'b0);
      end
      env.send_words(words, pick < 2 ? 1'b0 : ($urandom_range(3, 0) != 0));
    end
    env.send_good(0, 0, 1'b1);
  endfunction

  // The densest packing on purpose: the FIFO is filled to a few entries
  // around the XOFF threshold of the specification, then fragments of five
  // stored words follow, each cut by the next start word. At odd margins
  // such as 245, 65 and 7 the words that a source keeping the rule sends
  // after the last decision that let it run fill the FIFO to the last entry.
  task automatic test_margin_worst();
    int margins[4] = '{245, 65, 7, 64};
    logic [WORD_W-1:0] words[$];
    foreach (margins[i]) begin
      cfg.skid_margin = 10'(margins[i]);
      sync_cfg();
      for (int level = -2; level <= 1; level++) begin
        env.send_entries(int'(Entries) - env.xoff_threshold() + level);
        repeat (int'(Entries)) begin
          env.build_words(words, 0, 0, 1'b0, env.rnd32());
          words = words[0:4];
          env.send_words(words, 1'b0);
        end
        env.send_good(0, 0, 1'b1);
        margin_spells(margins[i], margins[i] - 3, (level == 0) ? 3000 : 200);
      end
    end
  endtask

  task automatic test_margin_eleven();
    // The source of the interface specification's example, 60 words after
    // the first XOFF cycle, then the most the rule allows
    queue_eleven(456);
    margin_spells(64, 59, 3000);
    queue_eleven(300);
    margin_spells(64, 61, 3000);
    queue_eleven(600);
    margin_spells(245, 242, 3000);
    queue_eleven(300);
    margin_spells(8, 5, 3000);
  endtask

  task automatic test_margin_mixed();
    queue_mixed(400);
    margin_spells(64, 61, 3000);
    queue_mixed(600);
    margin_spells(245, 242, 3000);
    queue_mixed(300);
    margin_spells(8, 5, 3000);
    queue_mixed(200);
    margin_spells(3, 0, 3000);
    // Values above the limit act as the limit.
    queue_mixed(600);
    margin_spells(1023, 242, 3000);
  endtask

  task automatic test_disable();
    logic [WORD_W-1:0] words[$];
    for (int i = 0; i < 12; i++) begin
      env.send_random_good();
      env.build_words(words, 30, 2, i % 2, env.rnd32());
      env.send_words(words, 1'b1);
      // Disable while the long fragment is in flight
      while (env.send_q.size() > 20) begin
        @(posedge clk);
      end
      link_en <= 1'b0;
      // Garbage and whole fragments while disabled are ignored
      repeat (5) env.push_word(env.rnd32(), 1'b0);
      env.send_random_good();
      env.push_word(cfg.end_word, 1'b1);
      while (env.send_q.size() > 0) begin
        @(posedge clk);
      end
      wait_cycles($urandom_range(3, 0));
      link_en <= 1'b1;
      // Re-enabled in the middle of a fragment: its tail is garbage.
      if (i % 2 == 0) begin
        env.build_words(words, 4, 1, 1'b0, env.rnd32());
        foreach (words[j]) env.push_word(words[j], 1'b0);
        env.push_end();
      end
      env.send_random_good();
      drain();
    end
    // A start word arriving while disabled cuts the open fragment
    env.build_words(words, 30, 2, 1'b0, env.rnd32());
    env.send_words(words, 1'b0);
    while (env.send_q.size() > 10) begin
      @(posedge clk);
    end
    link_en <= 1'b0;
    env.send_random_good();
    while (env.send_q.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(2);
    link_en <= 1'b1;
    env.send_random_good();
    drain();
  endtask

  task automatic test_random(input bit tiny);
    int total = tiny ? 300 : 1200;
    gap_percent   = 15;
    ready_percent = 60;
    if (tiny) begin
      env.drop_mode = DROPS_ACCEPT;
      obey_xoff = 1'b1;
      xoff_delay = 0;
      // The margin may not exceed the FIFO less three entries, or XOFF can
      // wait on words of the open fragment.
      cfg.skid_margin = 10'(4 * Entries - 12);
      sync_cfg();
    end
    for (int i = 0; i < total; i++) begin
      if ($urandom_range(3, 0) == 0) begin
        env.send_damaged($urandom_range(10, 0));
      end else begin
        env.send_random_good();
      end
      if (i % 200 == 199) begin
        fork
          begin
            ready_percent = 0;
            wait_cycles($urandom_range(300, 50));
            ready_percent = 60;
          end
        join_none
      end
    end
    drain();
    env.check(env.n_tails > total / 2, $sformatf("only %0d tails", env.n_tails));
  endtask

  // Three chips, this one of index 2: every fragment is stored whatever its
  // owner, and its entries carry the ownership. Fragments of five and six
  // words end before the ownership is ready.
  task automatic test_chips();
    logic [WORD_W-1:0] words[$];
    #1 rst_n = 1'b0;
    chip = '{count: CHIP_COUNT_W'(3), index: CHIP_INDEX_W'(2)};
    env.chip = chip;
    reset_dut();
    gap_percent = 5;
    // The small FIFO needs XOFF obeyed, as in the random test
    if (Entries < 16) begin
      env.drop_mode = DROPS_ACCEPT;
      obey_xoff = 1'b1;
      xoff_delay = 0;
      cfg.skid_margin = 10'(4 * Entries - 12);
      sync_cfg();
    end
    for (int i = 0; i < 400; i++) begin
      logic [L1ID_W-1:0] l1id = (i % 7 == 0) ? env.rnd32() : L1ID_W'(32'h0100_0000 + i - 20);
      case (i % 4)
        0: begin
          env.build_words(words, 0, 0, 1'b0, l1id);
          words = words[0:4+(i/4)%2];
          env.send_words(words, (i / 8) % 2 == 0);
        end
        1: env.send_damaged($urandom_range(10, 0));
        default: begin
          env.build_words(words, $urandom_range(40, 0), $urandom_range(4, 0), i % 2, l1id);
          env.send_words(words, 1'b1);
        end
      endcase
    end
    drain();
  endtask

  // Three chips, this one of index 0, at the word cap. Data and status of
  // 50 words make a clean 63-word fragment, and one more status word makes
  // it oversize (DOFL, and IDTE from the count check on the stored words).
  // A fragment cut in two by a stop of the link leaves garbage that marks
  // the next fragment IDTE.
  int unsigned cap_tails = 0;
  int unsigned cap_flagged = 0;

  always @(posedge clk) begin
    if (active && rst_n && entry_valid && entry_ready && entry.tail) begin
      rx_tail_t tail;
      tail = rx_tail_t'(entry.payload[$bits(rx_tail_t)-1:0]);
      cap_tails++;
      if (tail.check != '0) cap_flagged++;
    end
  end

  task automatic test_chips_cap();
    logic [WORD_W-1:0] words[$];
    int unsigned tails_before;
    int unsigned flagged_before;
    #1 rst_n = 1'b0;
    chip = '{count: CHIP_COUNT_W'(3), index: CHIP_INDEX_W'(0)};
    env.chip = chip;
    reset_dut();

    // Clean at the cap, both orders, owned and foreign L1IDs
    flagged_before = cap_flagged;
    for (int i = 0; i < 12; i++) begin
      env.send_good(48, 2, 1'(i % 2));
      env.build_words(words, 48 - i % 3, 2 + i % 3, 1'(i / 2 % 2), 32'h0030_0000 + i);
      env.send_words(words, 1'b1);
    end
    drain();
    env.check(cap_flagged == flagged_before, $sformatf(
              "%0d of the 63-word fragments flagged", cap_flagged - flagged_before));

    // One word over the cap
    tails_before   = cap_tails;
    flagged_before = cap_flagged;
    for (int i = 0; i < 6; i++) begin
      env.build_words(words, 48, 3, 1'(i % 2), 32'h0030_0003 + i);
      env.send_words(words, 1'b1);
    end
    drain();
    env.check(cap_tails - tails_before == 6 && cap_flagged - flagged_before == 6, $sformatf(
              "%0d of %0d 64-word fragments flagged",
              cap_flagged - flagged_before,
              cap_tails - tails_before
              ));

    // A fragment cut by a stop: its rest arrives as garbage
    env.build_words(words, 12, 2, 1'b1, 32'h0004_009c);
    words = words[7:$];
    foreach (words[i]) env.push_word(words[i], 1'b0);
    env.push_word(cfg.end_word, 1'b1);
    flagged_before = cap_flagged;
    env.build_words(words, 12, 2, 1'b1, 32'h0004_009d);
    env.send_words(words, 1'b1);
    env.send_good(12, 2, 1'b1);
    drain();
    env.check(cap_flagged - flagged_before == 1, $sformatf(
              "%0d fragments flagged after the cut one, one expected", cap_flagged - flagged_before
              ));
  endtask

  task automatic test_reset();
    logic [WORD_W-1:0] words[$];
    for (int i = 0; i < 10; i++) begin
      for (int j = 0; j < 6; j++) begin
        env.send_random_good();
      end
      wait_cycles($urandom_range(200, 10));
      // Reset in mid-traffic, then a fragment from the first cycle after it
      env.send_q = {};
      #1 rst_n = 1'b0;
      wait_cycles($urandom_range(3, 1));
      reset_dut();
      env.send_random_good();
      drain();
    end
    // Garbage seen before the reset does not mark the next fragment
    repeat (3) env.push_word(env.rnd32(), 1'b0);
    while (env.send_q.size() > 0) @(posedge clk);
    wait_cycles(3);
    reset_dut();
    env.send_random_good();
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string cfg_name;
    if (!$value$plusargs("cfg=%s", cfg_name)) begin
      cfg_name = "full";
    end
    if (!$value$plusargs("LRB_TEST=%s", test_name) && !$value$plusargs("test=%s", test_name)) begin
      test_name = "link_rx_good";
    end
    active = (cfg_name == LABEL);
    if (active) begin
      env = new(LABEL, int'(Entries), int'(LatencyBudget));
      env.slots = int'(CFG.slots);
      env.rpt_latency = int'(ReportLatency);
      set_config(1'b1);
      fork
        forever #5 clk = !clk;
      join_none
      reset_dut();
      case (test_name)
        "link_rx_good": test_good();
        "link_rx_reset_values": begin
          set_config(1'b0);
          test_good();
        end
        "link_rx_header": test_header();
        "link_rx_oversize": test_oversize();
        "link_rx_count": test_count();
        "link_rx_truncated": test_truncated();
        "link_rx_garbage": test_garbage();
        "link_rx_short": test_short();
        "link_rx_status": test_status();
        "link_rx_empty_max": test_empty_max();
        "link_rx_overflow", "link_rx_overflow_formal": test_overflow();
        "link_rx_xoff", "link_rx_xoff_formal": test_xoff();
        "link_rx_margin_eleven": test_margin_eleven();
        "link_rx_margin_mixed": test_margin_mixed();
        "link_rx_margin_worst": test_margin_worst();
        "link_rx_disable": test_disable();
        "link_rx_random", "link_rx_random2", "link_rx_random3": test_random(1'b0);
        "link_rx_random_formal": test_random(1'b1);
        "link_rx_reset": test_reset();
        "link_rx_chips", "link_rx_chips_formal": test_chips();
        "link_rx_chips_cap": test_chips_cap();
        default: begin
          $error("link_rx: unknown test %s", test_name);
          env.errors++;
        end
      endcase
      $display(
          "link_rx %s %s: %0d fragments, %0d tails, %0d short, %0d garbage words, %0d drops, %0d read-backs, %0d XOFF cycles",
          LABEL, test_name, env.n_frags, env.n_tails, env.n_short, env.n_garbage, env.n_drops,
          env.n_readback, env.n_xoff_cycles);
      $display("link_rx %s %s: %0d error-log reports, up to %0d cycles after their word", LABEL,
               test_name, env.n_rpt, env.n_rpt_delay_max);
      if (env.lat_count > 0) begin
        $display("link_rx %s %s: end word to tail entry, min %0d max %0d cycles over %0d tails",
                 LABEL, test_name, env.lat_min, env.lat_max, env.lat_count);
        for (int i = 0; i < 8; i++) begin
          if (env.lat_hist[i] > 0) begin
            $display("link_rx %s %s:   %0d cycles: %0d tails", LABEL, test_name, i,
                     env.lat_hist[i]);
          end
        end
      end
      env.check(env.n_frags > 0 || test_name == "link_rx_short", "no fragment was received");
      if (env.errors == 0) begin
        $display("LRB-TEST PASS %s checks=%0d", test_name, env.checks);
      end else begin
        $display("LRB-TEST FAIL %s errors=%0d checks=%0d", test_name, env.errors, env.checks);
      end
      $finish;
    end
  end

endmodule
