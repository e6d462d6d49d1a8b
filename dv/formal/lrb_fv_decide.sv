// =============================================================================
// lrb_fv_decide.sv
// One forwarded decision per dispatched record
// =============================================================================

// One allocation, the K-th since reset, is followed through the port traffic.
// K is free in the proof, so every allocation is covered. Allocations carry
// their own index as L1ID, which makes an output word name its allocation.
module lrb_fv_decide
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL,
    localparam int unsigned StimWidth = 256
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 check_o
);

  localparam int unsigned Handles = CFG.handles;
  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned HandleBits = (Handles > 1) ? $clog2(Handles) : 1;
  localparam int unsigned NodeBits = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Gens = 2 ** GEN_W;

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [L1ID_W-1:0] l1id_t;

  // ===========================================================================
  // Configuration and tracked allocation
  // ===========================================================================

  // The epoch and K are taken while reset is asserted and held. Up to three
  // reassignments are allowed, so generations 4 to 7 are never reached and
  // can stand for old generations in stale decisions.
  logic     [EPOCH_W-1:0] epoch_q;
  l1id_t                  track_q;
  dec_cfg_t               dec_cfg;

  // Once the tracked allocation is answered a later one may be taken up, so
  // that random runs check many allocations between resets.
  logic                   rearm;
  l1id_t                  alloc_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q <= stim_i[1:0];
`ifdef FORMAL
      track_q <= stim_i[63:32];
`else
      track_q <= l1id_t'(stim_i[36:32]);
