// =============================================================================
// lrb_fv_pages.sv
// Page conservation of the page buffer
// =============================================================================

// Every data beat carries a tag naming its link and fragment, so a page held
// by two chains, or a chain that lost a page, shows up when a chain is read.
module lrb_fv_pages
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL,
    // Check the page counts only, for the unbounded proof
    parameter bit CountsOnly = 1'b0,
    // Check the read order only, for the bounded proof
    parameter bit OrderOnly = 1'b0,
    localparam int unsigned StimWidth = 256
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 check_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Pages = CFG.pages;
  localparam int unsigned PageBits = $clog2(Pages);
  localparam int unsigned TagWidth = 16;
  localparam int unsigned MaxDataEntries = 15;
  localparam int unsigned SettleCycles = 4;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [PageBits-1:0] page_t;

  // ===========================================================================
  // Pauses
  // ===========================================================================

  // Random runs rarely go quiet by chance, so now and then the sources finish
  // their fragments and the harness starts no drop or read for a while.
  logic [5:0] pause_q;
  logic       pause;

  assign pause = (pause_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= '0;
    end else if (pause) begin
      pause_q <= pause_q - 1'b1;
    end else if (stim_i[47:42] == '0) begin
      pause_q <= '1;
    end
  end

  // ===========================================================================
  // Fragment sources, one per link
  // ===========================================================================

  // Each link sends fragments of 1 to 15 data entries and a tail entry whose
  // word count matches. As from the link receiver, every data entry but the
  // last holds four words. An entry is held until the page buffer takes it.
  logic      [Links-1:0]             entry_valid_q;
  rx_entry_t [Links-1:0]             entry_q;
  logic      [Links-1:0]             entry_ready;
  logic      [Links-1:0]             entry_take;
  logic      [Links-1:0]             in_frag_q;
  logic      [Links-1:0]             short_q;
  logic      [Links-1:0][       3:0] data_entries_q;
  logic      [Links-1:0][WCNT_W-1:0] words_q;
  logic      [Links-1:0][      11:0] frag_seq_q;

  for (genvar k = 0; k < Links; k++) begin : g_source
    logic      [7:0] draw;
    logic            send;
    logic            end_frag;
    logic      [2:0] nwords;
    rx_entry_t       next;
    rx_tail_t        tail;

    assign draw = stim_i[8*k+:8];
    assign entry_take[k] = entry_valid_q[k] && entry_ready[k];
    assign send = (draw[0] | draw[1]) && (!pause || in_frag_q[k]);
    assign nwords = draw[2] ? 3'd4 : 3'(draw[4:3]) + 3'd1;
    assign end_frag   = in_frag_q[k] && (short_q[k] || draw[7:5] == 3'b000 ||
        data_entries_q[k] == 4'(MaxDataEntries));

    always_comb begin
      tail       = '0;
      tail.words = words_q[k];
      next       = '0;
      next.l1id  = L1ID_W'(frag_seq_q[k]);
      next.bcid  = BCID_W'(draw);
      if (end_frag) begin
        next.tail    = 1'b1;
        next.payload = BEAT_W'(tail);
      end else begin
        next.first   = !in_frag_q[k];
        next.nwords  = nwords;
        next.payload = BEAT_W'({4'(k), frag_seq_q[k]});
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[k]  <= 1'b0;
        entry_q[k]        <= '0;
        in_frag_q[k]      <= 1'b0;
        short_q[k]        <= 1'b0;
        data_entries_q[k] <= '0;
        words_q[k]        <= '0;
        frag_seq_q[k]     <= '0;
      end else if (!entry_valid_q[k] || entry_take[k]) begin
        entry_valid_q[k] <= send;
        entry_q[k]       <= next;
        if (send) begin
          if (next.tail) begin
            in_frag_q[k]      <= 1'b0;
            short_q[k]        <= 1'b0;
            data_entries_q[k] <= '0;
            words_q[k]        <= '0;
            frag_seq_q[k]     <= frag_seq_q[k] + 1'b1;
          end else begin
            in_frag_q[k]      <= 1'b1;
            short_q[k]        <= (next.nwords != 3'd4);
            data_entries_q[k] <= (next.first ? 4'd0 : data_entries_q[k]) + 1'b1;
            words_q[k]        <= (next.first ? '0 : words_q[k]) + WCNT_W'(next.nwords);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    commit_valid;
  logic                    commit_ready;
  frag_commit_t            commit;
  logic                    free_valid_q;
  logic                    free_ready;
  chain_t                  free_q;
  logic                    cmd_valid_q;
  logic                    cmd_ready;
  rd_cmd_t                 cmd_q;
  logic                    rd_valid;
  logic                    rd_ready;
  rd_beat_t                rd_beat;
  reserve_t                reserve;
  logic         [PAGE_W:0] free_pages;

  assign commit_ready = stim_i[16] | stim_i[17];
  assign rd_ready     = stim_i[18] | stim_i[19];
  assign reserve      = '{pages: (PAGE_W + 1)'(stim_i[21:20]), events: (SLOT_W + 1)'(1)};

  lrb_page_buf #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_valid_i (entry_valid_q),
      .entry_ready_o (entry_ready),
      .entry_i       (entry_q),
      .commit_valid_o(commit_valid),
      .commit_ready_i(commit_ready),
      .commit_o      (commit),
      .commit_block_i(stim_i[23:22]),
      .free_valid_i  (free_valid_q),
      .free_ready_o  (free_ready),
      .free_i        (free_q),
      .rd_cmd_valid_i(cmd_valid_q),
      .rd_cmd_ready_o(cmd_ready),
      .rd_cmd_i      (cmd_q),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_beat_o     (rd_beat),
      .reserve_i     (reserve),
      .oldest_valid_i(stim_i[24]),
      .oldest_l1id_i (L1ID_W'(stim_i[27:25])),
      .free_pages_o  (free_pages),
      .commit_wait_o ()
  );

  // ===========================================================================
  // Chains held by the harness
  // ===========================================================================

  // A committed chain takes the first free entry of the table. Drops and
  // reads pick an entry at random, so chains leave in any order.
  logic  [Pages-1:0]                   chain_valid_q;
  page_t [Pages-1:0]                   chain_head_q;
  logic  [Pages-1:0][FRAG_PAGES_W-1:0] chain_pages_q;
  logic  [Pages-1:0][FRAG_BEATS_W-1:0] chain_beats_q;
  logic  [Pages-1:0]                   chain_whole_q;
  tag_t  [Pages-1:0]                   chain_tag_q;
  logic  [Links-1:0][            11:0] commit_seq_q;

  logic                                commit_take;
  logic                                commit_kept;
  page_t                               commit_head;
  tag_t                                commit_tag;
  page_t                               room;
  logic                                room_valid;
  logic                                head_held;

  assign commit_take = commit_valid && commit_ready;
  assign commit_head = page_t'(commit.head);
  assign commit_tag  = {4'(commit.link), commit_seq_q[commit.link[0]]};
  assign commit_kept = commit_take && (commit.pages != '0);

  always_comb begin
    room       = '0;
    room_valid = 1'b0;
    head_held  = 1'b0;
    for (int e = int'(Pages) - 1; e >= 0; e--) begin
      if (!chain_valid_q[e]) begin
        room       = page_t'(e);
        room_valid = 1'b1;
      end
    end
    for (int e = 0; e < int'(Pages); e++) begin
      head_held |= chain_valid_q[e] && (chain_head_q[e] == commit_head);
    end
  end

  // Drop and read requests
  page_t pick;
  logic free_take;
  logic cmd_take;
  logic beat_take;
  logic reading_q;
  tag_t read_tag_q;
  logic [FRAG_BEATS_W-1:0] read_left_q;
  logic [FRAG_PAGES_W-1:0] read_pages_q;
  logic free_start;
  logic cmd_start;
  logic [FRAG_BEATS_W-1:0] pick_beats;

  // For the page counts a chain is read to the end of its last page, which
  // keeps the pages of a read independent of its word count.
  assign pick = page_t'(stim_i[30:28]);
  assign pick_beats = CountsOnly ? FRAG_BEATS_W'(chain_pages_q[pick]) << 2 : chain_beats_q[pick];
  assign free_take = free_valid_q && free_ready;
  assign cmd_take = cmd_valid_q && cmd_ready;
  assign beat_take = rd_valid && rd_ready;
  assign free_start = !pause && !free_valid_q && !cmd_valid_q && stim_i[31] && chain_valid_q[pick] &&
      (!chain_whole_q[pick] || stim_i[32]);
  assign cmd_start = !pause && !free_valid_q && !cmd_valid_q && !reading_q && !stim_i[31] && stim_i[33] &&
      chain_valid_q[pick] && chain_whole_q[pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
      chain_head_q  <= '0;
      chain_pages_q <= '0;
      chain_beats_q <= '0;
      chain_whole_q <= '0;
      chain_tag_q   <= '0;
      commit_seq_q  <= '0;
      free_valid_q  <= 1'b0;
      free_q        <= '0;
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '0;
      reading_q     <= 1'b0;
      read_tag_q    <= '0;
      read_left_q   <= '0;
      read_pages_q  <= '0;
    end else begin
      if (commit_take) begin
        commit_seq_q[commit.link[0]] <= commit_seq_q[commit.link[0]] + 1'b1;
      end
      if (commit_kept) begin
        chain_valid_q[room] <= 1'b1;
        chain_head_q[room]  <= commit_head;
        chain_pages_q[room] <= commit.pages;
        chain_beats_q[room] <= FRAG_BEATS_W'((7'(commit.words) + 7'd3) >> 2);
        chain_whole_q[room] <= !commit.err.dofl;
        chain_tag_q[room]   <= commit_tag;
      end

      if (free_start) begin
        free_valid_q        <= 1'b1;
        free_q.head         <= PAGE_W'(chain_head_q[pick]);
        free_q.pages        <= chain_pages_q[pick];
        chain_valid_q[pick] <= 1'b0;
      end else if (free_take) begin
        free_valid_q <= 1'b0;
      end

      if (cmd_start) begin
        cmd_valid_q         <= 1'b1;
        cmd_q.head          <= PAGE_W'(chain_head_q[pick]);
        cmd_q.beats         <= pick_beats;
        chain_valid_q[pick] <= 1'b0;
        reading_q           <= 1'b1;
        read_tag_q          <= chain_tag_q[pick];
        read_left_q         <= pick_beats;
        read_pages_q        <= chain_pages_q[pick];
      end else if (cmd_take) begin
        cmd_valid_q <= 1'b0;
      end

      // A read ends with the count of its beats, and the last flag is
      // checked against the count
      if (beat_take) begin
        read_left_q <= read_left_q - 1'b1;
        if (read_left_q == FRAG_BEATS_W'(1)) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Quiet state
  // ===========================================================================

  // With no fragment in a link, no commit owed, no drop or read under way and
  // a few cycles to settle, the free count plus the held chains is the page
  // count.
  logic        [$clog2(SettleCycles+1)-1:0] settle_q;
  logic                                     busy;
  logic                                     quiet;
  int unsigned                              held_pages;

  always_comb begin
    busy = free_valid_q || cmd_valid_q || reading_q || commit_valid;
    for (int k = 0; k < int'(Links); k++) begin
      busy |= in_frag_q[k] || entry_valid_q[k] || (commit_seq_q[k] != frag_seq_q[k]);
    end
    held_pages = 0;
    for (int e = 0; e < int'(Pages); e++) begin
      held_pages += chain_valid_q[e] ? 32'(chain_pages_q[e]) : 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (busy) begin
      settle_q <= '0;
    end else if (settle_q != SettleCycles) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign quiet   = !busy && (settle_q == SettleCycles);
  assign check_o = rst_ni && (commit_kept || beat_take || quiet);

  // ===========================================================================
  // Page accounts
  // ===========================================================================

  // Every page is free, in a chain that a link is writing, in the commit
  // register, held by the harness, being dropped or walked back to the free
  // list, or in a read not yet past its page. The writer, the chain walk and
  // the reader are seen through their own counters.
  logic        [Links-1:0]      writer_open;
  logic        [Links-1:0]      source_known;
  logic        [Links-1:0]      seq_agrees;
  logic        [Links-1:0]      writer_agrees;
  logic        [Links-1:0][3:0] taken_q;
  int unsigned                  writer_pages;
  int unsigned                  commit_pages;
  int unsigned                  drop_pages;
  int unsigned                  walk_pages;
  int unsigned                  cmd_pages;
  int unsigned                  reader_pages;
  int unsigned                  owned_pages;
  int unsigned                  free_parts;
  logic                         all_counted;
  logic                         free_list_agrees;
  logic                         units_agree;
  logic                         queue_agrees;
  logic                         stages_agree;
  logic                         idle;
  logic                         chains_nonempty;

  // Entries waiting for the writer, oldest first: the two-entry input stage,
  // then the source's own register
  logic        [Links-1:0][2:0] wait_valid;
  rx_entry_t   [Links-1:0][2:0] wait_entry;
  logic        [Links-1:0]      stage_take;
  rx_entry_t   [Links-1:0]      stage_head;

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      stage_take[k] = u_dut.u_write.stage_valid[k] && u_dut.u_write.stage_pop[k];
      stage_head[k] = u_dut.u_write.slot_q[k][u_dut.u_write.rd_ptr_q[k]];
      wait_valid[k] = '0;
      wait_entry[k] = '0;
      wait_valid[k][0] = (u_dut.u_write.count_q[k] != '0);
      wait_entry[k][0] = stage_head[k];
      wait_valid[k][1] = (u_dut.u_write.count_q[k] == 2'd2);
      wait_entry[k][1] = u_dut.u_write.slot_q[k][!u_dut.u_write.rd_ptr_q[k]];
      if (u_dut.u_write.count_q[k] == 2'd2) begin
        wait_valid[k][2] = entry_valid_q[k];
        wait_entry[k][2] = entry_q[k];
      end else if (u_dut.u_write.count_q[k] == 2'd1) begin
        wait_valid[k][1] = entry_valid_q[k];
        wait_entry[k][1] = entry_q[k];
      end else begin
        wait_valid[k][0] = entry_valid_q[k];
        wait_entry[k][0] = entry_q[k];
      end
    end
  end

  // Commits in the writer's queue, oldest first
  logic         [1:0] queued_valid;
  frag_commit_t [1:0] queued;

  assign queued_valid = {
    (u_dut.u_write.u_queue.count_q == 2'd2), (u_dut.u_write.u_queue.count_q != '0)
  };
  assign queued[0] = u_dut.u_write.u_queue.g_flops.mem_q[u_dut.u_write.u_queue.g_flops.rd_ptr_q];
  assign queued[1] = u_dut.u_write.u_queue.g_flops.mem_q[!u_dut.u_write.u_queue.g_flops.rd_ptr_q];

  // Data entries of the current fragment taken by the writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int k = 0; k < int'(Links); k++) begin
        if (stage_take[k] && !stage_head[k].tail) begin
          taken_q[k] <= (stage_head[k].first ? 4'd0 : taken_q[k]) + 1'b1;
        end
      end
    end
  end

  // A link that is not cut has a page for every four entries taken, and
  // its beat offset follows the entries
  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      writer_agrees[k] = !writer_open[k] ||
          (u_dut.u_write.cut_q[k] ?
           (32'(u_dut.u_write.pages_q[k]) <= (32'(taken_q[k]) + 3) >> 2) :
           ((32'(u_dut.u_write.pages_q[k]) == (32'(taken_q[k]) + 3) >> 2) &&
            (u_dut.u_write.offset_q[k] == taken_q[k][1:0])));
    end
  end

  always_comb begin
    writer_pages = 0;
    for (int k = 0; k < int'(Links); k++) begin
      int unsigned waiting_tails;
      int unsigned current_data;
      int unsigned open_data;
      logic        open_ended;
      logic        current_first;
      logic        order_ok;
      logic        last_tail;

      // The writer has a fragment open unless the next entry it takes starts
      // one
      writer_open[k] = wait_valid[k][0] ? !wait_entry[k][0].first : in_frag_q[k];

      // Entries waiting in order: no entry is both first and tail, a first
      // entry follows exactly a tail, and the latest one tells whether the
      // source is inside a fragment
      waiting_tails  = 0;
      current_data   = 0;
      current_first  = 1'b0;
      open_data      = 0;
      open_ended     = 1'b0;
      order_ok       = 1'b1;
      last_tail      = !in_frag_q[k];
      for (int i = 0; i < 3; i++) begin
        if (wait_valid[k][i]) begin
          order_ok &= !(wait_entry[k][i].first && wait_entry[k][i].tail);
          if (i > 0) begin
            order_ok &= wait_valid[k][i-1] && (wait_entry[k][i].first == wait_entry[k][i-1].tail);
          end
          open_ended |= wait_entry[k][i].first || wait_entry[k][i].tail;
          open_data += open_ended ? 0 : 1;
          if (wait_entry[k][i].tail) begin
            waiting_tails += 1;
            current_data  = 0;
            current_first = 1'b0;
          end else begin
            current_data = wait_entry[k][i].first ? 1 : current_data + 1;
            current_first |= wait_entry[k][i].first;
          end
          last_tail = wait_entry[k][i].tail;
        end
      end

      // The source counts the data entries sent, the writer those taken
      source_known[k] = order_ok && (last_tail == !in_frag_q[k]) &&
          (!writer_open[k] || (32'(taken_q[k]) + open_data <= MaxDataEntries)) &&
          (!in_frag_q[k] || (current_first ? (32'(data_entries_q[k]) == current_data) :
           (32'(data_entries_q[k]) == 32'(taken_q[k]) + current_data)));
      // A fragment sent but not committed has its tail waiting or in the
      // commit queue, where a link has at most one commit
      seq_agrees[k] = (32'(12'(frag_seq_q[k] - commit_seq_q[k])) ==
          waiting_tails + 32'(u_dut.u_write.pending_q[k]));
      writer_pages += writer_open[k] ? 32'(u_dut.u_write.pages_q[k]) : 0;
    end
    commit_pages = 0;
    for (int i = 0; i < 2; i++) begin
      if (queued_valid[i]) begin
        commit_pages += 32'(queued[i].pages);
      end
    end
    drop_pages = free_valid_q ? 32'(free_q.pages) : 0;
    walk_pages = u_dut.u_free.walk_busy_q ? 32'(u_dut.u_free.walk_left_q) : 0;
    cmd_pages = cmd_valid_q ? (32'(cmd_q.beats) + 3) >> 2 : 0;
    reader_pages = u_dut.u_read.busy_q ?
        ((32'(u_dut.u_read.beats_q) + 3) >> 2) - (32'(u_dut.u_read.beat_q) >> 2) : 0;
    owned_pages  = 32'(free_pages) + writer_pages + commit_pages + held_pages + drop_pages +
        walk_pages + cmd_pages + reader_pages;
    free_parts   = Pages - 32'(u_dut.u_free.fresh_q) + 32'(u_dut.u_free.ring_count_q) +
        32'(u_dut.u_free.ring_read_q) + 32'(u_dut.u_free.ready_count_q);
    chains_nonempty = 1'b1;
    for (int e = 0; e < int'(Pages); e++) begin
      if (chain_valid_q[e] && ((chain_pages_q[e] == '0) || (32'(chain_pages_q[e]) > 4))) begin
        chains_nonempty = 1'b0;
      end
    end
  end

  assign all_counted = (owned_pages == Pages);
  assign free_list_agrees = (32'(free_pages) == free_parts) &&
      (32'(u_dut.u_free.fresh_q) <= Pages) && (32'(u_dut.u_free.ring_count_q) <= Pages) &&
      (u_dut.u_free.ready_count_q <= 2'd2);

  // The walk and the reader finish before the harness sees the end of a
  // drop or a read, and no chain is longer than four pages
  int unsigned reader_beats;
  logic        reader_agrees;

  assign reader_beats = (u_dut.u_read.busy_q ?
      32'(u_dut.u_read.beats_q) - 32'(u_dut.u_read.beat_q) : 0) +
      32'(u_dut.u_read.read_q) + 32'(u_dut.u_read.out_count);
  assign reader_agrees = (!u_dut.u_read.busy_q ||
      ((u_dut.u_read.beat_q < u_dut.u_read.beats_q) && (32'(u_dut.u_read.beats_q) <= 16))) &&
      (32'(u_dut.u_read.out_count) <= 4) &&
      (!reading_q ? ((reader_beats == 0) && !cmd_valid_q) :
       cmd_valid_q ? ((reader_beats == 0) && (read_left_q == cmd_q.beats)) :
       (reader_beats == 32'(read_left_q)));
  assign units_agree = (!u_dut.u_free.walk_busy_q || ((u_dut.u_free.walk_left_q != '0) &&
      (32'(u_dut.u_free.walk_left_q) + 32'(settle_q) <= 4))) && reader_agrees &&
      (!free_valid_q || (32'(free_q.pages) <= 4)) &&
      queue_agrees && stages_agree && (u_dut.active_q || idle);

  // The page buffer starts one cycle after reset, so until then nothing has
  // been sent
  assign idle = (entry_valid_q == '0) && (in_frag_q == '0) && (frag_seq_q == '0) &&
      (commit_seq_q == '0) && (chain_valid_q == '0) && !free_valid_q && !cmd_valid_q &&
      !reading_q && (taken_q == '0);

  // Each queued commit is a link's one pending commit, and the pointers of
  // the queue and the input stages follow their counts
  always_comb begin
    queue_agrees = (u_dut.u_write.u_queue.count_q <= 2'd2) &&
        (u_dut.u_write.u_queue.g_flops.wr_ptr_q ==
         (u_dut.u_write.u_queue.g_flops.rd_ptr_q ^ u_dut.u_write.u_queue.count_q[0])) &&
        (!queued_valid[1] || (queued[0].link != queued[1].link));
    for (int i = 0; i < 2; i++) begin
      queue_agrees &= !queued_valid[i] || ((32'(queued[i].pages) <= 4) && (32'(queued[i].link) < Links));
    end
    for (int k = 0; k < int'(Links); k++) begin
      queue_agrees &= u_dut.u_write.pending_q[k] ==
          ((queued_valid[0] && (32'(queued[0].link) == k)) ||
           (queued_valid[1] && (32'(queued[1].link) == k)));
    end
    stages_agree = 1'b1;
    for (int k = 0; k < int'(Links); k++) begin
      stages_agree &= (u_dut.u_write.count_q[k] <= 2'd2) &&
          (u_dut.u_write.data_ptr_q[k] == u_dut.u_write.rd_ptr_q[k]) &&
          (u_dut.u_write.wr_ptr_q[k] == (u_dut.u_write.rd_ptr_q[k] ^ u_dut.u_write.count_q[k][0]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic head_exclusive;
  logic within_count;
  logic count_balanced;
  logic beat_tagged;
  logic beat_last;

  // A new chain never starts on the head of a held one
  assign head_exclusive = !head_held;
  assign within_count   = 32'(free_pages) + held_pages <= Pages;
  assign count_balanced = 32'(free_pages) + held_pages == Pages;
  assign beat_tagged    = reading_q && !cmd_valid_q && (tag_t'(rd_beat.data) == read_tag_q);
  assign beat_last      = rd_beat.last == (read_left_q == FRAG_BEATS_W'(1));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  // The counts hold at every depth by the counts task, so the order task
  // leaves them out to keep the solver on the read order
  if (!OrderOnly) begin : g_counts
    f_within_count :
    assert property (@(posedge clk_i) init_q || !rst_ni || within_count);
    f_count_balanced :
    assert property (@(posedge clk_i) init_q || !rst_ni || !quiet || count_balanced);
    f_all_counted :
    assert property (@(posedge clk_i) init_q || !rst_ni || all_counted);
    f_room :
    assert property (@(posedge clk_i) init_q || !rst_ni || !commit_kept || room_valid);
    f_free_list_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || free_list_agrees);
    f_units_agree :
    assert property (@(posedge clk_i) init_q || !rst_ni || units_agree);
    f_source_known :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&source_known));
    f_seq_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&seq_agrees) && (settle_q <= SettleCycles));
    f_writer_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&writer_agrees));
    f_chains_nonempty :
    assert property (@(posedge clk_i) init_q || !rst_ni || chains_nonempty);
  end

  // Reach of the bounded proof: every page taken, and a chain read to its end
  c_pages_exhausted :
  cover property (@(posedge clk_i) !init_q && rst_ni && (free_pages == '0));
  c_chain_read :
  cover property (@(posedge clk_i) !init_q && rst_ni && beat_take && (read_left_q == FRAG_BEATS_W'(1)));

  if (!CountsOnly) begin : g_order
    f_head_exclusive :
    assert property (@(posedge clk_i) init_q || !rst_ni || !commit_kept || head_exclusive);
    f_beat_tagged :
    assert property (@(posedge clk_i) init_q || !rst_ni || !beat_take || beat_tagged);
    f_beat_last :
    assert property (@(posedge clk_i) init_q || !rst_ni || !beat_take || beat_last);
  end
`else
  a_head_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_kept |-> head_exclusive)
  else $error("lrb_fv_pages: chain committed on held head page %0d", commit_head);

  a_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) within_count)
  else
    $error("lrb_fv_pages: %0d free and %0d held pages exceed %0d", free_pages, held_pages, Pages);

  a_count_balanced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> count_balanced)
  else $error("lrb_fv_pages: quiet with %0d free and %0d held pages", free_pages, held_pages);

  a_beat_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> beat_tagged)
  else
    $error("lrb_fv_pages: beat tagged %04h in chain tagged %04h", rd_beat.data[15:0], read_tag_q);

  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> beat_last)
  else $error("lrb_fv_pages: last flag wrong with %0d beats left", read_left_q);

  a_all_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_counted)
  else $error("lrb_fv_pages: %0d pages accounted for, not %0d", owned_pages, Pages);

  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_kept |-> room_valid)
  else $error("lrb_fv_pages: chain committed with %0d chains held", Pages);

  a_free_list_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_list_agrees)
  else $error("lrb_fv_pages: free count %0d disagrees with the free list", free_pages);

  a_units_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) units_agree)
  else $error("lrb_fv_pages: chain walk or reader count out of range");

  a_source_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &source_known)
  else $error("lrb_fv_pages: fragment source state inconsistent");

  a_seq_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (&seq_agrees) && (settle_q <= SettleCycles))
  else $error("lrb_fv_pages: fragments sent and committed disagree");

  a_writer_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &writer_agrees)
  else $error("lrb_fv_pages: writer page count or offset disagrees with the entries taken");

  a_chains_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chains_nonempty)
  else $error("lrb_fv_pages: held chain without pages or over four pages");
`endif

endmodule
