// ============================================================================
// page_buf_bench.sv
// Page store stimulus and checks at one configuration
// ============================================================================

module page_buf_bench
  import lrb_pkg::*;
  import page_buf_tb_pkg::*;
#(
    parameter cfg_t  CFG   = CFG_FULL,
    parameter string LABEL = "full"
);

  localparam int Links = int'(CFG.links);
  localparam int Pages = int'(CFG.pages);
  localparam int Watchdog = 300000;
  // Of the 48 cycles from the last end word to the first record beat, the
  // assembler, close queue and header take 6, 2 and 8. The rest is the
  // input side's share, receiver and writer together.
  localparam int InputShare = 48 - 6 - 2 - 8;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic         [ Links-1:0] entry_valid = '0;
  logic         [ Links-1:0] entry_ready;
  rx_entry_t    [ Links-1:0] entry;
  logic                      commit_valid;
  logic                      commit_ready = 1'b0;
  frag_commit_t              commit;
  logic         [ Links-1:0] commit_block = '0;
  logic         [ Links-1:0] commit_wait;
  logic         [ Links-1:0] hold_due = '0;
  logic                      free_valid = 1'b0;
  logic                      free_ready;
  chain_t                    free_chain;
  logic                      cmd_valid = 1'b0;
  logic                      cmd_ready;
  rd_cmd_t                   cmd;
  logic                      rd_valid;
  logic                      rd_ready = 1'b0;
  rd_beat_t                  rd_beat;
  reserve_t                  reserve;
  logic                      oldest_valid = 1'b0;
  logic         [L1ID_W-1:0] oldest_l1id = '0;
  chip_t                     chip = CHIP_SINGLE;
  logic         [  PAGE_W:0] free_pages;

  lrb_page_buf #(
      .CFG     (CFG),
      .entry_t (rx_entry_t),
      .commit_t(frag_commit_t),
      .chain_t (chain_t),
      .cmd_t   (rd_cmd_t),
      .beat_t  (rd_beat_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .chip_i        (chip),
      .entry_valid_i (entry_valid),
      .entry_ready_o (entry_ready),
      .entry_i       (entry),
      .commit_valid_o(commit_valid),
      .commit_ready_i(commit_ready),
      .commit_o      (commit),
      .commit_block_i(commit_block),
      .commit_wait_o (commit_wait),
      .hold_due_i    (hold_due),
      .free_valid_i  (free_valid),
      .free_ready_o  (free_ready),
      .free_i        (free_chain),
      .rd_cmd_valid_i(cmd_valid),
      .rd_cmd_ready_o(cmd_ready),
      .rd_cmd_i      (cmd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_beat_o     (rd_beat),
      .reserve_i     (reserve),
      .oldest_valid_i(oldest_valid),
      .oldest_l1id_i (oldest_l1id),
      .free_pages_o  (free_pages)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  page_buf_env             env;
  string                   test_name;
  bit                      active = 1'b0;
  int                      cycle = 0;

  // Knobs
  int                      gap_percent = 20;
  int                      commit_ready_percent = 80;
  int                      park_percent = 30;
  int                      park_max = 6;
  int                      rd_ready_percent = 80;
  int                      read_percent = 70;
  bit                      auto_release = 1'b1;
  int                      hold_block_link = -1;
  int                      held_percent = 0;
  int                      held_max = 4;
  bit                      drive_in_reset = 1'b0;
  bit                      reset_edge = 1'b0;

  // Observations
  int                      park_left                 [Links];
  int                      all_banks_cycles = 0;
  int                      beats_written = 0;
  int                      first_beat_cycle = -1;
  int                      last_beat_cycle = -1;
  int                      beats_seen = 0;
  int                      commits_while_held = 0;
  int                      held_sent = 0;
  int                      held_refused = 0;
  bit                      due_hold                  [Links];
  logic        [Links-1:0] block_prev = '0;
  int                      min_free_pages = 1 << 30;

  // ==========================================================================
  // Link entry drivers
  // ==========================================================================

  always @(posedge clk) begin
    if (active) begin
      cycle++;
      env.cycle = cycle;
      if (cycle > Watchdog) begin
        $fatal(1, "page_buf %s: watchdog expired at cycle %0d", LABEL, cycle);
      end
    end
    // No port may take a transfer in reset or in the cycle it ends.
    if (!rst_n || reset_edge) begin
      env.check(entry_ready == '0 && !free_ready && !cmd_ready, $sformatf(
                "ready in reset: entries %b, chain free %0b, command %0b",
                entry_ready,
                free_ready,
                cmd_ready
                ));
    end
    reset_edge = !rst_n;
    if (!rst_n) begin
      for (int k = 0; k < Links; k++) begin
        entry_valid[k] <= drive_in_reset && env.send_q[k].size() > 0;
        if (env.send_q[k].size() > 0) begin
          entry[k] <= env.send_q[k][0];
        end
      end
    end else begin
      for (int k = 0; k < Links; k++) begin
        automatic bit taken = entry_valid[k] && entry_ready[k];
        if (entry_valid[k] && entry[k].tail) begin
          // Mark the tail's fragment the first time it is presented
          for (int i = 0; i < env.pending_q[k].size(); i++) begin
            if (env.pending_q[k][i].tail_cycle < 0) begin
              env.pending_q[k][i].tail_cycle = cycle;
              break;
            end
          end
        end
        if (taken) begin
          void'(env.send_q[k].pop_front());
          void'(env.avail_q[k].pop_front());
          beats_written += int'(!entry[k].tail);
        end
        if (entry_valid[k] && !taken) begin
          // Held until taken
        end else if (env.send_q[k].size() > 0 && env.avail_q[k][0] <= cycle + 1 && $urandom_range(
                99, 0
            ) >= gap_percent) begin
          entry_valid[k] <= 1'b1;
          entry[k] <= env.send_q[k][0];
        end else begin
          entry_valid[k] <= 1'b0;
          entry[k] <= rx_entry_t'({
            $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
          });
        end
      end
      if (u_dut.bank_we == '1) begin
        all_banks_cycles++;
      end
      if (int'(free_pages) < min_free_pages) begin
        min_free_pages = int'(free_pages);
      end
    end
  end

  // ==========================================================================
  // Commits
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_ready <= 1'b0;
      commit_block <= '0;
      hold_due     <= '0;
      block_prev   <= '0;
      foreach (due_hold[k]) due_hold[k] = 1'b0;
      foreach (park_left[k]) park_left[k] = 0;
    end else begin
      logic [Links-1:0] block_next;
      logic [Links-1:0] due_next;
      if (commit_valid) begin
        env.check(!commit_block[commit.link], $sformatf(
                  "commit offered for blocked link %0d", commit.link));
      end
      for (int k = 0; k < Links; k++) begin
        if (park_left[k] > 0) begin
          park_left[k]--;
        end
      end
      // The assembler offers a due held fragment of an idle link whose tail
      // the writer may not take and which has no commit queued. It sends the
      // fragment in that cycle when its turn comes, and blocks the link from
      // the next cycle until it is decided. An offer not sent is seen by the
      // writer in the next cycle.
      for (int k = 0; k < Links; k++) begin
        // Section 4.5: no tail is taken in the cycle after the link's block
        // or the held fragment's offer.
        if (u_dut.u_write.tail_take[k]) begin
          env.check(!hold_due[k] && !block_prev[k], $sformatf(
                    "tail of link %0d taken after %s", k, hold_due[k] ? "a held offer" : "its block"
                    ));
        end
        due_next[k] = 1'b0;
        if (!due_hold[k] && park_left[k] == 0 && $urandom_range(99, 0) < held_percent) begin
          due_hold[k] = 1'b1;
        end
        if (due_hold[k] && !commit_block[k]) begin
          if (commit_wait[k]) begin
            held_refused++;
          end else if ($urandom_range(3, 0) == 0) begin
            park_left[k] = $urandom_range(held_max, 1);
            due_hold[k]  = 1'b0;
            held_sent++;
          end else begin
            due_next[k] = 1'b1;
          end
        end
      end
      block_prev <= commit_block;
      hold_due   <= due_next;
      if (commit_valid && commit_ready) begin
        if (hold_block_link >= 0 && int'(commit.link) != hold_block_link &&
            commit_block[hold_block_link]) begin
          commits_while_held++;
        end
        env.on_commit(commit);
        // The assembler parks a commit by blocking its link from the next cycle.
        if ($urandom_range(99, 0) < park_percent) begin
          park_left[commit.link] = $urandom_range(park_max, 1);
        end
        if (auto_release && env.held_q.size() > 0) begin
          automatic frag_rec f = env.held_q.pop_back();
          if ($urandom_range(99, 0) < read_percent) begin
            env.read_chain(f);
          end else begin
            env.free_chain(f);
          end
        end
      end
      for (int k = 0; k < Links; k++) begin
        block_next[k] = (park_left[k] > 0) || (k == hold_block_link);
      end
      commit_block <= block_next;
      commit_ready <= ($urandom_range(99, 0) < commit_ready_percent);
    end
  end

  // ==========================================================================
  // Reads and chain frees
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      free_valid <= 1'b0;
      rd_ready   <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) begin
        env.on_beat(rd_beat);
        beats_seen++;
        if (first_beat_cycle < 0) begin
          first_beat_cycle = cycle;
        end
        last_beat_cycle = cycle;
      end
      if (!cmd_valid || cmd_ready) begin
        if (env.cmd_q.size() > 0) begin
          cmd_valid <= 1'b1;
          cmd <= env.cmd_q.pop_front();
        end else begin
          cmd_valid <= 1'b0;
        end
      end
      if (!free_valid || free_ready) begin
        if (env.free_q.size() > 0 && $urandom_range(3, 0) != 0) begin
          free_valid <= 1'b1;
          free_chain <= env.free_q.pop_front();
        end else begin
          free_valid <= 1'b0;
        end
      end
      rd_ready <= ($urandom_range(99, 0) < rd_ready_percent);
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Every entry taken and every fragment committed
  task automatic wait_committed();
    while (env.pending_total() > 0) begin
      @(posedge clk);
    end
    wait_cycles(3);
  endtask

  // Every read beat seen and every chain free taken
  task automatic wait_released();
    while (env.cmd_q.size() > 0 || env.read_q.size() > 0 || env.free_q.size() > 0 || cmd_valid ||
           free_valid) begin
      @(posedge clk);
    end
    wait_cycles(8);
  endtask

  task automatic check_free_pages(input string where);
    env.check(int'(free_pages) == Pages - env.held_pages, $sformatf(
              "%s: %0d free pages, expected %0d with %0d held",
              where,
              free_pages,
              Pages - env.held_pages,
              env.held_pages
              ));
  endtask

  task automatic finish_all();
    wait_committed();
    env.release_all(read_percent);
    wait_released();
    check_free_pages("after everything was read or freed");
    env.check(int'(free_pages) == Pages, $sformatf(
              "%0d of %0d pages free at the end", free_pages, Pages));
  endtask

  task automatic reset_dut();
    #1 rst_n = 1'b0;
    wait_cycles(3);
    clear_model();
    #1 rst_n = 1'b1;
  endtask

  // Fragments and chains lost in a reset leave the model.
  function automatic void clear_model();
    for (int k = 0; k < MaxLinks; k++) begin
      env.n_frags -= env.pending_q[k].size();
      env.send_q[k] = {};
      env.avail_q[k] = {};
      env.pending_q[k] = {};
    end
    env.held_q = {};
    env.held_pages = 0;
    env.cmd_q = {};
    env.read_q = {};
    env.free_q = {};
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_basic();
    env.allow_cut = (Pages < 16 * Links);
    for (int i = 0; i < 40; i++) begin
      for (int k = 0; k < Links; k++) begin
        env.add_random(k, 5, 61);
      end
    end
    finish_all();
  endtask

  task automatic test_banks();
    int start;
    int written;
    // Four links with backlogged entries deliver together.
    gap_percent = 0;
    commit_ready_percent = 100;
    park_percent = 0;
    rd_ready_percent = 100;
    for (int i = 0; i < 30; i++) begin
      for (int k = 0; k < 4 && k < Links; k++) begin
        env.add_random(k, 40, 61);
      end
    end
    wait_cycles(2);
    start   = cycle;
    written = beats_written;
    wait_committed();
    $display("page_buf %s: 4 links, %0d beats in %0d cycles, all four banks in %0d cycles", LABEL,
             beats_written - written, cycle - start, all_banks_cycles);
    env.check(all_banks_cycles > 50, $sformatf(
              "four banks written together in only %0d cycles", all_banks_cycles));
    env.check(real'(beats_written - written) / real'(cycle - start) > 2.5, "four-link throughput");
    finish_all();

    // Every link backlogged: close to four beats per cycle
    for (int i = 0; i < 20; i++) begin
      for (int k = 0; k < Links; k++) begin
        env.add_random(k, 5, 61);
      end
    end
    wait_cycles(2);
    start   = cycle;
    written = beats_written;
    wait_committed();
    $display("page_buf %s: %0d links, %0d beats in %0d cycles", LABEL, Links,
             beats_written - written, cycle - start);
    if (Links >= 8) begin
      env.check(real'(beats_written - written) / real'(cycle - start) > 3.3, $sformatf(
                "%0d beats in %0d cycles with every link backlogged",
                beats_written - written,
                cycle - start
                ));
    end
    finish_all();
  endtask

  task automatic test_readback();
    int beats;
    // Hold every chain, then read them back to back at one beat per cycle.
    auto_release = 1'b0;
    rd_ready_percent = 100;
    for (int i = 0; i < 12; i++) begin
      for (int k = 0; k < Links; k++) begin
        env.add_random(k, (i % 3 == 0) ? 5 : 30, 61);
      end
    end
    wait_committed();
    check_free_pages("with every chain held");
    beats = env.n_read_beats;
    first_beat_cycle = -1;
    beats_seen = 0;
    env.release_all(100);
    beats = env.n_read_beats - beats;
    wait_released();
    $display("page_buf %s: %0d chains, %0d beats read in %0d cycles", LABEL, env.n_read_chains,
             beats_seen, last_beat_cycle - first_beat_cycle + 1);
    env.check(beats_seen == beats, "beat count");
    env.check(
        last_beat_cycle - first_beat_cycle + 1 == beats, $sformatf(
        "%0d beats took %0d cycles back to back", beats, last_beat_cycle - first_beat_cycle + 1));
    check_free_pages("after reading every chain");
    // Random backpressure on the reader
    rd_ready_percent = 40;
    auto_release = 1'b1;
    test_basic();
  endtask

  task automatic test_free();
    auto_release = 1'b0;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 6; i++) begin
        for (int k = 0; k < Links; k++) begin
          env.add_random(k, 5, 61);
        end
      end
      wait_committed();
      check_free_pages("with chains held");
      env.release_some(env.held_q.size() / 2, 30);
      wait_released();
      check_free_pages("after half the chains were freed");
    end
    finish_all();
  endtask

  task automatic test_block();
    int stuck;
    park_percent = 60;
    park_max = 20;
    commit_ready_percent = 60;
    test_basic();
    // One link blocked for a long time while the others flow
    hold_block_link = 0;
    for (int i = 0; i < 10; i++) begin
      for (int k = 0; k < Links; k++) begin
        env.add_random(k, 5, 30);
      end
    end
    wait_cycles(1500);
    env.check(env.pending_q[0].size() >= 9, $sformatf(
              "link 0 committed %0d fragments while blocked", 10 - env.pending_q[0].size()));
    env.check(commits_while_held > 0, "no commit of another link while link 0 was blocked");
    stuck = 0;
    for (int k = 1; k < Links; k++) begin
      stuck += env.pending_q[k].size();
    end
    env.check(stuck == 0, $sformatf("%0d fragments of other links stuck behind link 0", stuck));
    hold_block_link = -1;
    finish_all();

    // One link of short fragments with slow commits: its next tail is
    // waiting when its commit is taken and parked.
    park_percent = 100;
    park_max = 3;
    gap_percent = 0;
    for (int i = 0; i < 100; i++) begin
      void'(env.add_fragment(0, 5, env.l1id_next++));
    end
    repeat (40) begin
      commit_ready_percent = 0;
      wait_cycles(12);
      commit_ready_percent = 100;
      wait_cycles(4);
    end
    commit_ready_percent = 60;
    finish_all();
  endtask

  task automatic test_exhaust();
    int cut_before;
    // Chains are held until pages run out, so fragments are cut, never
    // written over a held page.
    env.allow_cut = 1'b1;
    auto_release  = 1'b0;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 3; i++) begin
        for (int k = 0; k < Links; k++) begin
          env.add_random(k, 5, 61);
        end
      end
      wait_committed();
      check_free_pages("with chains held past exhaustion");
      env.release_some(env.held_q.size() - round % 3, 60);
      wait_released();
    end
    $display("page_buf %s: %0d of %0d fragments cut, %0d with no page, least free pages %0d",
             LABEL, env.n_cut, env.n_commits, env.n_empty, min_free_pages);
    env.check(env.n_cut > 0, "no fragment was cut");
    env.check(env.n_empty > 0, "no fragment was refused its first page");
    env.check(min_free_pages == 0, "pages never ran out");
    // The store recovers.
    env.allow_cut = 1'b0;
    auto_release = 1'b1;
    cut_before = env.n_cut;
    for (int i = 0; i < 4; i++) begin
      env.add_random(i % Links, 5, 12);
      wait_committed();
    end
    env.check(env.n_cut == cut_before, "fragment cut after pages came back");
    finish_all();
  endtask

  // Fresh pages go out in order after reset, whatever the RAMs hold, and
  // recycled pages follow in the order they were returned.
  task automatic test_fresh();
    int expect_head = 0;
    auto_release = 1'b0;
    gap_percent  = 0;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < Pages / 2; i++) begin
        frag_rec f;
        // Chains return in commit order, so pages recycle in order.
        while (env.held_pages + 4 > Pages || env.held_q.size() > 3) begin
          env.read_chain(env.held_q.pop_front());
          wait_released();
        end
        f = env.add_fragment(0, (i % 4 == 0) ? 61 : $urandom_range(61, 5), env.l1id_next++);
        wait_committed();
        f = env.held_q[$];
        env.check(f.head == expect_head, $sformatf(
                  "chain head %0d, expected page %0d", f.head, expect_head));
        expect_head = (expect_head + f.pages) % Pages;
      end
    end
    finish_all();
    // Every link, after a reset in mid-traffic
    auto_release = 1'b1;
    gap_percent  = 20;
    for (int k = 0; k < Links; k++) begin
      env.add_random(k, 5, 61);
    end
    wait_cycles(20);
    reset_dut();
    env.check(int'(free_pages) == Pages, "free pages after reset");
    test_basic();
  endtask

  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 4; i++) begin
        for (int k = 0; k < Links; k++) begin
          env.add_random(k, 5, 61);
        end
      end
      wait_cycles($urandom_range(400, 20));
      // Entries wait at the ports through the reset and are taken once it ends.
      drive_in_reset = 1'b1;
      #1 rst_n = 1'b0;
      wait_cycles(2);
      clear_model();
      for (int k = 0; k < Links; k++) begin
        env.add_random(k, 5, 61);
      end
      wait_cycles(2);
      env.check(int'(free_pages) == Pages && !commit_valid && !rd_valid, "state in reset");
      #1 rst_n = 1'b1;
      finish_all();
      drive_in_reset = 1'b0;
    end
  endtask

  task automatic test_reserve();
    int cut_before;
    // Out-of-window fragments stop at the reserve, in-window ones use it.
    reserve.pages = (PAGE_W + 1)'(Pages / 4 + 4);
    reserve.events = (SLOT_W + 1)'(4);
    oldest_valid = 1'b1;
    oldest_l1id = 32'h7FFF_FFFE;
    env.allow_cut = 1'b1;
    auto_release = 1'b0;
    // Fragments well past the window fill the store down to the reserve.
    env.l1id_next = oldest_l1id + 4;
    for (int i = 0; i < Pages; i++) begin
      env.add_random(i % Links, 5, 61);
    end
    wait_committed();
    $display("page_buf %s: out of window, %0d cut, least free pages %0d", LABEL, env.n_cut,
             min_free_pages);
    env.check(min_free_pages >= int'(reserve.pages), $sformatf(
              "out-of-window fragments took pages below the reserve (%0d left)", min_free_pages));
    env.check(env.n_cut > 0, "no out-of-window fragment was cut");
    // Four fragments within the window, across the L1ID wrap, fit in the reserve.
    cut_before = env.n_cut;
    for (int k = 0; k < 4; k++) begin
      void'(env.add_fragment(k, $urandom_range(48, 5), oldest_l1id + k));
    end
    wait_committed();
    env.check(env.n_cut == cut_before, "in-window fragment cut with the reserve free");
    // With the whole store under the reserve, the window alone decides. It
    // moves with the oldest event, and no oldest event opens it.
    env.release_all(50);
    wait_released();
    reserve.pages = (PAGE_W + 1)'(Pages);
    oldest_l1id   = oldest_l1id + 8;
    void'(env.add_fragment(0, 20, oldest_l1id + 3));
    wait_committed();
    env.check(env.n_cut == cut_before, "fragment at the window's last L1ID cut");
    void'(env.add_fragment(Links - 1, 20, oldest_l1id + 4));
    void'(env.add_fragment(0, 20, oldest_l1id - 1));
    wait_committed();
    env.check(env.n_cut == cut_before + 2 && env.n_empty >= 2, $sformatf(
              "fragments past and behind the window: %0d cut, %0d empty",
              env.n_cut - cut_before,
              env.n_empty
              ));
    // A first entry right behind a tail of the other kind
    gap_percent = 0;
    for (int i = 0; i < 12; i++) begin
      void'(env.add_fragment(1, 5, (i % 2 == 0) ? oldest_l1id + 1 : oldest_l1id + 5));
    end
    wait_committed();
    env.check(env.n_cut == cut_before + 8, $sformatf(
              "alternating window, %0d cut", env.n_cut - cut_before));
    oldest_valid = 1'b0;
    void'(env.add_fragment(0, 20, oldest_l1id - 1));
    wait_committed();
    env.check(env.n_cut == cut_before + 8, "fragment cut with no oldest event");
    finish_all();
  endtask

  // Three chips, this one of index 1, with the whole store under the
  // reserve: two events span six L1IDs from the oldest, and only this chip's
  // fragments among them get pages.
  task automatic test_reserve_chips();
    int cut_before;
    int granted = 0;
    reserve.pages  = (PAGE_W + 1)'(Pages);
    reserve.events = (SLOT_W + 1)'(2);
    oldest_valid   = 1'b1;
    env.allow_cut  = 1'b1;
    foreach (oldest_start[i]) begin
      oldest_l1id = oldest_start[i];
      cut_before  = env.n_cut;
      for (int d = -2; d < 10; d++) begin
        logic [L1ID_W-1:0] l1id = oldest_l1id + L1ID_W'(d);
        bit owned = (l1id % 3 == 1);
        void'(env.add_fragment((d + 2) % Links, $urandom_range(20, 5), l1id));
        wait_committed();
        env.check((env.n_cut == cut_before) == (owned && d >= 0 && d < 6), $sformatf(
                  "L1ID %h, %0d from the oldest, owner %0b: cut %0b",
                  l1id,
                  d,
                  owned,
                  env.n_cut != cut_before
                  ));
        granted += int'(env.n_cut == cut_before);
        cut_before = env.n_cut;
      end
    end
    env.check(granted == 2 * oldest_start.size(), $sformatf("%0d fragments granted", granted));
    finish_all();
  endtask

  logic [L1ID_W-1:0] oldest_start[] = '{32'h0000_3001, 32'h0100_0000, 32'hFFFF_FFFD};

  task automatic test_latency();
    int start;
    int worst;
    int worst_timed = 0;
    gap_percent = 0;
    commit_ready_percent = 100;
    park_percent = 0;
    // Isolated fragments
    for (int i = 0; i < 20; i++) begin
      env.add_random(i % Links, 5, 61);
      wait_committed();
    end
    $display("page_buf %s: isolated fragment, tail entry to commit %0d cycles", LABEL,
             env.max_commit_latency);
    // One cycle in the input stage, one to the commit
    env.check(env.max_commit_latency <= 2, $sformatf(
              "isolated commit after %0d cycles", env.max_commit_latency));
    // Every link ends a fragment in the same cycle.
    for (int size = 5; size <= 61; size += 28) begin
      env.max_commit_latency = 0;
      for (int k = 0; k < Links; k++) begin
        void'(env.add_fragment(k, size, env.l1id_next));
      end
      env.l1id_next++;
      start = cycle;
      wait_committed();
      worst = env.max_commit_latency;
      $display(
          "page_buf %s: %0d links ending together with %0d words, last commit %0d cycles after its tail, %0d after the first entry",
          LABEL, Links, size, worst, env.last_commit_cycle - start);
      // One commit per cycle, and a tail taken into its stage waits behind at
      // most one entry.
      env.check(worst <= Links + 2, $sformatf("last commit %0d cycles after the tails", worst));
    end
    // Every link sends one fragment at one word per cycle, with the same
    // start cycle, and the writer is measured from the last end word.
    for (int size = 5; size <= 61; size += 4) begin
      int base;
      int end_word;
      finish_all();
      base = cycle + 4;
      for (int k = 0; k < Links; k++) begin
        void'(env.add_fragment(k, size, env.l1id_next));
        env.set_timing(k, base, size);
      end
      env.l1id_next++;
      end_word = base + 1 + size;
      wait_committed();
      worst = env.last_commit_cycle - end_word;
      $display(
          "page_buf %s: %0d links at one word per cycle, %0d words, last commit %0d cycles after the last end word",
          LABEL, Links, size, worst);
      env.check(worst <= InputShare, $sformatf(
                "last commit %0d cycles after the end words, share %0d", worst, InputShare));
      worst_timed = (worst > worst_timed) ? worst : worst_timed;
    end
    $display("page_buf %s: worst last commit %0d cycles after the last end word", LABEL,
             worst_timed);
    finish_all();
  endtask

  // Held fragments sent by the assembler meet tails at every point of their
  // way through the writer, with commits refused for long stretches.
  task automatic test_commit_wait();
    env.allow_cut = (Pages < 16 * Links);
    held_percent = 20;
    held_max = 6;
    park_percent = 20;
    park_max = 4;
    for (int round = 0; round < 6; round++) begin
      gap_percent = (round % 2 == 0) ? 0 : 40;
      for (int i = 0; i < 30; i++) begin
        for (int k = 0; k < Links; k++) begin
          if ((k + i) % 3 != 0) begin
            void'(env.add_fragment(k, $urandom_range(8, 5), env.l1id_next));
          end
        end
        env.l1id_next++;
      end
      repeat (30) begin
        commit_ready_percent = 0;
        wait_cycles($urandom_range(12, 1));
        commit_ready_percent = $urandom_range(100, 30);
        wait_cycles($urandom_range(12, 1));
      end
      finish_all();
    end
    $display(
        "page_buf %s: %0d held fragments sent, %0d cycles held back by a waiting tail or commit",
        LABEL, held_sent, held_refused);
    env.check(held_sent > 100 && held_refused > 100, $sformatf(
              "held fragments sent %0d, held back %0d", held_sent, held_refused));
    held_percent = 0;
  endtask

  task automatic test_random();
    // Small stores run out of pages under random traffic.
    env.allow_cut = (Pages < 16 * Links);
    gap_percent = 30;
    commit_ready_percent = 70;
    rd_ready_percent = 70;
    held_percent = 2;
    for (int i = 0; i < 60; i++) begin
      for (int k = 0; k < Links; k++) begin
        if ($urandom_range(3, 0) != 0) begin
          env.add_random(k, 5, 61);
        end
      end
      if (i % 20 == 19) begin
        gap_percent = $urandom_range(60, 0);
        commit_ready_percent = $urandom_range(100, 20);
        rd_ready_percent = $urandom_range(100, 20);
      end
    end
    finish_all();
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
      test_name = "page_buf_basic";
    end
    active = (cfg_name == LABEL);
    if (active) begin
      env = new(LABEL, Links, Pages);
      reserve.pages = '0;
      reserve.events = '0;
      env.slots = int'(CFG.slots);
      if (test_name == "page_buf_reserve_chips") begin
        chip = '{count: CHIP_COUNT_W'(3), index: CHIP_INDEX_W'(1)};
        env.chip = chip;
      end
      fork
        forever #5 clk = !clk;
      join_none
      reset_dut();
      env.check(int'(free_pages) == Pages, "free pages out of reset");
      case (test_name)
        "page_buf_basic", "page_buf_basic_reduced": test_basic();
        "page_buf_banks": test_banks();
        "page_buf_readback": test_readback();
        "page_buf_free": test_free();
        "page_buf_block": test_block();
        "page_buf_exhaust_formal", "page_buf_exhaust_small": test_exhaust();
        "page_buf_fresh", "page_buf_fresh_formal": test_fresh();
        "page_buf_reset": test_reset();
        "page_buf_reserve": test_reserve();
        "page_buf_reserve_chips": test_reserve_chips();
        "page_buf_latency": test_latency();
        "page_buf_commit_wait", "page_buf_commit_wait_formal": test_commit_wait();
        "page_buf_random", "page_buf_random_formal", "page_buf_random_small": test_random();
        default: begin
          env.check(1'b0, $sformatf("unknown test %s", test_name));
        end
      endcase
      $display(
          "page_buf %s %s: %0d fragments, %0d commits, %0d cut, %0d chains read (%0d beats), %0d freed",
          LABEL, test_name, env.n_frags, env.n_commits, env.n_cut, env.n_read_chains,
          env.n_read_beats, env.n_freed_chains);
      env.check(env.n_commits > 0 && env.n_commits == env.n_frags, "fragments without commits");
      if (env.errors == 0) begin
        $display("LRB-TEST PASS %s checks=%0d", test_name, env.checks);
      end else begin
        $display("LRB-TEST FAIL %s errors=%0d checks=%0d", test_name, env.errors, env.checks);
      end
      $finish;
    end
  end

endmodule
