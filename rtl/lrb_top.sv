// ============================================================================
// lrb_top.sv
// Region-of-interest builder and event dispatcher top
// ============================================================================

module lrb_top
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD
) (
    input logic clk_i,
    input logic rst_ni,

    // Chip count and index straps, reset value of the chip register
    input logic [CHIP_COUNT_W-1:0] chip_count_i,
    input logic [CHIP_INDEX_W-1:0] chip_index_i,

    // Level-1 links
    input  logic [CFG.links-1:0][WORD_W-1:0] link_data_i,
    input  logic [CFG.links-1:0]             link_ctrl_i,
    input  logic [CFG.links-1:0]             link_valid_i,
    output logic [CFG.links-1:0]             link_xoff_o,

    // Decisions from the nodes
    input  logic                  dec_in_tvalid_i,
    output logic                  dec_in_tready_o,
    input  logic [DEC_DATA_W-1:0] dec_in_tdata_i,

    // Decisions to the event builder
    output logic                  dec_out_tvalid_o,
    input  logic                  dec_out_tready_i,
    output logic [DEC_DATA_W-1:0] dec_out_tdata_o,

    // Records to the nodes
    output logic              rec_tvalid_o,
    input  logic              rec_tready_i,
    output logic [BEAT_W-1:0] rec_tdata_o,
    output logic [KEEP_W-1:0] rec_tkeep_o,
    output logic              rec_tlast_o,
    output logic [NODE_W-1:0] rec_tdest_o,

    // Monitor copies
    output logic              mon_tvalid_o,
    input  logic              mon_tready_i,
    output logic [BEAT_W-1:0] mon_tdata_o,
    output logic [KEEP_W-1:0] mon_tkeep_o,
    output logic              mon_tlast_o,

    // Data requests to the readout servers
    output logic                req_tvalid_o,
    input  logic                req_tready_i,
    output logic [  BEAT_W-1:0] req_tdata_o,
    output logic                req_tlast_o,
    output logic [SERVER_W-1:0] req_tdest_o,

    output logic busy_o,

    // APB4 registers
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned NODES = CFG.nodes;

  // ==========================================================================
  // Resets
  // ==========================================================================

  logic core_rst_n;
  logic dp_rst_n;
  logic dp_rst_req;
  logic dp_hold_rst;
  logic dp_active_q;

  lrb_rst_sync u_core_rst (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(1'b0),
      .rst_no    (core_rst_n)
  );

  // The datapath chain is held clear until the register chain has left
  // reset, so its first flop never sees rst_ni rise with a 1 at its input.
  // The registers therefore always leave reset first and HELD is loaded
  // before the datapath runs, whichever edge resolves rst_ni.
  assign dp_hold_rst = dp_rst_req || !core_rst_n;

  lrb_rst_sync u_dp_rst (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(dp_hold_rst),
      .rst_no    (dp_rst_n)
  );

  // Ports are gated until the datapath has left reset for one cycle
  always_ff @(posedge clk_i or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_active_q <= 1'b0;
    end else begin
      dp_active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  chip_t chip_strap;
  chip_t chip_eff;
  logic  held;

  assign chip_strap = '{count: chip_count_i, index: chip_index_i};

  rx_cfg_t                                 rx_cfg;
  logic          [  LINKS-1:0][WORD_W-1:0] src_id;
  logic          [  LINKS-1:0]             link_en;
  logic          [STAMP_W-1:0]             timeout;
  marks_t                                  marks;
  reserve_t                                reserve;
  dec_cfg_t                                dec_cfg;
  mon_sel_t                                mon_sel;
  node_cfg_t     [  NODES-1:0]             node_cfg;
  logic                                    revive_valid;
  logic          [ NODE_W-1:0]             revive_node;
  logic                                    quiesce;
  logic                                    rec_quiet;
  logic                                    dec_quiet;

  // Status and events into the registers
  logic          [   PAGE_W:0]             free_pages;
  logic          [   SLOT_W:0]             slots_used;
  logic          [ HANDLE_W:0]             dec_used;
  logic                                    credit_avail;
  node_stat_t    [  NODES-1:0]             node_stat;
  rx_evt_t       [  LINKS-1:0]             rx_evt;
  asm_evt_t      [  LINKS-1:0]             asm_evt;
  rec_evt_t                                rec_evt;
  rec_link_evt_t [  LINKS-1:0]             rec_link_evt;
  dec_evt_t                                dec_evt;
  logic                                    busy;

  // Reports to the error log and node counters
  rx_rpt_t       [  LINKS-1:0]             rx_rpt;
  asm_rpt_t                                asm_rpt;
  rec_rpt_t                                rec_rpt;
  dec_rpt_t                                dec_rpt;
  node_dead_t                              node_dead;
  logic                                    credit_ret_valid;
  logic          [ NODE_W-1:0]             credit_ret_node;
  logic                                    credit_ret_miss;

  logic                                    req_quiet;

  // Register window of the request builder
  logic                                    robreq_win_valid;
  win_req_t                                robreq_win;
  logic                                    robreq_win_rsp_valid;
  win_rsp_t                                robreq_win_rsp;

  lrb_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk_i                 (clk_i),
      .rst_ni                (core_rst_n),
      .dp_rst_ni             (dp_rst_n),
      .chip_strap_i          (chip_strap),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .rx_cfg_o              (rx_cfg),
      .src_id_o              (src_id),
      .link_en_o             (link_en),
      .timeout_o             (timeout),
      .marks_o               (marks),
      .reserve_o             (reserve),
      .dec_cfg_o             (dec_cfg),
      .mon_sel_o             (mon_sel),
      .chip_eff_o            (chip_eff),
      .held_o                (held),
      .node_cfg_o            (node_cfg),
      .revive_valid_o        (revive_valid),
      .revive_node_o         (revive_node),
      .robreq_win_valid_o    (robreq_win_valid),
      .robreq_win_o          (robreq_win),
      .robreq_win_rsp_valid_i(robreq_win_rsp_valid),
      .robreq_win_rsp_i      (robreq_win_rsp),
      .quiesce_o             (quiesce),
      .rec_quiet_i           (rec_quiet & req_quiet),
      .dec_quiet_i           (dec_quiet),
      .dp_rst_req_o          (dp_rst_req),
      .dp_active_i           (dp_active_q),
      .free_pages_i          (free_pages),
      .slots_used_i          (slots_used),
      .dec_used_i            (dec_used),
      .busy_i                (busy),
      .node_stat_i           (node_stat),
      .rx_evt_i              (rx_evt),
      .asm_evt_i             (asm_evt),
      .rec_evt_i             (rec_evt),
      .rec_link_evt_i        (rec_link_evt),
      .dec_evt_i             (dec_evt),
      .rx_rpt_i              (rx_rpt),
      .asm_rpt_i             (asm_rpt),
      .rec_rpt_i             (rec_rpt),
      .dec_rpt_i             (dec_rpt),
      .node_dead_i           (node_dead),
      .credit_ret_valid_i    (credit_ret_valid),
      .credit_ret_node_i     (credit_ret_node),
      .credit_ret_miss_i     (credit_ret_miss)
  );

  // ==========================================================================
  // Link receivers
  // ==========================================================================

  logic      [LINKS-1:0] skid_xoff;
  logic      [LINKS-1:0] entry_valid;
  logic      [LINKS-1:0] entry_ready;
  rx_entry_t [LINKS-1:0] entry;

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    lrb_link_rx #(
        .CFG    (CFG),
        .entry_t(rx_entry_t)
    ) u_link_rx (
        .clk_i        (clk_i),
        .rst_ni       (dp_rst_n),
        .chip_i       (chip_eff),
        .link_data_i  (link_data_i[k]),
        .link_ctrl_i  (link_ctrl_i[k]),
        .link_valid_i (link_valid_i[k] & dp_active_q & ~held),
        .cfg_i        (rx_cfg),
        .src_id_i     (src_id[k]),
        .link_en_i    (link_en[k]),
        .skid_xoff_o  (skid_xoff[k]),
        .entry_valid_o(entry_valid[k]),
        .entry_ready_i(entry_ready[k]),
        .entry_o      (entry[k]),
        .evt_o        (rx_evt[k]),
        .rpt_o        (rx_rpt[k])
    );
  end

  // ==========================================================================
  // Page store
  // ==========================================================================

  logic                      commit_valid;
  logic                      commit_ready;
  frag_commit_t              commit;
  logic                      chain_free_valid;
  logic                      chain_free_ready;
  chain_t                    chain_free;
  logic                      rd_cmd_valid;
  logic                      rd_cmd_ready;
  rd_cmd_t                   rd_cmd;
  logic                      rd_valid;
  logic                      rd_ready;
  rd_beat_t                  rd_beat;
  logic         [L1ID_W-1:0] oldest_l1id;
  logic                      oldest_valid;
  logic         [ LINKS-1:0] commit_block;
  logic         [ LINKS-1:0] commit_wait;
  logic         [ LINKS-1:0] hold_due;

  lrb_page_buf #(
      .CFG     (CFG),
      .entry_t (rx_entry_t),
      .commit_t(frag_commit_t),
      .chain_t (chain_t),
      .cmd_t   (rd_cmd_t),
      .beat_t  (rd_beat_t)
  ) u_page_buf (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .chip_i        (chip_eff),
      .entry_valid_i (entry_valid),
      .entry_ready_o (entry_ready),
      .entry_i       (entry),
      .commit_valid_o(commit_valid),
      .commit_ready_i(commit_ready),
      .commit_o      (commit),
      .commit_block_i(commit_block),
      .commit_wait_o (commit_wait),
      .hold_due_i    (hold_due),
      .free_valid_i  (chain_free_valid),
      .free_ready_o  (chain_free_ready),
      .free_i        (chain_free),
      .rd_cmd_valid_i(rd_cmd_valid),
      .rd_cmd_ready_o(rd_cmd_ready),
      .rd_cmd_i      (rd_cmd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_beat_o     (rd_beat),
      .reserve_i     (reserve),
      .oldest_valid_i(oldest_valid),
      .oldest_l1id_i (oldest_l1id),
      .free_pages_o  (free_pages)
  );

  // ==========================================================================
  // Event assembly and timeouts
  // ==========================================================================

  logic                 open_valid;
  logic    [SLOT_W-1:0] open_slot;
  logic    [ SLOTS-1:0] slot_open;
  logic    [ SLOTS-1:0] slot_cover;
  logic                 tclose_valid;
  logic                 tclose_ready;
  tclose_t              tclose;
  logic                 close_valid;
  logic                 close_ready;
  close_t               close_entry;
  logic                 desc_rd;
  logic    [SLOT_W-1:0] desc_slot;
  desc_t   [ LINKS-1:0] desc;
  logic                 release_valid;
  logic                 release_ready;
  logic    [SLOT_W-1:0] release_slot;
  logic    [SLOT_W-1:0] oldest_slot;

  lrb_assemble #(
      .CFG     (CFG),
      .commit_t(frag_commit_t),
      .chain_t (chain_t),
      .tclose_t(tclose_t),
      .close_t (close_t),
      .desc_t  (desc_t),
      .rpt_t   (asm_rpt_t)
  ) u_assemble (
      .clk_i          (clk_i),
      .rst_ni         (dp_rst_n),
      .chip_i         (chip_eff),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit),
      .commit_block_o (commit_block),
      .hold_due_o     (hold_due),
      .commit_wait_i  (commit_wait),
      .free_valid_o   (chain_free_valid),
      .free_ready_i   (chain_free_ready),
      .free_o         (chain_free),
      .tclose_valid_i (tclose_valid),
      .tclose_ready_o (tclose_ready),
      .tclose_i       (tclose),
      .open_valid_o   (open_valid),
      .open_slot_o    (open_slot),
      .slot_open_o    (slot_open),
      .slot_cover_o   (slot_cover),
      .oldest_valid_o (oldest_valid),
      .oldest_slot_o  (oldest_slot),
      .oldest_l1id_o  (oldest_l1id),
      .close_valid_o  (close_valid),
      .close_ready_i  (close_ready),
      .close_o        (close_entry),
      .desc_rd_i      (desc_rd),
      .desc_slot_i    (desc_slot),
      .desc_o         (desc),
      .release_valid_i(release_valid),
      .release_ready_o(release_ready),
      .release_slot_i (release_slot),
      .link_en_i      (link_en),
      .timeout_i      (timeout),
      .slots_used_o   (slots_used),
      .evt_o          (asm_evt),
      .rpt_o          (asm_rpt)
  );

  lrb_timeout #(
      .CFG     (CFG),
      .tclose_t(tclose_t)
  ) u_timeout (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .timeout_i     (timeout),
      .open_valid_i  (open_valid),
      .open_slot_i   (open_slot),
      .slot_open_i   (slot_open),
      .slot_cover_i  (slot_cover),
      .oldest_valid_i(oldest_valid),
      .oldest_slot_i (oldest_slot),
      .tclose_valid_o(tclose_valid),
      .tclose_ready_i(tclose_ready),
      .tclose_o      (tclose)
  );

  // ==========================================================================
  // Record builder
  // ==========================================================================

  logic                    grant_valid;
  logic                    grant_ready;
  logic       [NODE_W-1:0] grant_node;
  logic                    alloc_valid;
  logic                    alloc_ready;
  alloc_req_t              alloc_req;
  alloc_rsp_t              alloc_rsp;
  logic                    notice_valid;
  logic                    notice_ready;
  notice_t                 notice;
  logic                    side_valid;
  roi_side_t               side;
  logic                    rec_tvalid;
  logic                    mon_tvalid;
  logic                    robreq_ready;

  lrb_record #(
      .CFG        (CFG),
      .close_t    (close_t),
      .desc_t     (desc_t),
      .cmd_t      (rd_cmd_t),
      .beat_t     (rd_beat_t),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t),
      .notice_t   (notice_t),
      .side_t     (roi_side_t)
  ) u_record (
      .clk_i          (clk_i),
      .rst_ni         (dp_rst_n),
      .close_valid_i  (close_valid),
      .close_ready_o  (close_ready),
      .close_i        (close_entry),
      .desc_rd_o      (desc_rd),
      .desc_slot_o    (desc_slot),
      .desc_i         (desc),
      .release_valid_o(release_valid),
      .release_ready_i(release_ready),
      .release_slot_o (release_slot),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready),
      .rd_cmd_o       (rd_cmd),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_beat_i      (rd_beat),
      .grant_valid_i  (grant_valid),
      .grant_ready_o  (grant_ready),
      .grant_node_i   (grant_node),
      .alloc_valid_o  (alloc_valid),
      .alloc_ready_i  (alloc_ready),
      .alloc_req_o    (alloc_req),
      .alloc_rsp_i    (alloc_rsp),
      .notice_valid_i (notice_valid),
      .notice_ready_o (notice_ready),
      .notice_i       (notice),
      .epoch_i        (dec_cfg.epoch),
      .mon_sel_i      (mon_sel),
      .quiesce_i      (quiesce),
      .quiet_o        (rec_quiet),
      .rec_tvalid_o   (rec_tvalid),
      .rec_tready_i   (rec_tready_i & robreq_ready),
      .rec_tdata_o    (rec_tdata_o),
      .rec_tkeep_o    (rec_tkeep_o),
      .rec_tlast_o    (rec_tlast_o),
      .rec_tdest_o    (rec_tdest_o),
      .mon_tvalid_o   (mon_tvalid),
      .mon_tready_i   (mon_tready_i),
      .mon_tdata_o    (mon_tdata_o),
      .mon_tkeep_o    (mon_tkeep_o),
      .mon_tlast_o    (mon_tlast_o),
      .side_valid_o   (side_valid),
      .side_o         (side),
      .evt_o          (rec_evt),
      .link_evt_o     (rec_link_evt),
      .rpt_o          (rec_rpt)
  );

  assign rec_tvalid_o = rec_tvalid & dp_active_q & robreq_ready;
  assign mon_tvalid_o = mon_tvalid & dp_active_q;

  // ==========================================================================
  // Dispatch and decisions
  // ==========================================================================

  logic                  reassign_req;
  logic                  reassign_ready;
  logic                  reassign_best_valid;
  logic [    NODE_W-1:0] reassign_best;
  logic                  reassign_second_valid;
  logic [    NODE_W-1:0] reassign_second;
  logic                  move_valid;
  logic [    NODE_W-1:0] move_node;
  logic                  dec_in_valid;
  logic                  dec_in_ready;
  logic [DEC_DATA_W-1:0] dec_in_data;
  logic                  dec_out_tvalid;

  lrb_dispatch #(
      .CFG        (CFG),
      .node_cfg_t (node_cfg_t),
      .node_stat_t(node_stat_t)
  ) u_dispatch (
      .clk_i                  (clk_i),
      .rst_ni                 (dp_rst_n),
      .node_cfg_i             (node_cfg),
      .revive_valid_i         (revive_valid),
      .revive_node_i          (revive_node),
      .dead_misses_i          (dec_cfg.dead_misses),
      .grant_valid_o          (grant_valid),
      .grant_ready_i          (grant_ready),
      .grant_node_o           (grant_node),
      .credit_ret_valid_i     (credit_ret_valid),
      .credit_ret_node_i      (credit_ret_node),
      .credit_ret_miss_i      (credit_ret_miss),
      .reassign_req_i         (reassign_req),
      .reassign_ready_o       (reassign_ready),
      .reassign_best_valid_o  (reassign_best_valid),
      .reassign_best_o        (reassign_best),
      .reassign_second_valid_o(reassign_second_valid),
      .reassign_second_o      (reassign_second),
      .move_valid_i           (move_valid),
      .move_node_i            (move_node),
      .credit_avail_o         (credit_avail),
      .node_stat_o            (node_stat),
      .dead_o                 (node_dead)
  );

  // Decisions enter through a registered stage, so TREADY leaves a flop and
  // gives the sender the whole cycle.
  lrb_skid #(
      .data_t(logic [DEC_DATA_W-1:0])
  ) u_dec_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (dp_rst_n),
      .hold_i     (quiesce),
      .in_valid_i (dec_in_tvalid_i),
      .in_ready_o (dec_in_tready_o),
      .in_data_i  (dec_in_tdata_i),
      .out_valid_o(dec_in_valid),
      .out_ready_i(dec_in_ready),
      .out_data_o (dec_in_data)
  );

  lrb_decide #(
      .CFG        (CFG),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t),
      .dec_word_t (dec_word_t),
      .notice_t   (notice_t)
  ) u_decide (
      .clk_i                  (clk_i),
      .rst_ni                 (dp_rst_n),
      .cfg_i                  (dec_cfg),
      .alloc_valid_i          (alloc_valid),
      .alloc_ready_o          (alloc_ready),
      .alloc_req_i            (alloc_req),
      .alloc_rsp_o            (alloc_rsp),
      .dec_in_tvalid_i        (dec_in_valid),
      .dec_in_tready_o        (dec_in_ready),
      .dec_in_tdata_i         (dec_in_data),
      .dec_out_tvalid_o       (dec_out_tvalid),
      .dec_out_tready_i       (dec_out_tready_i),
      .dec_out_tdata_o        (dec_out_tdata_o),
      .credit_ret_valid_o     (credit_ret_valid),
      .credit_ret_node_o      (credit_ret_node),
      .credit_ret_miss_o      (credit_ret_miss),
      .reassign_req_o         (reassign_req),
      .reassign_ready_i       (reassign_ready),
      .reassign_best_valid_i  (reassign_best_valid),
      .reassign_best_i        (reassign_best),
      .reassign_second_valid_i(reassign_second_valid),
      .reassign_second_i      (reassign_second),
      .move_valid_o           (move_valid),
      .move_node_o            (move_node),
      .notice_valid_o         (notice_valid),
      .notice_ready_i         (notice_ready),
      .notice_o               (notice),
      .quiesce_i              (quiesce),
      .quiet_o                (dec_quiet),
      .used_o                 (dec_used),
      .evt_o                  (dec_evt),
      .rpt_o                  (dec_rpt)
  );

  assign dec_out_tvalid_o = dec_out_tvalid & dp_active_q;

  // ==========================================================================
  // Throttle
  // ==========================================================================

  logic [LINKS-1:0] link_xoff;

  lrb_throttle #(
      .CFG(CFG)
  ) u_throttle (
      .clk_i         (clk_i),
      .rst_ni        (dp_rst_n),
      .marks_i       (marks),
      .skid_xoff_i   (skid_xoff),
      .quiesce_i     (quiesce),
      .slots_used_i  (slots_used),
      .free_pages_i  (free_pages),
      .dec_used_i    (dec_used),
      .credit_avail_i(credit_avail),
      .link_xoff_o   (link_xoff),
      .busy_o        (busy)
  );

  // Every link is stopped and BUSY raised while HELD waits for RUN
  assign link_xoff_o = link_xoff | {LINKS{~dp_active_q | held}};
  assign busy_o      = busy | ~dp_active_q | held;

  // ==========================================================================
  // Data requests
  // ==========================================================================

  if (CFG.robreq) begin : g_robreq
    logic req_tvalid;

    // The builder holds the record stream only after taking a beat, so the
    // record TVALID never falls while a beat is presented.
    lrb_robreq #(
        .CFG      (CFG),
        .side_t   (roi_side_t),
        .beat_t   (roi_beat_t),
        .req_t    (req_beat_t),
        .win_req_t(win_req_t),
        .win_rsp_t(win_rsp_t)
    ) u_robreq (
        .clk_i          (clk_i),
        .core_rst_ni    (core_rst_n),
        .dp_rst_ni      (dp_rst_n),
        .side_valid_i   (side_valid),
        .side_i         (side),
        .rec_data_i     (rec_tdata_o),
        .rec_ready_o    (robreq_ready),
        .quiesce_i      (quiesce),
        .quiet_o        (req_quiet),
        .req_tvalid_o   (req_tvalid),
        .req_tready_i   (req_tready_i),
        .req_tdata_o    (req_tdata_o),
        .req_tlast_o    (req_tlast_o),
        .req_tdest_o    (req_tdest_o),
        .win_valid_i    (robreq_win_valid),
        .win_i          (robreq_win),
        .win_rsp_valid_o(robreq_win_rsp_valid),
        .win_rsp_o      (robreq_win_rsp)
    );

    assign req_tvalid_o = req_tvalid & dp_active_q;

  end else begin : g_no_robreq

    // RoIB-D: the request stream stays idle
    assign robreq_ready = 1'b1;
    assign req_quiet    = 1'b1;
    assign req_tvalid_o = 1'b0;
    assign req_tdata_o  = '0;
    assign req_tlast_o  = 1'b0;
    assign req_tdest_o  = '0;

    // Window accesses complete with PSLVERR
    always_ff @(posedge clk_i or negedge core_rst_n) begin
      if (!core_rst_n) begin
        robreq_win_rsp_valid <= 1'b0;
      end else begin
        robreq_win_rsp_valid <= robreq_win_valid;
      end
    end

    assign robreq_win_rsp.rdata = '0;
    assign robreq_win_rsp.err   = 1'b1;

    /* verilator lint_off UNUSED */
    // Sideband and request ready are consumed by the request builder only
    logic unused_req;
    assign unused_req = req_tready_i ^ side_valid ^ (^side) ^ (^robreq_win);
    /* verilator lint_on UNUSED */

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The rules are those of AMBA AXI4-Stream and AMBA APB4. The datapath is
  // in reset while STATUS bit 1 reads one (dp_active_q low), which covers the
  // pin reset and the datapath reset of a flush. The pin reset is also checked
  // by its own cycles: the registers leave it two cycles after rst_ni rises,
  // and the datapath two cycles later. Reset checks start one edge into the
  // reset, because a simulation from random state sees the reset first at an
  // edge.