`endif
    end else if (rearm) begin
      track_q <= alloc_count_q + l1id_t'(stim_i[39:38]) + 1'b1;
    end
  end

  always_comb begin
    dec_cfg              = '0;
    dec_cfg.mode         = dec_mode_e'(stim_i[2]);
    dec_cfg.overdue      = 12'(stim_i[4:3] == 2'b11);
    dec_cfg.max_reassign = 4'(stim_i[6:5]);
    dec_cfg.dead_misses  = 8'(stim_i[8:7]);
    dec_cfg.epoch        = epoch_q;
  end

  // ===========================================================================
  // Allocations
  // ===========================================================================

  logic       alloc_ready;
  alloc_rsp_t alloc_rsp;
  logic       alloc_valid;
  alloc_req_t alloc_req;
  logic       alloc_take;

  // Allocation stops before the count wraps, so an L1ID names one allocation.
  assign alloc_valid    = stim_i[9] && (alloc_count_q != '1);
  assign alloc_req.l1id = alloc_count_q;
  assign alloc_req.node = node_t'(stim_i[10+:NodeBits]);
  assign alloc_take     = alloc_valid && alloc_ready;

  // ===========================================================================
  // Per-handle view for the decision source
  // ===========================================================================

  logic    notice_valid;
  logic    notice_ready;
  notice_t notice;
  logic    notice_take;

  assign notice_ready = stim_i[12];
  assign notice_take  = notice_valid && notice_ready;

  l1id_t [Handles-1:0] view_l1id_q;
  node_t [Handles-1:0] view_node_q;
  gen_t  [Handles-1:0] view_gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      view_l1id_q   <= '0;
      view_node_q   <= '0;
      view_gen_q    <= '0;
    end else begin
      if (alloc_take) begin
        alloc_count_q                                 <= alloc_count_q + 1'b1;
        view_l1id_q[alloc_rsp.handle[HandleBits-1:0]] <= alloc_req.l1id;
        view_node_q[alloc_rsp.handle[HandleBits-1:0]] <= alloc_req.node;
        view_gen_q[alloc_rsp.handle[HandleBits-1:0]]  <= '0;
      end
      if (notice_take && (notice.l1id == view_l1id_q[notice.handle[HandleBits-1:0]])) begin
        view_node_q[notice.handle[HandleBits-1:0]] <= notice.node;
        view_gen_q[notice.handle[HandleBits-1:0]]  <= notice.gen;
      end
    end
  end

  // ===========================================================================
  // Decision source
  // ===========================================================================

  // Fields are taken from the view of a handle and each may be spoiled, so
  // that matching, stale, duplicate and wrong-node decisions all occur. The
  // word is held while TVALID waits for TREADY.
  logic        dec_in_tready;
  logic        dec_in_valid_q;
  dec_word_t   dec_in_word_q;
  dec_word_t   offer;
  logic        dec_in_take;
  int unsigned pick;

  assign pick = int'(stim_i[16+:HandleBits]);

  always_comb begin
    offer = '0;
    offer.handle = handle_t'(pick);
    offer.l1id = stim_i[20] ? view_l1id_q[pick] : view_l1id_q[pick] ^ l1id_t'(stim_i[22:21]);
    offer.node = stim_i[23] ? view_node_q[pick] : node_t'(stim_i[24+:NodeBits]);
    offer.gen = stim_i[26] ? view_gen_q[pick] : view_gen_q[pick] - gen_t'(stim_i[28:27]) - 1'b1;
    offer.epoch = stim_i[29] ? epoch_q : epoch_q + 1'b1;
    offer.decision = stim_i[33:30];
    offer.forced = stim_i[34];
  end

  assign dec_in_take = dec_in_valid_q && dec_in_tready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_in_valid_q <= 1'b0;
      dec_in_word_q  <= '0;
    end else if (!dec_in_valid_q || dec_in_tready) begin
      dec_in_valid_q <= stim_i[19];
      dec_in_word_q  <= offer;
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      dec_out_tvalid;
  logic                      dec_out_tready;
  logic     [DEC_DATA_W-1:0] dec_out_tdata;
  logic                      credit_ret_valid;
  node_t                     credit_ret_node;
  logic                      credit_ret_miss;
  logic                      reassign_req;
  logic                      reassign_ready;
  logic                      best_valid;
  node_t                     best_node;
  logic                      second_valid;
  node_t                     second_node;
  logic                      move_valid;
  node_t                     move_node;
  logic                      quiesce;
  logic                      quiet;
  logic     [    HANDLE_W:0] used;
  dec_evt_t                  evt;
  dec_rpt_t                  rpt;

  // Candidates as the dispatcher gives them: distinct nodes, second only
  // with a best
  assign dec_out_tready = stim_i[40] | stim_i[41];
  assign reassign_ready = stim_i[42];
  assign best_valid     = stim_i[43];
  assign best_node      = node_t'(stim_i[44+:NodeBits]);
  assign second_valid   = best_valid && stim_i[46];
  assign second_node    = node_t'(~stim_i[44+:NodeBits]);
  assign quiesce        = (stim_i[50:47] == 4'hF);

  lrb_decide #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_i                  (dec_cfg),
      .alloc_valid_i          (alloc_valid),
      .alloc_ready_o          (alloc_ready),
      .alloc_req_i            (alloc_req),
      .alloc_rsp_o            (alloc_rsp),
      .dec_in_tvalid_i        (dec_in_valid_q),
      .dec_in_tready_o        (dec_in_tready),
      .dec_in_tdata_i         (DEC_DATA_W'(dec_in_word_q)),
      .dec_out_tvalid_o       (dec_out_tvalid),
      .dec_out_tready_i       (dec_out_tready),
      .dec_out_tdata_o        (dec_out_tdata),
      .credit_ret_valid_o     (credit_ret_valid),
      .credit_ret_node_o      (credit_ret_node),
      .credit_ret_miss_o      (credit_ret_miss),
      .reassign_req_o         (reassign_req),
      .reassign_ready_i       (reassign_ready),
      .reassign_best_valid_i  (best_valid),
      .reassign_best_i        (best_node),
      .reassign_second_valid_i(second_valid),
      .reassign_second_i      (second_node),
      .move_valid_o           (move_valid),
      .move_node_o            (move_node),
      .notice_valid_o         (notice_valid),
      .notice_ready_i         (notice_ready),
      .notice_o               (notice),
      .quiesce_i              (quiesce),
      .quiet_o                (quiet),
      .used_o                 (used),
      .evt_o                  (evt),
      .rpt_o                  (rpt)
  );

  // ===========================================================================
  // Tracked allocation
  // ===========================================================================

  dec_word_t            out_word;
  dec_word_t            in_word;
  logic                 out_take;
  logic                 out_tracked;
  logic                 in_tracked;
  logic                 track_alloc;
  logic                 track_notice;

  logic                 issued_q;
  handle_t              handle_q;
  logic                 done_q;
  logic      [Gens-1:0] announced_q;
  logic      [Gens-1:0] matched_q;
  node_t     [Gens-1:0] gen_node_q;

  assign out_word = dec_word_t'(dec_out_tdata);
  assign in_word = dec_in_word_q;
  assign out_take = dec_out_tvalid && dec_out_tready;
  assign out_tracked = out_take && (out_word.l1id == track_q);
  assign track_alloc = alloc_take && (alloc_req.l1id == track_q);
  assign track_notice = notice_take && (notice.l1id == track_q);
  assign rearm = done_q && stim_i[37];

  // A decision matches when every field equals the tracked entry as last
  // announced for that generation
  assign in_tracked = dec_in_take && issued_q && (in_word.l1id == track_q) &&
      (in_word.handle == handle_q) && (in_word.epoch == epoch_q) &&
      announced_q[in_word.gen] && (in_word.node == gen_node_q[in_word.gen]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q    <= 1'b0;
      handle_q    <= '0;
      done_q      <= 1'b0;
      announced_q <= '0;
      matched_q   <= '0;
      gen_node_q  <= '0;
    end else if (rearm) begin
      issued_q    <= 1'b0;
      done_q      <= 1'b0;
      announced_q <= '0;
      matched_q   <= '0;
    end else begin
      if (track_alloc) begin
        issued_q      <= 1'b1;
        handle_q      <= alloc_rsp.handle;
        announced_q   <= Gens'(1);
        gen_node_q[0] <= alloc_req.node;
      end
      if (track_notice) begin
        announced_q[notice.gen] <= 1'b1;
        gen_node_q[notice.gen]  <= notice.node;
      end
      if (in_tracked) begin
        matched_q[in_word.gen] <= 1'b1;
      end
      if (out_tracked) begin
        done_q <= 1'b1;
      end
    end
  end

  assign check_o = rst_ni && out_tracked;

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic out_known;
  logic out_once;
  logic out_fields;
  logic out_earned;
  logic notice_fields;

  // Every output names an allocation already made
  assign out_known = (out_word.l1id < alloc_count_q);

  // The tracked allocation gets at most one output, with its own handle and epoch
  assign out_once = issued_q && !done_q;
  assign out_fields = (out_word.handle == handle_q) && (out_word.epoch == epoch_q);

  // A forwarded decision follows an accepted decision that matched the
  // entry's generation and node, and a forced accept carries accept only
  assign out_earned = out_word.forced ? (out_word.decision == 4'b0001) :
      (matched_q[out_word.gen] && (out_word.node == gen_node_q[out_word.gen]));

  // A notice moves the entry to the next generation on another node
  assign notice_fields = issued_q && (notice.handle == handle_q) &&
      !announced_q[notice.gen] && announced_q[notice.gen-1'b1];

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  f_out_known :
  assert property (@(posedge clk_i) init_q || !rst_ni || !out_take || out_known);
  f_out_once :
  assert property (@(posedge clk_i) init_q || !rst_ni || !out_tracked || out_once);
  f_out_fields :
  assert property (@(posedge clk_i) init_q || !rst_ni || !out_tracked || out_fields);
  f_out_earned :
  assert property (@(posedge clk_i) init_q || !rst_ni || !out_tracked || out_earned);
  f_notice_fields :
  assert property (@(posedge clk_i) init_q || !rst_ni || !track_notice || notice_fields);
`else
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take |-> out_known)
  else $error("lrb_fv_decide: output for L1ID %0d, never allocated", out_word.l1id);

  a_out_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tracked |-> out_once)
  else $error("lrb_fv_decide: second output for L1ID %0d", track_q);

  a_out_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tracked |-> out_fields)
  else $error("lrb_fv_decide: output for L1ID %0d with wrong handle or epoch", track_q);

  a_out_earned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tracked |-> out_earned)
  else $error("lrb_fv_decide: output for L1ID %0d without a matching decision", track_q);

  a_notice_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_notice |-> notice_fields)
  else $error("lrb_fv_decide: notice for L1ID %0d out of order", track_q);
`endif

endmodule
