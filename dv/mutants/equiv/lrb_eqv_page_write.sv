// =============================================================================
// lrb_eqv_page_write.sv
// Page writer against its mutant copy
// =============================================================================

module lrb_eqv_page_write
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL,
    // Hold the ownership of a fragment's later entries to that of the entry before
    parameter bit SameOwner = 1'b1,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned IndexW = (CFG.pages > 1) ? $clog2(CFG.pages) : 1,
    localparam int unsigned ReserveW = SLOT_W + 1 + CHIP_INDEX_W
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     active_i,
    input chip_t                    chip_i,
    input logic      [   Links-1:0] entry_valid_i,
    input rx_entry_t [   Links-1:0] entry_i,
    input logic                     commit_ready_i,
    input logic      [   Links-1:0] commit_block_i,
    input logic      [   Links-1:0] hold_due_i,
    input logic                     alloc_avail_i,
    input logic      [  IndexW-1:0] alloc_page_i,
    input logic                     none_free_i,
    input logic                     at_reserve_i,
    input logic      [ReserveW-1:0] reserve_span_i,
    input logic                     oldest_valid_i,
    input logic      [  L1ID_W-1:0] oldest_l1id_i
);

  typedef struct packed {
    logic [Links-1:0]                      entry_ready;
    logic                                  commit_valid;
    frag_commit_t                          commit;
    logic [Links-1:0]                      commit_wait;
    logic                                  alloc_take;
    logic [BEATS_PER_PAGE-1:0]             bank_we;
    logic [BEATS_PER_PAGE-1:0][IndexW-1:0] bank_waddr;
    logic [BEATS_PER_PAGE-1:0][BEAT_W-1:0] bank_wdata;
    logic                                  next_we;
    logic [IndexW-1:0]                     next_waddr;
    logic [IndexW-1:0]                     next_wdata;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  // ===========================================================================
  // Both copies
  // ===========================================================================

  lrb_page_write #(
      .CFG(CFG)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_i),
      .chip_i        (chip_i),
      .entry_valid_i (entry_valid_i),
      .entry_ready_o (gold.entry_ready),
      .entry_i       (entry_i),
      .commit_valid_o(gold.commit_valid),
      .commit_ready_i(commit_ready_i),
      .commit_o      (gold.commit),
      .commit_block_i(commit_block_i),
      .commit_wait_o (gold.commit_wait),
      .hold_due_i    (hold_due_i),
      .alloc_avail_i (alloc_avail_i),
      .alloc_page_i  (alloc_page_i),
      .alloc_take_o  (gold.alloc_take),
      .none_free_i   (none_free_i),
      .at_reserve_i  (at_reserve_i),
      .reserve_span_i(reserve_span_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_l1id_i (oldest_l1id_i),
      .bank_we_o     (gold.bank_we),
      .bank_waddr_o  (gold.bank_waddr),
      .bank_wdata_o  (gold.bank_wdata),
      .next_we_o     (gold.next_we),
      .next_waddr_o  (gold.next_waddr),
      .next_wdata_o  (gold.next_wdata)
  );

  lrb_page_write_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_i),
      .chip_i        (chip_i),
      .entry_valid_i (entry_valid_i),
      .entry_ready_o (mutant.entry_ready),
      .entry_i       (entry_i),
      .commit_valid_o(mutant.commit_valid),
      .commit_ready_i(commit_ready_i),
      .commit_o      (mutant.commit),
      .commit_block_i(commit_block_i),
      .commit_wait_o (mutant.commit_wait),
      .hold_due_i    (hold_due_i),
      .alloc_avail_i (alloc_avail_i),
      .alloc_page_i  (alloc_page_i),
      .alloc_take_o  (mutant.alloc_take),
      .none_free_i   (none_free_i),
      .at_reserve_i  (at_reserve_i),
      .reserve_span_i(reserve_span_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_l1id_i (oldest_l1id_i),
      .bank_we_o     (mutant.bank_we),
      .bank_waddr_o  (mutant.bank_waddr),
      .bank_wdata_o  (mutant.bank_wdata),
      .next_we_o     (mutant.next_we),
      .next_waddr_o  (mutant.next_waddr),
      .next_wdata_o  (mutant.next_wdata)
  );

  // ===========================================================================
  // Start state
  // ===========================================================================

  // The registers without reset start equal in both copies but otherwise
  // free. Each copy with its own free start would differ in the first
  // cycles for reasons that have nothing to do with the fault.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
      assume (u_gold.slot_q == u_mutant.slot_q);
      assume (u_gold.own_q == u_mutant.own_q);
      assume (u_gold.l1id_q == u_mutant.l1id_q);
      assume (u_gold.bcid_q == u_mutant.bcid_q);
      assume (u_gold.pages_q == u_mutant.pages_q);
      assume (u_gold.words_q == u_mutant.words_q);
      assume (u_gold.offset_q == u_mutant.offset_q);
      assume (u_gold.page_q == u_mutant.page_q);
      assume (u_gold.head_q == u_mutant.head_q);
      assume (u_gold.u_queue.g_flops.mem_q == u_mutant.u_queue.g_flops.mem_q);
      assume (gold.bank_waddr == mutant.bank_waddr);
      assume (gold.bank_wdata == mutant.bank_wdata);
      assume (gold.next_waddr == mutant.next_waddr);
      assume (gold.next_wdata == mutant.next_wdata);
    end
  end

  // ===========================================================================
  // Link entries
  // ===========================================================================

  // A data entry only follows the first or another data entry of its own
  // fragment, while a tail may also come alone (a short fragment). The
  // receiver writes the ownership of its held L1ID into every entry after the
  // first, so the later entries of a fragment all carry the same value. The
  // first entry and a lone tail carry a free value.
  logic [Links-1:0] push;
  logic [Links-1:0] open_q;
  logic [Links-1:0] inside_q;
  own_t [Links-1:0] last_own_q;

  assign push = entry_valid_i & gold.entry_ready;

  for (genvar k = 0; k < Links; k++) begin : g_link
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[k]   <= 1'b0;
        inside_q[k] <= 1'b0;
      end else if (push[k]) begin
        open_q[k]   <= !entry_i[k].tail;
        inside_q[k] <= !entry_i[k].first && !entry_i[k].tail;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[k]) begin
        last_own_q[k] <= entry_i[k].own;
      end
    end

    always_comb begin
      if (rst_ni && push[k] && !entry_i[k].first && !entry_i[k].tail) begin
        assume (open_q[k]);
      end
    end

    if (SameOwner) begin : g_same
      always_comb begin
        if (rst_ni && push[k] && inside_q[k] && !entry_i[k].first) begin
          assume (entry_i[k].own == last_own_q[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    if (!start_q) begin
      assert (gold == mutant);
    end
  end

  // Page openings after the first entry that read the window flag
  for (genvar k = 0; k < Links; k++) begin : g_reach
    always_comb begin
      if (rst_ni && u_gold.need_page[k] && !u_gold.head_first[k] && u_gold.restricted) begin
        cover (u_gold.window_q[k]);
        cover (!u_gold.window_q[k]);
      end
    end
  end

endmodule
