// ============================================================================
// lrb_page_write.sv
// Page writer and fragment commits
// ============================================================================

module lrb_page_write
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type entry_t = lrb_pkg::rx_entry_t,
    parameter type commit_t = lrb_pkg::frag_commit_t,
    localparam int unsigned IndexW = (CFG.pages > 1) ? $clog2(CFG.pages) : 1,
    localparam int unsigned ReserveW = SLOT_W + 1 + CHIP_INDEX_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Only the count is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input chip_t chip_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Link FIFOs
    input  logic   [CFG.links-1:0] entry_valid_i,
    output logic   [CFG.links-1:0] entry_ready_o,
    input  entry_t [CFG.links-1:0] entry_i,

    // Fragment commits
    output logic                    commit_valid_o,
    input  logic                    commit_ready_i,
    output commit_t                 commit_o,
    input  logic    [CFG.links-1:0] commit_block_i,
    output logic    [CFG.links-1:0] commit_wait_o,
    input  logic    [CFG.links-1:0] hold_due_i,

    // Free pages
    input  logic              alloc_avail_i,
    input  logic [IndexW-1:0] alloc_page_i,
    output logic              alloc_take_o,
    input  logic              none_free_i,
    input  logic              at_reserve_i,

    // Page reserve, in L1IDs
    input logic [ReserveW-1:0] reserve_span_i,
    input logic                oldest_valid_i,
    input logic [  L1ID_W-1:0] oldest_l1id_i,

    // Bank and next-pointer writes, registered
    output logic [BEATS_PER_PAGE-1:0]             bank_we_o,
    output logic [BEATS_PER_PAGE-1:0][IndexW-1:0] bank_waddr_o,
    output logic [BEATS_PER_PAGE-1:0][BEAT_W-1:0] bank_wdata_o,
    output logic                                  next_we_o,
    output logic [        IndexW-1:0]             next_waddr_o,
    output logic [        IndexW-1:0]             next_wdata_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned LinkIdxW = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned Banks = BEATS_PER_PAGE;
  localparam int unsigned OffsetW = $clog2(BEATS_PER_PAGE);
  localparam int unsigned TailW = $bits(rx_tail_t);

  // ==========================================================================
  // Per-link context
  // ==========================================================================

  logic   [Links-1:0][      IndexW-1:0] page_q;
  logic   [Links-1:0][     OffsetW-1:0] offset_q;
  logic   [Links-1:0][      IndexW-1:0] head_q;
  logic   [Links-1:0][FRAG_PAGES_W-1:0] pages_q;
  logic   [Links-1:0][      WCNT_W-1:0] words_q;
  logic   [Links-1:0][      L1ID_W-1:0] l1id_q;
  logic   [Links-1:0][      BCID_W-1:0] bcid_q;
  own_t   [Links-1:0]                   own_q;
  logic   [Links-1:0]                   cut_q;
  logic   [Links-1:0]                   window_q;
  logic   [Links-1:0]                   stable_q;

  // ==========================================================================
  // Input stages
  // ==========================================================================

  // Each link FIFO hands its entries to a two-entry stage here. The stage's
  // ready comes from its registered count, so the arbitration below pops only
  // these stages and never reaches the receivers' FIFO counts. Entries stay in
  // their slots and a pop only moves the read pointer. The pointer has two
  // copies, one for the head flags that the arbiters read and one for the
  // payload, so the wide select stays off the arbitration.
  logic   [Links-1:0]                   stage_valid;
  logic   [Links-1:0]                   stage_pop;
  logic   [Links-1:0]                   stage_first;
  logic   [Links-1:0]                   stage_tail;
  entry_t [Links-1:0]                   stage_entry;
  entry_t [Links-1:0][             1:0] slot_q;
  logic   [Links-1:0][             1:0] count_q;
  logic   [Links-1:0]                   wr_ptr_q;
  logic   [Links-1:0]                   rd_ptr_q;
  logic   [Links-1:0]                   data_ptr_q;

  for (genvar k = 0; k < Links; k++) begin : g_stage
    logic push;
    logic pop;

    assign entry_ready_o[k] = active_i && !count_q[k][1];
    assign push = entry_valid_i[k] && entry_ready_o[k];
    assign pop = stage_valid[k] && stage_pop[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k]    <= '0;
        wr_ptr_q[k]   <= 1'b0;
        rd_ptr_q[k]   <= 1'b0;
        data_ptr_q[k] <= 1'b0;
      end else begin
        count_q[k] <= count_q[k] + 2'(push) - 2'(pop);
        if (push) begin
          wr_ptr_q[k] <= !wr_ptr_q[k];
        end
        if (pop) begin
          rd_ptr_q[k]   <= !rd_ptr_q[k];
          data_ptr_q[k] <= !data_ptr_q[k];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        slot_q[k][wr_ptr_q[k]] <= entry_i[k];
      end
    end

    assign stage_valid[k] = (count_q[k] != '0);
    assign stage_first[k] = slot_q[k][rd_ptr_q[k]].first;
    assign stage_tail[k]  = slot_q[k][rd_ptr_q[k]].tail;
    assign stage_entry[k] = slot_q[k][data_ptr_q[k]];
  end

  // ==========================================================================
  // Head entries
  // ==========================================================================

  logic [Links-1:0]              head_valid;
  logic [Links-1:0]              head_tail;
  logic [Links-1:0]              head_first;
  logic [Links-1:0]              head_data;
  logic [Links-1:0]              head_cut;
  logic [Links-1:0]              need_page;
  logic [Links-1:0][OffsetW-1:0] head_bank;
  logic [Links-1:0]              window_known;
  logic [Links-1:0]              refuse;
  logic [Links-1:0]              discard;
  logic [Links-1:0]              grant_any;
  logic [Links-1:0]              tail_take;
  logic                          no_page;
  logic                          restricted;
  logic [Links-1:0]              next_present;
  logic [Links-1:0]              next_owner;
  logic [Links-1:0]              owner_seen_q;
  logic [Links-1:0]              held_owner;
  logic                          single_chip;

  // With one chip every fragment is this chip's, and nothing waits for it.
  assign single_chip = (chip_i.count == CHIP_COUNT_W'(1));

  assign no_page = none_free_i;
  assign restricted = at_reserve_i;

  for (genvar k = 0; k < Links; k++) begin : g_head
    assign head_valid[k] = stage_valid[k] && active_i;
    assign head_tail[k] = stage_tail[k];
    assign head_first[k] = stage_first[k];
    assign head_data[k] = head_valid[k] && !head_tail[k];
    // A first entry starts a fresh context, so the last cut does not apply.
    assign head_cut[k] = cut_q[k] && !head_first[k];
    assign head_bank[k] = head_first[k] ? '0 : offset_q[k];
    assign need_page[k] = head_data[k] && !head_cut[k] && (head_bank[k] == '0);

    // The ownership of a fragment comes with its second entry, which waits
    // behind the first in the stage. The window flag of a new first entry is
    // ready one cycle after both are in, or after the first reaches the head
    // when every L1ID is this chip's.
    assign next_present[k] = count_q[k][1];
    assign next_owner[k] = single_chip || slot_q[k][!rd_ptr_q[k]].own.owner;
    assign held_owner[k] = single_chip || own_q[k].owner;
    assign window_known[k] = !head_first[k] || (stable_q[k] && owner_seen_q[k]);
    assign refuse[k] = need_page[k] && (no_page || (restricted && window_known[k] && !window_q[k]));
    assign discard[k] = (head_data[k] && head_cut[k]) || refuse[k];
  end

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================

  // Bank b takes beat b of a page. A beat for bank 0 opens a page, so only
  // one page is handed out per cycle.
  logic [Banks-1:0][   Links-1:0] bank_req;
  logic [Banks-1:0][   Links-1:0] bank_gnt;
  logic [Banks-1:0]               bank_valid;

  // The grants are used one-hot. Only an assertion reads an index.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Banks-1:0][LinkIdxW-1:0] bank_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar k = 0; k < Links; k++) begin : g_req
      if (b == 0) begin : g_open
        assign bank_req[b][k] = need_page[k] && !refuse[k] && alloc_avail_i &&
            (!restricted || (window_known[k] && window_q[k]));
      end else begin : g_cont
        assign bank_req[b][k] = head_data[k] && !head_cut[k] && (head_bank[k] == OffsetW'(b));
      end
    end

    lrb_rr_arb #(
        .N(Links)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_req[b]),
        .take_i     (1'b1),
        .gnt_o      (bank_gnt[b]),
        .gnt_idx_o  (bank_idx[b]),
        .gnt_valid_o(bank_valid[b])
    );
  end

  assign alloc_take_o = bank_valid[0];

  always_comb begin
    grant_any = '0;
    for (int b = 0; b < int'(Banks); b++) begin
      grant_any = grant_any | bank_gnt[b];
    end
  end

  // ==========================================================================
  // Bank and next-pointer writes
  // ==========================================================================

  // The granted link is selected by AND-OR over the one-hot grants, which
  // keeps the grant encode and the index decode off the arbitration path.
  logic [Banks-1:0][IndexW-1:0] gnt_page;
  logic [Banks-1:0][BEAT_W-1:0] gnt_payload;
  logic                         gnt_continues;

  always_comb begin
    gnt_page      = '0;
    gnt_payload   = '0;
    gnt_continues = 1'b0;
    for (int b = 0; b < int'(Banks); b++) begin
      for (int k = 0; k < int'(Links); k++) begin
        gnt_page[b]    = gnt_page[b] | (page_q[k] & {IndexW{bank_gnt[b][k]}});
        gnt_payload[b] = gnt_payload[b] | (stage_entry[k].payload & {BEAT_W{bank_gnt[b][k]}});
      end
    end
    for (int k = 0; k < int'(Links); k++) begin
      gnt_continues = gnt_continues | (bank_gnt[0][k] && !head_first[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_o <= '0;
      next_we_o <= 1'b0;
    end else begin
      bank_we_o <= bank_valid;
      next_we_o <= gnt_continues;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < int'(Banks); b++) begin
      bank_waddr_o[b] <= (b == 0) ? alloc_page_i : gnt_page[b];
      bank_wdata_o[b] <= gnt_payload[b];
    end
    next_waddr_o <= gnt_page[0];
    next_wdata_o <= alloc_page_i;
  end

  // ==========================================================================
  // Context update
  // ==========================================================================

  // (L1ID - oldest) mod 2^32 is below the reserve events when its low bits
  // are below the events and its high bits are zero, that is when the high
  // L1ID bits equal those of the oldest, plus one after a low borrow. This
  // keeps a 32-bit subtract out of the path from the link FIFO.
  localparam int unsigned LowW = ReserveW;
  localparam int unsigned HighW = L1ID_W - LowW;

  logic [HighW-1:0] oldest_high;
  logic [HighW-1:0] oldest_high_next;

  assign oldest_high      = oldest_l1id_i[L1ID_W-1:LowW];
  assign oldest_high_next = oldest_high + 1'b1;

  function automatic logic in_reserve(logic [L1ID_W-1:0] l1id, logic [HighW-1:0] high_same,
                                      logic [HighW-1:0] high_borrow, logic [LowW-1:0] low_oldest,
                                      logic [LowW-1:0] events);
    logic [LowW:0] low;
    logic          high_zero;
    low = {1'b0, l1id[LowW-1:0]} - {1'b0, low_oldest};
    high_zero = low[LowW] ? (l1id[L1ID_W-1:LowW] == high_borrow) :
        (l1id[L1ID_W-1:LowW] == high_same);
    return high_zero && (low[LowW-1:0] < events);
  endfunction

  logic [Links-1:0] head_in_window;
  logic [Links-1:0] held_in_window;

  for (genvar k = 0; k < Links; k++) begin : g_ctx
    assign head_in_window[k] = in_reserve(
        stage_entry[k].l1id, oldest_high, oldest_high_next, oldest_l1id_i[LowW-1:0], reserve_span_i
    );
    assign held_in_window[k] = in_reserve(
        l1id_q[k], oldest_high, oldest_high_next, oldest_l1id_i[LowW-1:0], reserve_span_i
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cut_q[k]        <= 1'b0;
        stable_q[k]     <= 1'b0;
        owner_seen_q[k] <= 1'b0;
        window_q[k]     <= 1'b0;
      end else begin
        stable_q[k] <= head_valid[k] && !stage_pop[k];
        owner_seen_q[k] <= next_present[k] || single_chip;
        // A fragment of another chip is never in the window.
        window_q[k] <= !oldest_valid_i ||
            ((head_valid[k] && head_first[k]) ? head_in_window[k] && next_owner[k] :
                                                held_in_window[k] && held_owner[k]);
        if (discard[k]) begin
          cut_q[k] <= 1'b1;
        end else if (bank_gnt[0][k] && head_first[k]) begin
          cut_q[k] <= 1'b0;
        end
      end
    end

    // The context of a new fragment is loaded while its first entry waits at
    // the head, not on its grant, which keeps the grant off these enables.
    // The previous fragment's commit was formed when its tail left the head.
    always_ff @(posedge clk_i) begin
      // Ownership from the second entry, seen behind the first or at the head
      if (head_data[k] && head_first[k] && next_present[k]) begin
        own_q[k] <= slot_q[k][!rd_ptr_q[k]].own;
      end else if (head_data[k] && !head_first[k]) begin
        own_q[k] <= stage_entry[k].own;
      end
      if (head_data[k] && head_first[k]) begin
        l1id_q[k]  <= stage_entry[k].l1id;
        bcid_q[k]  <= stage_entry[k].bcid;
        pages_q[k] <= '0;
        words_q[k] <= '0;
      end
      if (grant_any[k]) begin
        offset_q[k] <= head_bank[k] + 1'b1;
        words_q[k]  <= (head_first[k] ? '0 : words_q[k]) + WCNT_W'(stage_entry[k].nwords);
      end
      if (bank_gnt[0][k]) begin
        page_q[k]  <= alloc_page_i;
        pages_q[k] <= head_first[k] ? FRAG_PAGES_W'(1) : pages_q[k] + 1'b1;
        if (head_first[k]) begin
          head_q[k] <= alloc_page_i;
        end
      end
    end
  end

  // ==========================================================================
  // Tail entries and commits
  // ==========================================================================

  // Commits wait in a two-entry queue. A tail is taken only while the queue
  // has room by its registered count, so the assembler's ready moves the queue
  // and nothing behind it. A link has at most one commit in the queue.
  //
  // A tail waits one cycle after its link's block clears, and while the
  // assembler offered a held fragment of that link in the cycle before. The
  // held fragment then goes ahead of the link's later fragments. The wait
  // flags mark every link whose tail may be taken or whose commit is queued,
  // and the assembler sends no held fragment of those links.
  logic     [        Links-1:0] block_seen_q;
  logic                         queue_room;
  logic     [              1:0] queue_count;
  logic     [        Links-1:0] pending_q;
  logic     [        Links-1:0] pending_set;
  logic     [        Links-1:0] pending_clear;
  logic     [        Links-1:0] tail_req;
  logic     [        Links-1:0] tail_gnt;
  logic     [     LinkIdxW-1:0] tail_idx;
  logic                         tail_valid;
  logic                         load;
  commit_t                      commit_next;
  logic     [STATUS0_ERR_W-1:0] status_err;
  logic                         status_lrs;
  logic                         cut;

  // The data count of the tail only serves the receiver's own count check.
  /* verilator lint_off UNUSEDSIGNAL */
  rx_tail_t                     tail;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < Links; k++) begin : g_tail
    assign tail_req[k] = head_valid[k] && head_tail[k] && !commit_block_i[k] && !block_seen_q[k] &&
        !hold_due_i[k] && !pending_q[k];
  end

  lrb_rr_arb #(
      .N(Links)
  ) u_tail_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tail_req),
      .take_i     (queue_room),
      .gnt_o      (tail_gnt),
      .gnt_idx_o  (tail_idx),
      .gnt_valid_o(tail_valid)
  );

  assign load = queue_room && tail_valid;
  assign tail_take = load ? tail_gnt : '0;

  // A fragment cut for want of pages has lost its status words.
  assign tail = rx_tail_t'(stage_entry[tail_idx].payload[TailW-1:0]);
  assign cut = cut_q[tail_idx];
  assign status_err = cut ? '0 : tail.status0[STATUS0_ERR_W-1:0];
  assign status_lrs = !cut && tail.status1[STATUS1_LRS_BIT];

  always_comb begin
    commit_next                    = '0;
    commit_next.link[LinkIdxW-1:0] = tail_idx;
    commit_next.l1id               = l1id_q[tail_idx];
    commit_next.bcid               = bcid_q[tail_idx];
    commit_next.own                = stage_entry[tail_idx].own;
    commit_next.ttype              = tail.ttype;
    commit_next.pages              = pages_q[tail_idx];
    if (pages_q[tail_idx] != '0) begin
      commit_next.head[IndexW-1:0] = head_q[tail_idx];
    end
    commit_next.words = words_q[tail_idx];
    commit_next.status_count = cut ? '0 : tail.status_count;
    commit_next.data_first = cut ? 1'b0 : tail.data_first;
    commit_next.check = tail.check;
    commit_next.err.bcmm = status_err[0];
    commit_next.err.evmm = status_err[1];
    commit_next.err.tout = status_err[2];
    commit_next.err.idte     = status_err[3] || tail.check.marker_err || tail.check.size_err ||
        tail.check.version_err || tail.check.src_id_err || tail.check.count_err ||
        tail.check.truncated || tail.check.garbage;
    commit_next.err.dofl = status_err[4] || tail.check.oversize || tail.check.fifo_ovf || cut;
    commit_next.err.lrs = status_lrs;
  end

  lrb_fifo #(
      .DEPTH (2),
      .data_t(commit_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load),
      .push_ready_o(queue_room),
      .push_data_i (commit_next),
      .pop_valid_o (commit_valid_o),
      .pop_ready_i (commit_ready_i),
      .pop_data_o  (commit_o),
      .count_o     (queue_count)
  );

  // Links with a commit in the queue
  always_comb begin
    pending_set   = tail_take;
    pending_clear = '0;
    if (commit_valid_o && commit_ready_i) begin
      pending_clear[commit_o.link[LinkIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      block_seen_q <= '0;
    end else begin
      pending_q    <= (pending_q & ~pending_clear) | pending_set;
      block_seen_q <= commit_block_i;
    end
  end

  for (genvar k = 0; k < Links; k++) begin : g_wait
    assign commit_wait_o[k] = pending_q[k] ||
        (stage_valid[k] && stage_tail[k] && !block_seen_q[k] && !hold_due_i[k]);
  end

  assign stage_pop = grant_any | discard | tail_take;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_commit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_o
  ))
  else $error("lrb_page_write: commit withdrawn or changed before ready");

  a_commit_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !commit_block_i[tail_idx])
  else $error("lrb_page_write: commit loaded for blocked link %0d", tail_idx);

  // Page writer's share of the commit-block invariant. The assembler checks
  // the invariant itself (a_commit_block), since the block is its state.
  a_commit_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_o |-> pending_q[commit_o.link[LinkIdxW-1:0]])
  else $error("lrb_page_write: commit of link %0d offered without its wait", commit_o.link);

  a_pending_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      pending_q
  ) == int'(queue_count))
  else
    $error(
        "lrb_page_write: %0d links pending, %0d commits queued", $countones(pending_q), queue_count
    );

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> commit_wait_o[tail_idx] && !pending_q[tail_idx])
  else $error("lrb_page_write: tail of link %0d taken without its wait flag", tail_idx);

  a_one_grant_per_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((bank_gnt[0] & bank_gnt[1]) | (bank_gnt[0] & bank_gnt[2]) | (bank_gnt[0] & bank_gnt[3]) |
       (bank_gnt[1] & bank_gnt[2]) | (bank_gnt[1] & bank_gnt[3]) | (bank_gnt[2] & bank_gnt[3])) ==
      '0)
  else $error("lrb_page_write: one link granted two banks");

  a_pop_single_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_any & discard) == '0 && (grant_any & tail_take) == '0 && (discard & tail_take) == '0)
  else $error("lrb_page_write: entry taken for two reasons");

  a_words_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && !cut |-> words_q[tail_idx] == tail.words)
  else
    $error(
        "lrb_page_write: link %0d wrote %0d words of %0d", tail_idx, words_q[tail_idx], tail.words
    );

  a_page_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_valid[0] |-> head_first[bank_idx[0]] || pages_q[bank_idx[0]] < FRAG_PAGES_W'(4))
  else $error("lrb_page_write: fragment past four pages");

  for (genvar k = 0; k < Links; k++) begin : g_link_checks
    a_stage_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[k] <= 2'd2 && rd_ptr_q[k] == data_ptr_q[k])
    else
      $error(
          "lrb_page_write: link %0d stage count %0d or pointer copies out of step", k, count_q[k]
      );

    a_stage_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_valid[k] && !stage_pop[k] |=> stage_valid[k] && $stable(
        stage_entry[k]
    ))
    else $error("lrb_page_write: link %0d stage head changed before it was taken", k);

    a_entry_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_i[k] && !entry_ready_o[k] |=> entry_valid_i[k] && $stable(
        entry_i[k]
    ))
    else $error("lrb_page_write: link %0d entry withdrawn or changed before ready", k);

    a_window_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid[k] && oldest_valid_i |->
        head_in_window[k] == ((stage_entry[k].l1id - oldest_l1id_i) < L1ID_W'(reserve_span_i)))
    else $error("lrb_page_write: link %0d head window flag disagrees with the distance", k);

    a_window_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_valid_i && !$isunknown(
        l1id_q[k]
    ) |-> held_in_window[k] == ((l1id_q[k] - oldest_l1id_i) < L1ID_W'(reserve_span_i)))
    else $error("lrb_page_write: link %0d held window flag disagrees with the distance", k);

    a_foreign_no_reserve :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_gnt[0][k] && restricted && oldest_valid_i |->
        (head_first[k] ? next_owner[k] : held_owner[k]))
    else $error("lrb_page_write: link %0d granted a reserve page for another chip", k);

    a_nwords :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_data[k] |-> stage_entry[k].nwords != '0 && stage_entry[k].nwords <= 3'(WORDS_PER_BEAT))
    else $error("lrb_page_write: link %0d entry of %0d words", k, stage_entry[k].nwords);
  end
`endif

endmodule
