// ============================================================================
// lrb_cov_top.sv
// Cover points of the test plan and the design review
// ============================================================================

module lrb_cov_top
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   dp_rst_ni,
    input logic       [CFG.links-1:0][WORD_W-1:0] link_data_i,
    input logic       [CFG.links-1:0]             link_ctrl_i,
    input logic       [CFG.links-1:0]             link_valid_i,
    input logic       [CFG.links-1:0]             link_en,
    input rx_cfg_t                                rx_cfg,
    input logic       [     PAGE_W:0]             free_pages,
    input logic       [     SLOT_W:0]             slots_used,
    input reserve_t                               reserve,
    input asm_rpt_t                               asm_rpt,
    input rec_rpt_t                               rec_rpt,
    input dec_rpt_t                               dec_rpt,
    input node_dead_t                             node_dead,
    input node_cfg_t  [CFG.nodes-1:0]             node_cfg,
    input node_stat_t [CFG.nodes-1:0]             node_stat,
    input logic                                   move_valid,
    input logic       [   NODE_W-1:0]             move_node,
    input logic                                   sweep_issue,
    input logic                                   sweep_lag_full,
    input logic                                   dec_in_valid,
    input logic       [CFG.links-1:0]             back_due,
    input logic                                   req_tvalid,
    input logic                                   req_tready
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;
  localparam int unsigned EMPTY_WORDS = FRAG_HDR_WORDS + FRAG_TRL_WORDS;

  // ==========================================================================
  // Fragment lengths on the link ports
  // ==========================================================================

  // Words are counted between the start and end control words, so an empty
  // fragment has EMPTY_WORDS and a maximum one FRAG_MAX_STORED.
  logic [LINKS-1:0] in_frag_q;
  logic [LINKS-1:0] after_empty_q;
  logic [LINKS-1:0] opened_after_empty_q;
  logic [LINKS-1:0] max_after_empty;
  logic [LINKS-1:0] masked_in_frag;
  logic [LINKS-1:0] link_en_q;
  logic [LINKS-1:0][7:0] words_q;

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    logic start_word;
    logic end_word;
    assign start_word = link_valid_i[k] && link_ctrl_i[k] && link_data_i[k] == rx_cfg.start_word;
    assign end_word = link_valid_i[k] && link_ctrl_i[k] && link_data_i[k] == rx_cfg.end_word;
    assign max_after_empty[k] = end_word && in_frag_q[k] && opened_after_empty_q[k] &&
        words_q[k] == 8'(FRAG_MAX_STORED);
    assign masked_in_frag[k] = in_frag_q[k] && link_en_q[k] && !link_en[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_frag_q[k]            <= 1'b0;
        after_empty_q[k]        <= 1'b0;
        opened_after_empty_q[k] <= 1'b0;
        words_q[k]              <= '0;
        link_en_q[k]            <= 1'b0;
      end else begin
        link_en_q[k] <= link_en[k];
        if (start_word) begin
          in_frag_q[k]            <= 1'b1;
          opened_after_empty_q[k] <= after_empty_q[k];
          after_empty_q[k]        <= 1'b0;
          words_q[k]              <= '0;
        end else if (end_word) begin
          in_frag_q[k]     <= 1'b0;
          after_empty_q[k] <= in_frag_q[k] && words_q[k] == 8'(EMPTY_WORDS);
        end else if (link_valid_i[k]) begin
          after_empty_q[k] <= 1'b0;
          if (in_frag_q[k] && words_q[k] != '1) words_q[k] <= words_q[k] + 8'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Events remembered across records
  // ==========================================================================

  logic              tout_seen_q;
  logic [L1ID_W-1:0] tout_l1id_q;
  logic              record_seen_q;
  logic [L1ID_W-1:0] record_l1id_q;
  logic [ NODES-1:0] dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tout_seen_q   <= 1'b0;
      tout_l1id_q   <= '0;
      record_seen_q <= 1'b0;
      record_l1id_q <= '0;
      dead_q        <= '0;
    end else begin
      if (rec_rpt.valid) begin
        record_seen_q <= 1'b1;
        record_l1id_q <= rec_rpt.l1id;
        if (rec_rpt.tout) begin
          tout_seen_q <= 1'b1;
          tout_l1id_q <= rec_rpt.l1id;
        end
      end
      if (node_dead.valid) dead_q[node_dead.node] <= 1'b1;
    end
  end


  // ==========================================================================
  // First fragments after a flush
  // ==========================================================================

  // A flush is a datapath reset while the reset pin is high. The first
  // fragment that each link has reported since then is kept with its L1ID.
  logic                         flushed_q;
  logic [LINKS-1:0]             first_seen_q;
  logic [LINKS-1:0]             first_placed_q;
  logic [LINKS-1:0][L1ID_W-1:0] first_l1id_q;
  logic                         first_distinct;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else if (!dp_rst_ni) begin
      flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      first_seen_q   <= '0;
      first_placed_q <= '0;
      first_l1id_q   <= '0;
    end else if (asm_rpt.valid && !first_seen_q[asm_rpt.link]) begin
      first_seen_q[asm_rpt.link]   <= 1'b1;
      first_placed_q[asm_rpt.link] <= asm_rpt.evt.frag;
      first_l1id_q[asm_rpt.link]   <= asm_rpt.l1id;
    end
  end

  always_comb begin
    first_distinct = 1'b1;
    for (int a = 0; a < LINKS; a++) begin
      for (int b = a + 1; b < LINKS; b++) begin
        if (first_l1id_q[a] == first_l1id_q[b]) first_distinct = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Fragments held behind their link's last L1ID
  // ==========================================================================

  logic [LINKS-1:0] back_due_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_due_seen_q <= '0;
    end else begin
      for (int k = 0; k < LINKS; k++) begin
        if (back_due[k]) begin
          back_due_seen_q[k] <= 1'b1;
        end else if (asm_rpt.valid && 32'(asm_rpt.link) == k) begin
          back_due_seen_q[k] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cover_late_after_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    asm_rpt.valid && asm_rpt.evt.late && tout_seen_q && asm_rpt.l1id == tout_l1id_q);

  cover_stale_from_dead_node :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dec_rpt.evt.stale && dead_q[dec_rpt.node]);

  cover_pages_out_all_slots_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    slots_used == (SLOT_W + 1)'(CFG.slots) && free_pages <= reserve.pages);

  cover_empty_then_max_fragment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |max_after_empty);

  cover_link_masked_in_fragment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |masked_in_frag);

  cover_l1id_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rec_rpt.valid && record_seen_q && record_l1id_q == '1 && rec_rpt.l1id == '0);

  // Design review cases

  cover_decision_flood :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_issue && sweep_lag_full && dec_in_valid);

  cover_vote_sixteen_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    flushed_q && (&first_seen_q) && (&first_placed_q) && first_distinct);

  cover_reassign_last_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    move_valid && node_cfg[move_node].enable &&
    node_stat[move_node].outstanding + 1'b1 == node_cfg[move_node].credit);

  cover_fragment_behind_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    asm_rpt.valid && asm_rpt.evt.window_drop && back_due_seen_q[asm_rpt.link]);

  // Server table write pending while a held request stream holds the walk
  if (CFG.robreq) begin : g_req
    cover_server_write_stalled :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_robreq.u_robreq.walk_hold && !g_robreq.u_robreq.walk_idle && req_tvalid && !req_tready);
  end

endmodule

bind lrb_top lrb_cov_top #(
    .CFG(CFG)
) u_cov (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dp_rst_ni     (dp_rst_n),
    .link_data_i   (link_data_i),
    .link_ctrl_i   (link_ctrl_i),
    .link_valid_i  (link_valid_i),
    .link_en       (link_en),
    .rx_cfg        (rx_cfg),
    .free_pages    (free_pages),
    .slots_used    (slots_used),
    .reserve       (reserve),
    .asm_rpt       (asm_rpt),
    .rec_rpt       (rec_rpt),
    .dec_rpt       (dec_rpt),
    .node_dead     (node_dead),
    .node_cfg      (node_cfg),
    .node_stat     (node_stat),
    .move_valid    (move_valid),
    .move_node     (move_node),
    .sweep_issue   (u_decide.u_sweep.sweep_issue_o),
    .sweep_lag_full(u_decide.u_sweep.lag_full),
    .dec_in_valid  (u_decide.u_sweep.dec_valid_i),
    .back_due      (u_assemble.u_seq.back_due),
    .req_tvalid    (req_tvalid_o),
    .req_tready    (req_tready_i)
);
