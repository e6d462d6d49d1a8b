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

  // The mode and limits are taken in reset as well. The proof also changes
  // them now and then with entries outstanding. The simulation holds them,
  // because its bound on the wait assumes one overdue time.
`ifdef FORMAL
  localparam bit ChangeSettings = 1'b1;
`else
  localparam bit ChangeSettings = 1'b0;
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_cfg              <= '0;
      dec_cfg.mode         <= dec_mode_e'(stim_i[2]);
      dec_cfg.overdue      <= 12'(stim_i[4:3] == 2'b11);
      dec_cfg.max_reassign <= 4'(stim_i[6:5]);
      dec_cfg.dead_misses  <= 8'(stim_i[8:7]);
      dec_cfg.epoch        <= stim_i[1:0];
    end else if (ChangeSettings && (stim_i[55:52] == '0)) begin
      dec_cfg.mode         <= dec_mode_e'(stim_i[56]);
      dec_cfg.overdue      <= 12'(stim_i[58:57] == 2'b11);
      dec_cfg.max_reassign <= 4'(stim_i[60:59]);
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
      // A late notice of the handle's last allocation must not spoil the
      // view of a new allocation in the same cycle
      if (notice_take && (notice.l1id == view_l1id_q[notice.handle[HandleBits-1:0]])) begin
        view_node_q[notice.handle[HandleBits-1:0]] <= notice.node;
        view_gen_q[notice.handle[HandleBits-1:0]]  <= notice.gen;
      end
      if (alloc_take) begin
        alloc_count_q                                 <= alloc_count_q + 1'b1;
        view_l1id_q[alloc_rsp.handle[HandleBits-1:0]] <= alloc_req.l1id;
        view_node_q[alloc_rsp.handle[HandleBits-1:0]] <= alloc_req.node;
        view_gen_q[alloc_rsp.handle[HandleBits-1:0]]  <= '0;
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
    // A spoiled L1ID of an allocation still to come carries an old
    // generation, so that it never guesses one not yet announced
    if (!stim_i[20] && (offer.l1id >= alloc_count_q)) begin
      offer.gen = view_gen_q[pick] | gen_t'(4);
    end else if (stim_i[26]) begin
      offer.gen = view_gen_q[pick];
    end else begin
      offer.gen = view_gen_q[pick] - gen_t'(stim_i[28:27]) - 1'b1;
    end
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
  // A later allocation is taken up only while its L1ID cannot wrap
  assign rearm = done_q && stim_i[37] && (alloc_count_q < l1id_t'(-8));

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
  // Decision table state
  // ===========================================================================

  // These tie the tracked allocation to the table, the allocations in the
  // pipeline, the output and notice FIFOs, the overdue queue and the retry,
  // so that the properties are inductive. They are asserted like the
  // properties.
  localparam int unsigned OutDepth = 8;
  localparam int unsigned NoticeDepth = 2;

  // Operation kinds and results of the decision table pipeline
  localparam logic [1:0] OpAlloc = 2'd0;
  localparam logic [1:0] OpDecide = 2'd1;
  localparam logic [1:0] OpSweep = 2'd2;
  localparam logic [2:0] ResNone = 3'd0;
  localparam logic [2:0] ResForward = 3'd1;
  localparam logic [2:0] ResUnknown = 3'd2;
  localparam logic [2:0] ResDuplicate = 3'd3;
  localparam logic [2:0] ResStale = 3'd4;
  localparam logic [2:0] ResWrongNode = 3'd5;
  localparam logic [2:0] ResReassign = 3'd6;
  localparam logic [2:0] ResForce = 3'd7;

  // Layout of an entry of the decision table
  typedef struct packed {
    logic                  valid;
    logic                  queued;
    logic                  due;
    logic [3:0]            reassigns;
    logic [DEC_TIME_W-1:0] stamp;
    logic [EPOCH_W-1:0]    epoch;
    gen_t                  gen;
    node_t                 node;
    l1id_t                 l1id;
  } entry_t;

  entry_t      [    Handles-1:0] entry;
  logic        [    Handles-1:0] allocating;
  logic        [    Handles-1:0] in_use;
  int unsigned                   out_count;
  int unsigned                   notice_count;
  dec_word_t   [   OutDepth-1:0] out_fifo;
  notice_t     [NoticeDepth-1:0] notice_fifo;

  // Entries with the write of this cycle, and handles whose allocation is
  // still in the read or check stage
  always_comb begin
    allocating = '0;
    if (u_dut.read_valid_q && (u_dut.read_q.kind == OpAlloc)) begin
      allocating[u_dut.read_q.handle[HandleBits-1:0]] = 1'b1;
    end
    if (u_dut.check_valid_q && (u_dut.check_q.kind == OpAlloc)) begin
      allocating[u_dut.check_q.handle[HandleBits-1:0]] = 1'b1;
    end
    for (int h = 0; h < int'(Handles); h++) begin
      if (u_dut.table_we[h%2] && (32'(u_dut.table_waddr) == h / 2)) begin
        entry[h] = entry_t'(u_dut.write_q.entry[h%2]);
      end else if (h % 2 == 1) begin
        entry[h] = entry_t'(u_dut.u_table_odd.g_flops.mem_q[h/2]);
      end else begin
        entry[h] = entry_t'(u_dut.u_table_even.g_flops.mem_q[h/2]);
      end
      in_use[h] = (32'(h) < 32'(u_dut.fresh_q)) && !allocating[h] && entry[h].valid;
    end

    out_count = int'(u_dut.u_out.count_q);
    for (int i = 0; i < int'(OutDepth); i++) begin
      out_fifo[i] = u_dut.u_out.g_flops.mem_q[3'(u_dut.u_out.g_flops.rd_ptr_q+i)];
    end
    notice_count = int'(u_dut.u_notice.count_q);
    for (int i = 0; i < int'(NoticeDepth); i++) begin
      notice_fifo[i] = u_dut.u_notice.g_flops.mem_q[1'(u_dut.u_notice.g_flops.rd_ptr_q+i)];
    end
  end

  // Places that hold the tracked allocation, and notices of it still to come
  int unsigned track_places;
  int unsigned track_entries;
  int unsigned track_notices;
  logic        places_known;
  logic        notices_ordered;
  gen_t        notice_gen;
  node_t       notice_node;
  int unsigned announced_top;

  always_comb begin
    track_places  = 0;
    track_entries = 0;
    places_known  = 1'b1;
    if (u_dut.read_valid_q && (u_dut.read_q.kind == OpAlloc)) begin
      track_places += int'(u_dut.read_q.l1id == track_q);
      places_known &= (u_dut.read_q.l1id < alloc_count_q);
    end
    if (u_dut.check_valid_q && (u_dut.check_q.kind == OpAlloc)) begin
      track_places += int'(u_dut.check_q.l1id == track_q);
      places_known &= (u_dut.check_q.l1id < alloc_count_q);
    end
    for (int h = 0; h < int'(Handles); h++) begin
      if (in_use[h]) begin
        track_entries += int'(entry[h].l1id == track_q);
        places_known &= (entry[h].l1id < alloc_count_q) &&
            (entry[h].reassigns <= 4'd3) && (entry[h].reassigns == 4'(entry[h].gen));
      end
    end
    track_places += track_entries;
    for (int i = 0; i < int'(OutDepth); i++) begin
      if (i < out_count) begin
        track_places += int'(out_fifo[i].l1id == track_q);
        places_known &= (out_fifo[i].l1id < alloc_count_q);
      end
    end
    if (u_dut.out_push) begin
      track_places += int'(u_dut.out_word.l1id == track_q);
      places_known &= (u_dut.out_word.l1id < alloc_count_q);
    end

    // Announced generations form a prefix, and the notices still to come
    // carry the generations that follow it, in order
    announced_top = 0;
    for (int g = 0; g < int'(Gens); g++) begin
      if (announced_q[g]) begin
        announced_top = g;
      end
    end
    track_notices   = 0;
    notices_ordered = (announced_q == Gens'((2 ** (announced_top + 1)) - 1)) || !issued_q;
    notice_gen      = gen_t'(announced_top + 1);
    notice_node     = '0;
    for (int i = 0; i < int'(NoticeDepth); i++) begin
      if (i < notice_count) begin
        places_known &= (notice_fifo[i].l1id < alloc_count_q) && (notice_fifo[i].gen <= gen_t'(3));
      end
      if ((i < notice_count) && (notice_fifo[i].l1id == track_q)) begin
        notices_ordered &= issued_q && (notice_fifo[i].gen == notice_gen) &&
            (notice_fifo[i].handle == handle_q);
        notice_gen  = notice_gen + 1'b1;
        notice_node = notice_fifo[i].node;
        track_notices++;
      end
    end
    if (u_dut.reassigned) begin
      places_known &= (u_dut.notice_word.l1id < alloc_count_q) &&
          (u_dut.notice_word.gen <= gen_t'(3));
    end
    if (u_dut.reassigned && (u_dut.notice_word.l1id == track_q)) begin
      notices_ordered &= issued_q && (u_dut.notice_word.gen == notice_gen) &&
          (u_dut.notice_word.handle == handle_q);
      notice_node = u_dut.notice_word.node;
      track_notices++;
    end
  end

  // The tracked allocation is held in exactly one place from its allocation
  // to its output, and in none before or after
  logic track_held;
  logic track_single;
  logic entry_agrees;
  logic words_agree;
  logic retry_agrees;
  logic queues_agree;
  entry_t tracked;
  int unsigned latest_gen;
  logic gens_limited;

  assign track_held = issued_q && !done_q;
  assign track_single = (track_places == (track_held ? 1 : 0)) &&
      ((track_entries == 0) || (in_use[handle_q[HandleBits-1:0]] &&
                                (entry[handle_q[HandleBits-1:0]].l1id == track_q))) &&
      (issued_q == (track_q < alloc_count_q)) &&
      (issued_q || (!done_q && (moves_q == '0) && (announced_q == '0) && (matched_q == '0)));
  assign tracked = entry[handle_q[HandleBits-1:0]];
  assign latest_gen = announced_top + track_notices;
  assign gens_limited = !issued_q || ((latest_gen <= 3) && (32'(handle_q) < 32'(u_dut.fresh_q)));

  // The tracked entry matches the harness view of its generations
  assign entry_agrees = (track_entries == 0) ||
      ((tracked.epoch == epoch_q) && (32'(tracked.gen) == latest_gen) &&
       (tracked.reassigns == 4'(tracked.gen)) && (tracked.reassigns <= 4'd3) &&
       (moves_q + 4'(track_move) == tracked.reassigns) &&
       (tracked.node == ((track_notices != 0) ? notice_node : gen_node_q[tracked.gen])));

  // Output words of the tracked allocation carry its handle and epoch, and
  // a forwarded word one of its latest generation that was matched
  always_comb begin
    words_agree = 1'b1;
    for (int i = 0; i < int'(OutDepth); i++) begin
      if ((i < out_count) && (out_fifo[i].l1id == track_q)) begin
        words_agree &= (out_fifo[i].handle == handle_q) && (out_fifo[i].epoch == epoch_q) &&
            (out_fifo[i].forced ? (out_fifo[i].decision == 4'b0001) :
             (matched_q[out_fifo[i].gen] && (track_notices == 0) &&
              (32'(out_fifo[i].gen) == announced_top) &&
              (out_fifo[i].node == gen_node_q[out_fifo[i].gen])));
      end
    end
  end

  // A retry in flight keeps the queue head, and while live the node and
  // reassignment count of its queued entry
  logic [HandleBits-1:0] retry_handle;

  assign retry_handle = u_dut.retry_handle_q[HandleBits-1:0];
  assign retry_agrees = !u_dut.u_sweep.retry_issued_q ||
      ((32'(u_dut.retry_handle_q) < 32'(u_dut.fresh_q)) && u_dut.head_valid &&
       (u_dut.head_handle == u_dut.retry_handle_q) && (u_dut.retry_live_q == u_dut.head_live) &&
       (!u_dut.retry_live ||
        (in_use[retry_handle] && entry[retry_handle].queued &&
         (entry[retry_handle].node == u_dut.retry_node_q) &&
         (entry[retry_handle].reassigns == u_dut.retry_reassigns_q))));

  function automatic logic read_banks_agree(logic [1:0] kind, logic retry, logic unknown,
                                            logic [1:0] banks, handle_t handle,
                                            logic [HANDLE_W:0] fresh);
    logic [HANDLE_W:0] odd;

    odd = {1'b0, handle[HANDLE_W-1:1], 1'b1};
    case (kind)
      OpAlloc: return (banks == 2'b00) && !retry && !unknown;
      OpDecide: return !retry && (unknown || (banks == (handle[0] ? 2'b10 : 2'b01)));
      OpSweep:
      return !unknown && (retry ? (banks == (handle[0] ? 2'b10 : 2'b01)) :
                          (banks[0] && (!banks[1] || (odd < fresh))));
      default: return 1'b0;
    endcase
  endfunction

  // Exactly one read in flight belongs to a retry while one is issued, and
  // none while the write stage acts on the last
  logic              pipe_agrees;
  int unsigned       retry_reads;
  logic        [1:0] write_own;

  always_comb begin
    retry_reads = 0;
    pipe_agrees = 1'b1;
    if (u_dut.read_valid_q && (u_dut.read_q.kind == OpSweep) && u_dut.read_q.retry) begin
      retry_reads++;
      pipe_agrees &= (u_dut.read_q.handle == u_dut.retry_handle_q);
    end
    if (u_dut.check_valid_q && (u_dut.check_q.kind == OpSweep) && u_dut.check_q.retry) begin
      retry_reads++;
      pipe_agrees &= (u_dut.check_q.handle == u_dut.retry_handle_q);
    end
    pipe_agrees &= (retry_reads == (u_dut.u_sweep.retry_issued_q ? 1 : 0));
    if (u_dut.write_valid_q && (u_dut.write_q.result inside {ResReassign, ResForce})) begin
      pipe_agrees &= (retry_reads == 0);
    end

    // Reads cover the banks of their kind, and a retry is never cancelled
    if (u_dut.read_valid_q) begin
      pipe_agrees &= read_banks_agree(
          u_dut.read_q.kind,
          u_dut.read_q.retry,
          u_dut.read_q.unknown,
          u_dut.read_q.banks,
          u_dut.read_q.handle,
          u_dut.fresh_q
      );
    end
    if (u_dut.check_valid_q) begin
      pipe_agrees &= read_banks_agree(
          u_dut.check_q.kind,
          u_dut.check_q.retry,
          u_dut.check_q.unknown,
          u_dut.check_q.banks,
          u_dut.check_q.handle,
          u_dut.fresh_q
      );
    end

    // Every table access in flight names an issued handle
    if (u_dut.read_valid_q) begin
      pipe_agrees &= (u_dut.read_q.kind <= OpSweep) &&
          ((u_dut.read_q.kind == OpDecide) ? (u_dut.read_q.unknown ||
                                          (32'(u_dut.read_q.handle) < 32'(u_dut.fresh_q))) :
           (32'(u_dut.read_q.handle) < 32'(u_dut.fresh_q)));
    end
    if (u_dut.check_valid_q) begin
      pipe_agrees &= (u_dut.check_q.kind <= OpSweep) &&
          ((u_dut.check_q.kind == OpDecide) ? (u_dut.check_q.unknown ||
                                           (32'(u_dut.check_q.handle) < 32'(u_dut.fresh_q))) :
           (32'(u_dut.check_q.handle) < 32'(u_dut.fresh_q)));
    end
    for (int b = 0; b < 2; b++) begin
      if (u_dut.write_valid_q && u_dut.write_q.we[b]) begin
        pipe_agrees &= (32'({u_dut.write_q.handle[HANDLE_W-1:1], b[0]}) < 32'(u_dut.fresh_q));
      end
    end

    // The write stage holds a result of its own kind, and writes the own
    // entry for every result that changes it
    write_own = u_dut.write_q.handle[0] ? 2'b10 : 2'b01;
    if (u_dut.write_valid_q) begin
      case (u_dut.write_q.kind)
        OpAlloc:
        pipe_agrees &= (u_dut.write_q.result == ResNone) && (u_dut.write_q.we == write_own);
        OpDecide:
        pipe_agrees &= (u_dut.write_q.result inside
            {ResForward, ResUnknown, ResDuplicate, ResStale, ResWrongNode}) &&
            (u_dut.write_q.we == ((u_dut.write_q.result == ResForward) ? write_own : 2'b00));
        OpSweep:
        pipe_agrees &= (u_dut.write_q.result inside {ResNone, ResReassign, ResForce}) &&
            ((u_dut.write_q.result == ResNone) || (u_dut.write_q.we == write_own));
        default: pipe_agrees = 1'b0;
      endcase
    end
  end

  // Table read data in the check stage are the entries as read, and the
  // last write is in the table
  logic                      reads_agree;
  logic [      HANDLE_W-1:0] read_handle;
  logic [$bits(entry_t)-1:0] stored;

  always_comb begin
    reads_agree = 1'b1;
    for (int b = 0; b < 2; b++) begin
      if (u_dut.last_valid_q[b]) begin
        stored = (b == 1) ? u_dut.u_table_odd.g_flops.mem_q[u_dut.last_pair_q[b]] :
            u_dut.u_table_even.g_flops.mem_q[u_dut.last_pair_q[b]];
        reads_agree &= (2 * 32'(u_dut.last_pair_q[b]) + b < 32'(u_dut.fresh_q)) && (stored == $bits(
            entry_t
        )'(u_dut.last_entry_q[b]));
      end
    end
    if (u_dut.check_valid_q && (u_dut.check_q.kind != OpAlloc) && !u_dut.check_q.unknown) begin
      for (int b = 0; b < 2; b++) begin
        read_handle = {u_dut.check_q.handle[HANDLE_W-1:1], b[0]};
        if (u_dut.check_q.banks[b] &&
            !(u_dut.last_valid_q[b] &&
              (u_dut.last_pair_q[b] == read_handle[HandleBits-1:1]))) begin
          reads_agree &= (b == 1) ?
              (u_dut.u_table_odd.g_flops.rdata_q ==
               u_dut.u_table_odd.g_flops.mem_q[read_handle[HandleBits-1:1]]) :
              (u_dut.u_table_even.g_flops.rdata_q ==
               u_dut.u_table_even.g_flops.mem_q[read_handle[HandleBits-1:1]]);
        end
      end
    end
  end

  // Overdue queue: slots outside the window are dead, a live slot holds the
  // node and count of its queued entry, and a queued entry has exactly one
  // live slot. A forwarded decision in the write stage has already cleared
  // its entry, so its slot may stay live for that cycle.
  localparam int unsigned QueueDepth = 32;

  logic                         queue_agrees;
  int unsigned                  queue_count;
  int unsigned                  queue_slot;
  handle_t                      slot_handle;
  logic        [HandleBits-1:0] slot_index;
  logic        [   Handles-1:0] slot_live;
  logic        [   Handles-1:0] slot_twice;
  logic        [   Handles-1:0] killing;

  always_comb begin
    queue_count = int'(u_dut.u_queue.count_q);
    queue_agrees = (queue_count <= QueueDepth) &&
        (5'(u_dut.u_queue.rd_ptr_q + queue_count) == u_dut.u_queue.wr_ptr_q);
    slot_live = '0;
    slot_twice = '0;
    for (int h = 0; h < int'(Handles); h++) begin
      killing[h] = u_dut.kill && (u_dut.write_q.handle == handle_t'(h));
    end
    for (int i = 0; i < int'(QueueDepth); i++) begin
      queue_slot  = 32'(5'(u_dut.u_queue.rd_ptr_q + i));
      slot_handle = u_dut.u_queue.handle_q[queue_slot];
      slot_index  = slot_handle[HandleBits-1:0];
      if (u_dut.u_queue.live_q[queue_slot]) begin
        queue_agrees &= (i < queue_count) && (32'(slot_handle) < 32'(u_dut.fresh_q));
        if (32'(slot_handle) < 32'(u_dut.fresh_q)) begin
          slot_twice[slot_index] = slot_twice[slot_index] | slot_live[slot_index];
          slot_live[slot_index]  = 1'b1;
          queue_agrees &= killing[slot_index] ||
              (in_use[slot_index] && entry[slot_index].queued &&
               (u_dut.u_queue.data_q[queue_slot].node == entry[slot_index].node) &&
               (u_dut.u_queue.data_q[queue_slot].reassigns == entry[slot_index].reassigns));
        end
      end
    end
    for (int h = 0; h < int'(Handles); h++) begin
      if (h < int'(u_dut.fresh_q)) begin
        queue_agrees &= !slot_twice[h] &&
            (allocating[h] || !entry[h].queued || (entry[h].valid && entry[h].due)) &&
            (((in_use[h] && entry[h].queued) == slot_live[h]) || killing[h]);
      end
    end
  end

  // Free handles are issued, not in use and listed once
  logic                      handles_agree;
  int unsigned               free_count;
  handle_t                   free_handle;
  logic        [Handles-1:0] listed;

  always_comb begin
    free_count = int'(u_dut.u_handles.u_free.count_q);
    handles_agree = (32'(u_dut.fresh_q) <= Handles) && (free_count <= Handles) &&
        (32'(u_dut.used_o) + free_count == 32'(u_dut.fresh_q)) &&
        (2'(u_dut.u_handles.u_free.g_flops.rd_ptr_q + free_count) ==
         u_dut.u_handles.u_free.g_flops.wr_ptr_q);
    listed = '0;
    for (int i = 0; i < int'(Handles); i++) begin
      free_handle = u_dut.u_handles.u_free.g_flops.mem_q[2'(u_dut.u_handles.u_free.g_flops.rd_ptr_q + i)];
      if (i < free_count) begin
        handles_agree &= (32'(free_handle) < 32'(u_dut.fresh_q)) &&
            !in_use[free_handle[HandleBits-1:0]] && !allocating[free_handle[HandleBits-1:0]] &&
            !listed[free_handle[HandleBits-1:0]];
        listed[free_handle[HandleBits-1:0]] = 1'b1;
      end
    end
    if (u_dut.free_push) begin
      handles_agree &= !listed[u_dut.free_push_handle[HandleBits-1:0]];
    end
  end

  // While the tracked entry is in the table, the decision source offers it
  // only generations already announced, or the old ones from 4 up
  logic source_agrees;
  logic views_agree;

  always_comb begin
    views_agree = !dec_in_valid_q || (dec_in_word_q.l1id < alloc_count_q) ||
        (dec_in_word_q.gen == '0) || (dec_in_word_q.gen >= gen_t'(4));
    for (int h = 0; h < int'(Handles); h++) begin
      views_agree &= (view_gen_q[h] < gen_t'(4)) && ((view_l1id_q[h] < alloc_count_q) ||
                                                     ((view_l1id_q[h] == '0) && (view_gen_q[h] == '0)));
    end
  end

  assign source_agrees = (track_entries == 0) ||
      ((view_l1id_q[handle_q[HandleBits-1:0]] == track_q) &&
       (32'(view_gen_q[handle_q[HandleBits-1:0]]) == announced_top) &&
       (!dec_in_valid_q || (dec_in_word_q.l1id != track_q) || (dec_in_word_q.handle != handle_q) ||
        (32'(dec_in_word_q.gen) <= announced_top) || (dec_in_word_q.gen >= gen_t'(4))));

  // Decisions in flight for the tracked entry were judged when taken
  logic ops_agree;

  function automatic logic op_agrees(logic valid, logic [1:0] kind, l1id_t l1id, handle_t handle,
                                     logic [EPOCH_W-1:0] epoch, gen_t gen, node_t node);
    if (!valid || (kind != OpDecide) || (l1id != track_q) || (handle != handle_q) ||
        (epoch != epoch_q) || (gen >= gen_t'(4))) begin
      return 1'b1;
    end
    return (32'(gen) <= announced_top) && ((node != gen_node_q[gen]) || matched_q[gen]);
  endfunction

  assign ops_agree = (track_entries == 0) || (op_agrees(
      u_dut.read_valid_q,
      u_dut.read_q.kind,
      u_dut.read_q.l1id,
      u_dut.read_q.handle,
      u_dut.read_q.epoch,
      u_dut.read_q.gen,
      u_dut.read_q.node
  ) && op_agrees(
      u_dut.check_valid_q,
      u_dut.check_q.kind,
      u_dut.check_q.l1id,
      u_dut.check_q.handle,
      u_dut.check_q.epoch,
      u_dut.check_q.gen,
      u_dut.check_q.node
  ));

  // Settings as taken in reset
  logic cfg_agrees;

  assign cfg_agrees = (dec_cfg.epoch == epoch_q) && (dec_cfg.max_reassign <= 4'd3) &&
      (dec_cfg.overdue <= 12'd1);

  // FIFO pointers follow their counts, the output FIFO has room for every
  // operation in flight and the notice FIFO for the retry in flight
  assign queues_agree =
      (out_count <= OutDepth) &&
      (3'(u_dut.u_out.g_flops.rd_ptr_q + out_count) == u_dut.u_out.g_flops.wr_ptr_q) &&
      (out_count + 32'(u_dut.in_flight) <= OutDepth) &&
      (notice_count + int'(u_dut.reassigned) <= NoticeDepth) &&
      (1'(u_dut.u_notice.g_flops.rd_ptr_q + notice_count) == u_dut.u_notice.g_flops.wr_ptr_q);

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

  // A reassignment is decided in the cycle before it is reported, with the
  // mode and limit of that cycle
  logic      [3:0] check_max_q;
  dec_mode_e       check_mode_q;

  always_ff @(posedge clk_i) begin
    check_max_q  <= dec_cfg.max_reassign;
    check_mode_q <= dec_cfg.mode;
  end

  // Every dispatch of the tracked entry ends in its output or its next
  // reassignment within the overdue time plus SweepBound cycles, and it is
  // reassigned only in reassign mode while its count is below MAX_REASSIGN
  assign in_time = !issued_q || done_q || (32'(wait_q) < overdue_cycles + SweepBound);
  assign moves_limited = (moves_q <= 4'd3) &&
      (!track_move || ((moves_q < check_max_q) && (check_mode_q == MODE_REASSIGN)));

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
  f_track_single :
  assert property (@(posedge clk_i) init_q || !rst_ni || track_single);
  f_places_known :
  assert property (@(posedge clk_i) init_q || !rst_ni || places_known);
  f_notices_ordered :
  assert property (@(posedge clk_i) init_q || !rst_ni || (notices_ordered && gens_limited));
  f_entry_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || entry_agrees);
  f_words_agree :
  assert property (@(posedge clk_i) init_q || !rst_ni || words_agree);
  f_retry_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || (retry_agrees && pipe_agrees));
  f_reads_agree :
  assert property (@(posedge clk_i) init_q || !rst_ni || reads_agree);
  f_queues_agree :
  assert property (@(posedge clk_i) init_q || !rst_ni || (queues_agree && cfg_agrees));
  f_source_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || (source_agrees && views_agree && ops_agree));
  f_handles_agree :
  assert property (@(posedge clk_i) init_q || !rst_ni || handles_agree);
  f_queue_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || queue_agrees);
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

  a_track_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_single)
  else $error("lrb_fv_decide: L1ID %0d held in %0d places", track_q, track_places);

  a_places_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) places_known)
  else $error("lrb_fv_decide: entry, word or notice of an allocation not yet made");

  a_notices_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) notices_ordered && gens_limited)
  else $error("lrb_fv_decide: notices of L1ID %0d out of order", track_q);

  a_entry_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_agrees)
  else $error("lrb_fv_decide: table entry of L1ID %0d disagrees with its notices", track_q);

  a_words_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_agree)
  else $error("lrb_fv_decide: queued output of L1ID %0d not earned", track_q);

  a_retry_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_agrees && pipe_agrees)
  else $error("lrb_fv_decide: retry or pipeline state disagrees with the table");

  a_reads_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_agree)
  else $error("lrb_fv_decide: table read data disagree with the table");

  a_queues_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queues_agree && cfg_agrees)
  else $error("lrb_fv_decide: FIFO pointers, room or settings disagree");

  a_source_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) source_agrees && views_agree && ops_agree)
  else $error("lrb_fv_decide: decision source offers L1ID %0d a generation not announced", track_q);

  a_handles_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handles_agree)
  else $error("lrb_fv_decide: free handle list disagrees with the table");

  a_queue_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_agrees)
  else $error("lrb_fv_decide: overdue queue disagrees with the table");

  a_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_time)
  else $error("lrb_fv_decide: L1ID %0d waits %0d cycles since its dispatch", track_q, wait_q);

  a_moves_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moves_limited)
  else
    $error("lrb_fv_decide: L1ID %0d reassigned past its limit after %0d times", track_q, moves_q);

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
