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
  localparam logic [1:0] MaxStall = 2'd2;
  localparam int unsigned WaitWidth = 16;
  // Cycles from the time an entry is overdue to its output or reassignment:
  // a sweep pass over 4 handles under a decision flood (4 + 256), an
  // allocation per handle (4), 16 for each reassignment of the other three
  // entries at up to three each (144), 3 for a pair both overdue, eight
  // outputs ahead in the FIFO at up to three cycles each (24), and the
  // table pipeline, rounded up to a power of two
  localparam int unsigned SweepBound = 512;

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

  // The mode and limits are taken in reset as well, so that the bounds on
  // reassignments and waiting hold for one setting.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_cfg              <= '0;
      dec_cfg.mode         <= dec_mode_e'(stim_i[2]);
      dec_cfg.overdue      <= 12'(stim_i[4:3] == 2'b11);
      dec_cfg.max_reassign <= 4'(stim_i[6:5]);
      dec_cfg.dead_misses  <= 8'(stim_i[8:7]);
      dec_cfg.epoch        <= stim_i[1:0];
    end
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
  logic    [1:0] notice_stall_q;

  assign notice_ready = stim_i[12] | (notice_stall_q == MaxStall);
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
  // with a best. The output, notice and reassignment readies are never low
  // for more than MaxStall cycles in a row, so the unit can always progress.
  logic     [           1:0] out_stall_q;
  logic     [           1:0] move_stall_q;

  assign dec_out_tready = stim_i[40] | stim_i[41] | (out_stall_q == MaxStall);
  assign reassign_ready = stim_i[42] | (move_stall_q == MaxStall);
  assign best_valid     = stim_i[43];
  assign best_node      = node_t'(stim_i[44+:NodeBits]);
  assign second_valid   = best_valid && stim_i[46];
  assign second_node    = node_t'(~stim_i[44+:NodeBits]);
  assign quiesce        = (stim_i[50:47] == 4'hF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stall_q    <= '0;
      notice_stall_q <= '0;
      move_stall_q   <= '0;
    end else begin
      out_stall_q    <= (dec_out_tvalid && !dec_out_tready) ? out_stall_q + 1'b1 : '0;
      notice_stall_q <= (notice_valid && !notice_ready) ? notice_stall_q + 1'b1 : '0;
      move_stall_q   <= (reassign_req && !reassign_ready) ? move_stall_q + 1'b1 : '0;
    end
  end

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

  // ===========================================================================
  // Progress of the tracked allocation
  // ===========================================================================

  // Cycles since the tracked entry was last dispatched, by allocation or by
  // reassignment, not counting cycles of a flush, which resets the unit.
  // OVERDUE is 0 or 1 time unit, so an entry is overdue at once or after at
  // most two units.
  logic                        track_move;
  logic        [WaitWidth-1:0] wait_q;
  logic        [          3:0] moves_q;
  logic                        old_gen_sent_q;
  logic                        old_gen_word;
  int unsigned                 overdue_cycles;
  gen_t                        word_next_gen;

  assign track_move = rpt.evt.reassigned && (rpt.l1id == track_q) && issued_q && !done_q;
  assign overdue_cycles = (dec_cfg.overdue == '0) ? 0 :
      (32'(dec_cfg.overdue) + 1) << DEC_TIME_SHIFT;

  // A decision word that matches the tracked entry as it was before its last
  // reassignment
  assign word_next_gen = in_word.gen + 1'b1;
  assign old_gen_word = dec_in_take && issued_q && (in_word.l1id == track_q) &&
      (in_word.handle == handle_q) && (in_word.epoch == epoch_q) &&
      announced_q[in_word.gen] && announced_q[word_next_gen] &&
      (in_word.node == gen_node_q[in_word.gen]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q         <= '0;
      moves_q        <= '0;
      old_gen_sent_q <= 1'b0;
    end else if (rearm) begin
      wait_q         <= '0;
      moves_q        <= '0;
      old_gen_sent_q <= 1'b0;
    end else begin
      if (track_alloc || track_move) begin
        wait_q <= '0;
      end else if (issued_q && !done_q && !quiesce && (wait_q != '1)) begin
        wait_q <= wait_q + 1'b1;
      end
      if (track_move) begin
        moves_q <= moves_q + 1'b1;
      end
      if (old_gen_word) begin
        old_gen_sent_q <= 1'b1;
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
  logic in_time;
  logic moves_limited;
  logic stale_seen;
  logic moved_forwarded;
  logic moved_forced;
  gen_t out_next_gen;

  // Every output names an allocation already made
  assign out_known = (out_word.l1id < alloc_count_q);

  // The tracked allocation gets at most one output, with its own handle and epoch
  assign out_once = issued_q && !done_q;
  assign out_fields = (out_word.handle == handle_q) && (out_word.epoch == epoch_q);

  // A forwarded decision follows an accepted decision that matched the
  // entry's latest generation and node, and a forced accept carries accept
  // only
  assign out_next_gen = out_word.gen + 1'b1;
  assign out_earned = out_word.forced ? (out_word.decision == 4'b0001) :
      (matched_q[out_word.gen] && !announced_q[out_next_gen] &&
       (out_word.node == gen_node_q[out_word.gen]));

  // Every dispatch of the tracked entry ends in its output or its next
  // reassignment within the overdue time plus SweepBound cycles, and it is
  // reassigned at most MAX_REASSIGN times
  assign in_time = !issued_q || done_q || (32'(wait_q) < overdue_cycles + SweepBound);
  assign moves_limited = (moves_q <= dec_cfg.max_reassign) && (moves_q <= 4'd3);

  // Reached cases: a decision of an older generation discarded as stale, and
  // a reassigned entry answered by its new node or forced
  assign stale_seen = rpt.evt.stale && (rpt.l1id == track_q) && old_gen_sent_q;
  assign moved_forwarded = out_tracked && !out_word.forced && (out_word.gen != '0);
  assign moved_forced = out_tracked && out_word.forced && (out_word.gen != '0);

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
  f_in_time :
  assert property (@(posedge clk_i) init_q || !rst_ni || in_time);
  f_moves_limited :
  assert property (@(posedge clk_i) init_q || !rst_ni || moves_limited);

  c_stale_seen :
  cover property (@(posedge clk_i) !init_q && rst_ni && stale_seen);
  c_moved_forwarded :
  cover property (@(posedge clk_i) !init_q && rst_ni && moved_forwarded);
  c_moved_forced :
  cover property (@(posedge clk_i) !init_q && rst_ni && moved_forced);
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

  a_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_time)
  else $error("lrb_fv_decide: L1ID %0d waits %0d cycles since its dispatch", track_q, wait_q);

  a_moves_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moves_limited)
  else $error("lrb_fv_decide: L1ID %0d reassigned %0d times", track_q, moves_q);

  // The reassignment covers run only in the cover job of the proofs, because
  // the random stimulus of fv_decide has not reached them.

  // Longest wait seen, for the report of the run
  int unsigned longest_wait = 0;

  always @(posedge clk_i) begin
    if (rst_ni && issued_q && !done_q && (32'(wait_q) > longest_wait)) begin
      longest_wait = 32'(wait_q);
    end
  end

  final $display("lrb_fv_decide: longest wait after a dispatch %0d cycles", longest_wait);
`endif

endmodule
