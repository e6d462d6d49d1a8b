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
    localparam int unsigned IndexW = (CFG.pages > 1) ? $clog2(CFG.pages) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Link FIFOs
    input  logic   [CFG.links-1:0] entry_valid_i,
    output logic   [CFG.links-1:0] entry_ready_o,
    input  entry_t [CFG.links-1:0] entry_i,

    // Fragment commits
    output logic                    commit_valid_o,
    input  logic                    commit_ready_i,
    output commit_t                 commit_o,
    input  logic    [CFG.links-1:0] commit_block_i,

    // Free pages
    input  logic              alloc_avail_i,
    input  logic [IndexW-1:0] alloc_page_i,
    output logic              alloc_take_o,
    input  logic              none_free_i,
    input  logic              at_reserve_i,

    // Page reserve
    input logic [  SLOT_W:0] reserve_events_i,
    input logic              oldest_valid_i,
    input logic [L1ID_W-1:0] oldest_l1id_i,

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

  logic [Links-1:0][      IndexW-1:0] page_q;
  logic [Links-1:0][     OffsetW-1:0] offset_q;
  logic [Links-1:0][      IndexW-1:0] head_q;
  logic [Links-1:0][FRAG_PAGES_W-1:0] pages_q;
  logic [Links-1:0][      WCNT_W-1:0] words_q;
  logic [Links-1:0][      L1ID_W-1:0] l1id_q;
  logic [Links-1:0][      BCID_W-1:0] bcid_q;
  logic [Links-1:0]                   cut_q;
  logic [Links-1:0]                   window_q;
  logic [Links-1:0]                   stable_q;

  // ==========================================================================
  // Head entries
  // ==========================================================================

  logic [Links-1:0]                   head_valid;
  logic [Links-1:0]                   head_tail;
  logic [Links-1:0]                   head_first;
  logic [Links-1:0]                   head_data;
  logic [Links-1:0]                   head_cut;
  logic [Links-1:0]                   need_page;
  logic [Links-1:0][     OffsetW-1:0] head_bank;
  logic [Links-1:0]                   window_known;
  logic [Links-1:0]                   refuse;
  logic [Links-1:0]                   discard;
  logic [Links-1:0]                   grant_any;
  logic [Links-1:0]                   tail_take;
  logic                               no_page;
  logic                               restricted;

  assign no_page = none_free_i;
  assign restricted = at_reserve_i;

  for (genvar k = 0; k < Links; k++) begin : g_head
    assign head_valid[k] = entry_valid_i[k] && active_i;
    assign head_tail[k] = entry_i[k].tail;
    assign head_first[k] = entry_i[k].first;
    assign head_data[k] = head_valid[k] && !head_tail[k];
    // A first entry starts a fresh context, so the last cut does not apply.
    assign head_cut[k] = cut_q[k] && !head_first[k];
    assign head_bank[k] = head_first[k] ? '0 : offset_q[k];
    assign need_page[k] = head_data[k] && !head_cut[k] && (head_bank[k] == '0);

    // The window flag of a new first entry is ready one cycle after it
    // reaches the head.
    assign window_known[k] = !head_first[k] || stable_q[k];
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
        gnt_payload[b] = gnt_payload[b] | (entry_i[k].payload & {BEAT_W{bank_gnt[b][k]}});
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
  localparam int unsigned LowW = SLOT_W + 1;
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
        entry_i[k].l1id, oldest_high, oldest_high_next, oldest_l1id_i[LowW-1:0], reserve_events_i
    );
    assign held_in_window[k] = in_reserve(
        l1id_q[k], oldest_high, oldest_high_next, oldest_l1id_i[LowW-1:0], reserve_events_i
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cut_q[k]    <= 1'b0;
        stable_q[k] <= 1'b0;
        window_q[k] <= 1'b0;
      end else begin
        stable_q[k] <= head_valid[k] && !entry_ready_o[k];
        window_q[k] <= !oldest_valid_i ||
            ((head_valid[k] && head_first[k]) ? head_in_window[k] : held_in_window[k]);
        if (discard[k]) begin
          cut_q[k] <= 1'b1;
        end else if (bank_gnt[0][k] && head_first[k]) begin
          cut_q[k] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_data[k] && head_first[k] && entry_ready_o[k]) begin
        l1id_q[k]  <= entry_i[k].l1id;
        bcid_q[k]  <= entry_i[k].bcid;
        pages_q[k] <= '0;
        words_q[k] <= '0;
      end
      if (grant_any[k]) begin
        offset_q[k] <= head_bank[k] + 1'b1;
        words_q[k]  <= (head_first[k] ? '0 : words_q[k]) + WCNT_W'(entry_i[k].nwords);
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

  // A link's commit is not loaded in the cycle its previous one is taken,
  // so a block raised on that acceptance is seen in time.
  logic                         out_valid_q;
  logic     [     LinkIdxW-1:0] out_link_q;
  commit_t                      out_q;
  logic                         can_load;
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

  assign can_load = !out_valid_q || commit_ready_i;

  for (genvar k = 0; k < Links; k++) begin : g_tail
    assign tail_req[k] = head_valid[k] && head_tail[k] && !commit_block_i[k] &&
        !(out_valid_q && out_link_q == LinkIdxW'(k));
  end

  lrb_rr_arb #(
      .N(Links)
  ) u_tail_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tail_req),
      .take_i     (can_load),
      .gnt_o      (tail_gnt),
      .gnt_idx_o  (tail_idx),
      .gnt_valid_o(tail_valid)
  );

  assign load = can_load && tail_valid;
  assign tail_take = load ? tail_gnt : '0;

  // A fragment cut for want of pages has lost its status words.
  assign tail = rx_tail_t'(entry_i[tail_idx].payload[TailW-1:0]);
  assign cut = cut_q[tail_idx];
  assign status_err = cut ? '0 : tail.status0[STATUS0_ERR_W-1:0];
  assign status_lrs = !cut && tail.status1[STATUS1_LRS_BIT];

  always_comb begin
    commit_next                    = '0;
    commit_next.link[LinkIdxW-1:0] = tail_idx;
    commit_next.l1id               = l1id_q[tail_idx];
    commit_next.bcid               = bcid_q[tail_idx];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (can_load) begin
      out_valid_q <= tail_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q      <= commit_next;
      out_link_q <= tail_idx;
    end
  end

  assign commit_valid_o = out_valid_q;
  assign commit_o = out_q;

  assign entry_ready_o = grant_any | discard | tail_take;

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
    a_entry_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_i[k] && !entry_ready_o[k] |=> entry_valid_i[k] && $stable(
        entry_i[k]
    ))
    else $error("lrb_page_write: link %0d entry withdrawn or changed before ready", k);

    a_window_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid[k] && oldest_valid_i |->
        head_in_window[k] == ((entry_i[k].l1id - oldest_l1id_i) < L1ID_W'(reserve_events_i)))
    else $error("lrb_page_write: link %0d head window flag disagrees with the distance", k);

    a_window_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_valid_i && !$isunknown(
        l1id_q[k]
    ) |-> held_in_window[k] == ((l1id_q[k] - oldest_l1id_i) < L1ID_W'(reserve_events_i)))
    else $error("lrb_page_write: link %0d held window flag disagrees with the distance", k);

    a_nwords :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_data[k] |-> entry_i[k].nwords != '0 && entry_i[k].nwords <= 3'(WORDS_PER_BEAT))
    else $error("lrb_page_write: link %0d entry of %0d words", k, entry_i[k].nwords);
  end
`endif

endmodule