`ifndef SYNTHESIS
  logic quiet;
  logic apb_access;
  logic apb_done;
  logic rec_open_q;
  logic mon_open_q;
  logic req_open_q;
  logic dp_was_active_q;
  logic [7:0] controls;
  logic [KEEP_W+NODE_W:0] rec_fields;
  logic [KEEP_W:0] mon_fields;
  logic [SERVER_W:0] req_fields;
  logic controls_known;
  logic rec_known;
  logic mon_known;
  logic req_known;
  logic dec_known;

  assign quiet = !rec_tvalid_o && !mon_tvalid_o && !req_tvalid_o && !dec_out_tvalid_o &&
      !dec_in_tready_o && (link_xoff_o == '1) && busy_o;
  assign apb_access = psel_i && penable_i;
  assign apb_done = apb_access && pready_o;

  // Control outputs, and the fields that come with each TVALID
  assign controls = {
    busy_o,
    rec_tvalid_o,
    mon_tvalid_o,
    req_tvalid_o,
    dec_out_tvalid_o,
    dec_in_tready_o,
    pready_o,
    pslverr_o
  };
  assign rec_fields = {rec_tlast_o, rec_tkeep_o, rec_tdest_o};
  assign mon_fields = {mon_tlast_o, mon_tkeep_o};
  assign req_fields = {req_tlast_o, req_tdest_o};
  assign controls_known = !$isunknown(controls) && !$isunknown(link_xoff_o);
  assign rec_known = !rec_tvalid_o || !$isunknown(rec_fields);
  assign mon_known = !mon_tvalid_o || !$isunknown(mon_fields);
  assign req_known = !req_tvalid_o || !$isunknown(req_fields);
  assign dec_known = !dec_out_tvalid_o || !$isunknown(dec_out_tdata_o);

  // Packets open on each output, cut only by the pin reset, and the datapath
  // state of the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_open_q      <= 1'b0;
      mon_open_q      <= 1'b0;
      req_open_q      <= 1'b0;
      dp_was_active_q <= 1'b0;
    end else begin
      dp_was_active_q <= dp_active_q;
      if (rec_tvalid_o && rec_tready_i) rec_open_q <= !rec_tlast_o;
      if (mon_tvalid_o && mon_tready_i) mon_open_q <= !mon_tlast_o;
      if (req_tvalid_o && req_tready_i) req_open_q <= !req_tlast_o;
    end
  end

  // Reset
  a_pin_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> quiet ##1 quiet)
  else $error("lrb_top: port active in the pin reset or the two cycles after it");

  a_dp_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_active_q || quiet)
  else $error("lrb_top: port active while the datapath is in reset");

  a_registers_leave_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !core_rst_n |-> !dp_rst_n && !dp_active_q)
  else $error("lrb_top: datapath out of reset while the registers are in it");

  a_flush_packets_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dp_was_active_q && !dp_active_q) || !(rec_open_q || mon_open_q || req_open_q))
  else $error("lrb_top: datapath reset with a packet open");

  // Known outputs
  a_xoff_busy_known :
  assert property (@(posedge clk_i) !rst_ni |=> !$isunknown({link_xoff_o, busy_o}))
  else $error("lrb_top: XOFF or BUSY unknown in reset");

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      controls_known && rec_known && mon_known && req_known && dec_known)
  else $error("lrb_top: control output unknown");

  // Record stream
  a_rec_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && !rec_tready_i) |=> rec_tvalid_o)
  else $error("lrb_top: record TVALID dropped before TREADY");

  a_rec_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && !rec_tready_i) |=> $stable(
      {rec_tdata_o, rec_tkeep_o, rec_tlast_o, rec_tdest_o}
  ))
  else $error("lrb_top: record payload changed while stalled");

  // Monitor stream
  a_mon_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mon_tvalid_o && !mon_tready_i) |=> mon_tvalid_o)
  else $error("lrb_top: monitor TVALID dropped before TREADY");

  a_mon_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mon_tvalid_o && !mon_tready_i) |=> $stable(
      {mon_tdata_o, mon_tkeep_o, mon_tlast_o}
  ))
  else $error("lrb_top: monitor payload changed while stalled");

  // Request stream
  a_req_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_tvalid_o && !req_tready_i) |=> req_tvalid_o)
  else $error("lrb_top: request TVALID dropped before TREADY");

  a_req_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_tvalid_o && !req_tready_i) |=> $stable(
      {req_tdata_o, req_tlast_o, req_tdest_o}
  ))
  else $error("lrb_top: request payload changed while stalled");

  // Decision output
  a_dec_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_out_tvalid_o && !dec_out_tready_i) |=> dec_out_tvalid_o)
  else $error("lrb_top: decision TVALID dropped before TREADY");

  a_dec_out_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_out_tvalid_o && !dec_out_tready_i) |=> $stable(
      dec_out_tdata_o
  ))
  else $error("lrb_top: decision payload changed while stalled");

  // Decision input, driven by the nodes. These check the testbench, and the
  // ready side is in a_dp_reset_quiet.
  a_dec_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dec_in_tvalid_i)
  else $error("lrb_top: decision input TVALID high in the pin reset");

  a_dec_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_in_tvalid_i && !dec_in_tready_o) |=> dec_in_tvalid_i)
  else $error("lrb_top: decision input TVALID dropped before TREADY");

  a_dec_in_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dec_in_tvalid_i && !dec_in_tready_o) |=> $stable(
      dec_in_tdata_i
  ))
  else $error("lrb_top: decision input payload changed while stalled");

  // APB slave side
  a_apb_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pready_o || apb_access)
  else $error("lrb_top: PREADY outside an access phase");

  a_apb_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pslverr_o || apb_done)
  else $error("lrb_top: PSLVERR without PREADY");

  a_apb_read_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(apb_done && !pwrite_i && !pslverr_o) || !$isunknown(
      prdata_o
  ))
  else $error("lrb_top: read completed with unknown PRDATA");

  // APB master side, checks of the testbench
  a_apb_enable_in_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !penable_i || psel_i)
  else $error("lrb_top: PENABLE without PSEL");

  a_apb_setup_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$rose(psel_i) || !penable_i)
  else $error("lrb_top: transfer started without a setup phase");

  a_apb_access_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !apb_done) |=> (psel_i && penable_i))
  else $error("lrb_top: transfer left before PREADY");

  a_apb_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (psel_i && !apb_done) |=> $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i}
  ))
  else $error("lrb_top: APB request changed before PREADY");

  a_apb_enable_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_done |=> !penable_i)
  else $error("lrb_top: PENABLE held after the transfer ended");

  a_apb_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {psel_i, penable_i}
  ) && (!psel_i || !$isunknown(
      {paddr_i, pwrite_i}
  )))
  else $error("lrb_top: APB control unknown");
`endif

endmodule
