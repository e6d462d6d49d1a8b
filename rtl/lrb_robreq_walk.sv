// ============================================================================
// lrb_robreq_walk.sv
// Walk of a merged vector into one request per piece
// ============================================================================

module lrb_robreq_walk
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD,
    parameter type event_t = lrb_pkg::req_event_t,
    parameter type req_t = lrb_pkg::req_beat_t,
    localparam int unsigned Robs = CFG.rob_space,
    localparam int unsigned RobWords = Robs / PIECE_ROBS,
    localparam int unsigned WordIdxW = $clog2(RobWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic quiesce_i,

    // Merge vectors
    input  logic   [             1:0]               vec_ready_i,
    input  logic   [             1:0][RobWords-1:0] nonempty_i,
    input  event_t [             1:0]               event_i,
    output logic                                    walk_start_o,
    output logic                                    walk_done_o,
    output logic                                    walk_vec_o,
    output logic                                    fetch_o,
    output logic   [    WordIdxW-1:0]               fetch_word_o,
    input  logic   [2*PIECE_ROBS-1:0]               fetch_data_i,

    // Span starts and server table
    input  logic [    Robs-1:0]      span_start_i,
    input  logic [RobWords-1:0][5:0] prev_start_i,
    input  logic                     hold_i,
    output logic                     idle_o,
    output logic                     srv_rd_o,
    output logic [   ROB_W-1:0]      srv_rob_o,
    input  logic [SERVER_W-1:0]      srv_server_i,
    input  logic                     srv_busy_i,
    output logic                     span_err_o,

    // Requests
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output req_t                req_o,
    output logic [SERVER_W-1:0] req_dest_o,
    output logic                quiet_o
);

  localparam int unsigned Window = 2 * PIECE_ROBS;
  localparam int unsigned OffsetW = $clog2(PIECE_ROBS);
  localparam int unsigned WordFifoDepth = 8;
  localparam int unsigned ReqFifoDepth = 8;
  localparam int unsigned Servers = 2 ** SERVER_W;

  typedef struct packed {
    logic [PIECE_ROBS-1:0] starts;
    logic [OffsetW:0]      count;
    logic [PIECE_ROBS-1:0] virt;
    logic [Window-1:0]     robs;
    logic [Window-1:0]     bounds;
    logic [WordIdxW-1:0]   word;
    event_t                event_info;
    logic                  first;
  } word_entry_t;

  // ==========================================================================
  // Event start and word choice
  // ==========================================================================

  logic                                 on_q;
  logic                                 vec_q;
  logic                                 first_q;
  logic   [               RobWords-1:0] visit_q;
  event_t                               event_q;

  logic                                 w1_valid_q;
  logic                                 w1_first_q;
  logic   [               WordIdxW-1:0] w1_word_q;
  logic                                 w2_valid_q;
  logic                                 w3_valid_q;

  logic                                 start;
  logic                                 issue;
  logic                                 done;
  logic   [               RobWords-1:0] visit_first;
  logic   [               WordIdxW-1:0] visit_word;
  logic   [$clog2(WordFifoDepth+1)-1:0] word_count;

  assign start = !on_q && vec_ready_i[vec_q] && !hold_i;
  assign visit_first = visit_q & (~visit_q + 1'b1);
  assign issue = on_q && (visit_q != '0) &&
      ((32'(word_count) + 32'(w1_valid_q) + 32'(w2_valid_q) + 32'(w3_valid_q)) < WordFifoDepth);
  assign done = on_q && (visit_q == '0) && !w1_valid_q;

  always_comb begin
    visit_word = '0;
    for (int u = 0; u < int'(RobWords); u++) begin
      visit_word |= WordIdxW'(u) & {WordIdxW{visit_first[u]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q       <= 1'b0;
      vec_q      <= 1'b0;
      first_q    <= 1'b0;
      visit_q    <= '0;
      event_q    <= '0;
      w1_valid_q <= 1'b0;
      w1_first_q <= 1'b0;
      w1_word_q  <= '0;
    end else begin
      if (start) begin
        on_q    <= 1'b1;
        first_q <= 1'b1;
        visit_q <= nonempty_i[vec_q] | (nonempty_i[vec_q] >> 1);
        event_q <= event_i[vec_q];
      end else if (issue) begin
        visit_q <= visit_q & ~visit_first;
        first_q <= 1'b0;
      end
      if (done) begin
        on_q  <= 1'b0;
        vec_q <= !vec_q;
      end
      w1_valid_q <= issue;
      w1_first_q <= issue && first_q;
      w1_word_q  <= visit_word;
    end
  end

  assign walk_start_o = start;
  assign walk_done_o  = done;
  assign walk_vec_o   = vec_q;

  // ==========================================================================
  // Word fetch
  // ==========================================================================

  logic   [  Window-1:0]      w2_robs_q;
  logic   [  Window-1:0]      w2_span_q;
  logic   [         1:0][5:0] w2_prev_q;
  logic   [WordIdxW-1:0]      w2_word_q;
  event_t                     w2_event_q;
  logic                       w2_first_q;
  logic                       first_pending_q;

  logic   [WordIdxW-1:0]      next_word;

  assign next_word    = w1_word_q + 1'b1;
  assign fetch_o      = w1_valid_q;
  assign fetch_word_o = w1_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_valid_q <= 1'b0;
      w2_robs_q  <= '0;
      w2_span_q  <= '0;
      w2_prev_q  <= '0;
      w2_word_q  <= '0;
      w2_event_q <= '0;
      w2_first_q <= 1'b0;
    end else begin
      w2_valid_q <= w1_valid_q;
      w2_first_q <= w1_first_q;
      if (w1_valid_q) begin
        w2_robs_q                      <= fetch_data_i;
        w2_span_q[PIECE_ROBS-1:0]      <= span_start_i[PIECE_ROBS*w1_word_q+:PIECE_ROBS];
        w2_prev_q[0]                   <= prev_start_i[w1_word_q];
        // Past the last word, the end of the ROB numbers bounds the piece
        w2_span_q[Window-1:PIECE_ROBS] <= PIECE_ROBS'(1);
        w2_prev_q[1]                   <= '0;
        if (32'(w1_word_q) < RobWords - 1) begin
          w2_span_q[Window-1:PIECE_ROBS] <= span_start_i[PIECE_ROBS*next_word+:PIECE_ROBS];
          w2_prev_q[1]                   <= prev_start_i[next_word];
        end
        w2_word_q  <= w1_word_q;
        w2_event_q <= event_q;
      end
    end
  end

  // ==========================================================================
  // Non-empty pieces of the word
  // ==========================================================================

  // A span longer than 64 ROBs gets a piece start at the same offset in each
  // following word, until the next real start.
  logic [Window-1:0] bounds;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the reach of the starts in the low word is used
  logic [Window-1:0] reach;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PIECE_ROBS-1:0] starts;
  logic [PIECE_ROBS-1:0] virt;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [PIECE_ROBS-1:0] real_starts;
      logic [PIECE_ROBS-1:0] below;
      logic [PIECE_ROBS-1:0] at;
      real_starts = w2_span_q[PIECE_ROBS*half+:PIECE_ROBS];
      for (int i = 0; i < int'(PIECE_ROBS); i++) begin
        below[i] = (OffsetW'(i) < w2_prev_q[half]);
        at[i]    = (OffsetW'(i) == w2_prev_q[half]);
      end
      bounds[PIECE_ROBS*half+:PIECE_ROBS] = real_starts |
          (at & {PIECE_ROBS{((real_starts & below) == '0)}});
    end
    virt = bounds[PIECE_ROBS-1:0] & ~w2_span_q[PIECE_ROBS-1:0];
  end

  // The piece starts are registered before the scan
  logic                    w3_first_q;
  logic   [    Window-1:0] w3_robs_q;
  logic   [    Window-1:0] w3_bounds_q;
  logic   [PIECE_ROBS-1:0] w3_virt_q;
  logic   [  WordIdxW-1:0] w3_word_q;
  event_t                  w3_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w3_valid_q  <= 1'b0;
      w3_first_q  <= 1'b0;
      w3_robs_q   <= '0;
      w3_bounds_q <= '0;
      w3_virt_q   <= '0;
      w3_word_q   <= '0;
      w3_event_q  <= '0;
    end else begin
      w3_valid_q <= w2_valid_q;
      w3_first_q <= w2_first_q;
      if (w2_valid_q) begin
        w3_robs_q   <= w2_robs_q;
        w3_bounds_q <= bounds;
        w3_virt_q   <= virt;
        w3_word_q   <= w2_word_q;
        w3_event_q  <= w2_event_q;
      end
    end
  end

  // Segmented OR from each ROB up to the next piece start, in seven levels
  always_comb begin
    logic [Window-1:0] gen;
    logic [Window-1:0] pass;
    logic [Window-1:0] gen_next;
    logic [Window-1:0] pass_next;
    gen  = w3_robs_q;
    pass = {1'b0, ~w3_bounds_q[Window-1:1]};
    for (int level = 0; level < $clog2(Window); level++) begin
      for (int q = 0; q < int'(Window); q++) begin
        if (q + (1 << level) < int'(Window)) begin
          gen_next[q]  = gen[q] | (pass[q] & gen[q+(1<<level)]);
          pass_next[q] = pass[q] & pass[q+(1<<level)];
        end else begin
          gen_next[q]  = gen[q];
          pass_next[q] = 1'b0;
        end
      end
      gen  = gen_next;
      pass = pass_next;
    end
    reach = gen;
  end

  assign starts = w3_bounds_q[PIECE_ROBS-1:0] & reach[PIECE_ROBS-1:0];

  word_entry_t push_entry;
  logic        word_push;
  logic        word_valid;
  logic        word_pop;
  word_entry_t word_head;

  always_comb begin
    push_entry            = '0;
    push_entry.starts     = starts;
    push_entry.count      = (OffsetW + 1)'($countones(starts));
    push_entry.virt       = w3_virt_q;
    push_entry.robs       = w3_robs_q;
    push_entry.bounds     = w3_bounds_q;
    push_entry.word       = w3_word_q;
    push_entry.event_info = w3_event_q;
    push_entry.first      = w3_first_q || first_pending_q;
  end

  assign word_push = w3_valid_q && (starts != '0);

  // The first word of an event can hold no piece start, and then the mark
  // moves on to the next word that does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b0;
    end else if (w3_valid_q) begin
      first_pending_q <= (w3_first_q || first_pending_q) && !word_push;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lrb_fifo #(
      .DEPTH (WordFifoDepth),
      .data_t(word_entry_t)
  ) u_word_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(word_push),
      .push_ready_o(),
      .push_data_i (push_entry),
      .pop_valid_o (word_valid),
      .pop_ready_i (word_pop),
      .pop_data_o  (word_head),
      .count_o     (word_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // One piece per cycle
  // ==========================================================================

  // The word at the head of the queue passes two registers, so that the
  // choice loop runs from flops and the start count is taken from a flop,
  // not through the queue read.
  logic                                     next_valid_q;
  word_entry_t                              next_q;
  logic                                     move;
  logic                                     cur_valid_q;
  logic                                     cur_first_q;
  logic        [            PIECE_ROBS-1:0] left_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Its starts and first mark are kept in their own flops
  word_entry_t                              cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     b1_valid_q;
  logic        [                Window-1:0] b1_robs_q;
  logic        [                Window-1:0] b1_bounds_q;
  logic        [               OffsetW-1:0] b1_offset_q;
  logic                                     b1_virt_q;
  logic        [                 ROB_W-1:0] b1_rob_q;
  event_t                                   b1_event_q;
  logic                                     b1_first_q;
  logic                                     b2_valid_q;
  logic        [            PIECE_ROBS-1:0] b2_robs_q;
  logic        [            PIECE_ROBS-1:0] b2_bounds_q;
  logic                                     b2_virt_q;
  event_t                                   b2_event_q;
  logic                                     b2_first_q;

  logic                                     piece_advance;
  logic                                     piece_fire;
  logic                                     last_piece;
  logic        [            PIECE_ROBS-1:0] chosen;
  logic        [            PIECE_ROBS-1:0] remaining;
  logic        [               OffsetW-1:0] offset;
  logic        [$clog2(ReqFifoDepth+1)-1:0] req_count;

  assign piece_advance = !srv_busy_i &&
      ((32'(req_count) + 32'(b1_valid_q) + 32'(b2_valid_q)) < ReqFifoDepth);

  // Lowest start by a six-level prefix OR, kept off a carry chain. The
  // starts left are counted in a flop, because the queue pop that depends
  // on the last one fans out to the whole word register. The count of a
  // word is formed as it enters the queue, so that no sum of its starts
  // waits for the pop.
  logic [PIECE_ROBS-1:0] lower_start;
  logic [   OffsetW:0] starts_left_q;

  always_comb begin
    logic [PIECE_ROBS-1:0] seen;
    seen = left_q;
    for (int level = 0; level < OffsetW; level++) begin
      seen = seen | (seen << (1 << level));
    end
    lower_start = seen << 1;
  end

  assign chosen = left_q & ~lower_start;
  assign remaining = left_q & lower_start;
  assign last_piece = (starts_left_q == (OffsetW + 1)'(1));
  assign piece_fire = cur_valid_q && piece_advance;
  assign move = next_valid_q && (!cur_valid_q || (piece_fire && last_piece));
  assign word_pop = word_valid && (!next_valid_q || move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_q       <= '0;
    end else if (word_pop) begin
      next_valid_q <= 1'b1;
      next_q       <= word_head;
    end else if (move) begin
      next_valid_q <= 1'b0;
    end
  end

  always_comb begin
    offset = '0;
    for (int b = 0; b < int'(PIECE_ROBS); b++) begin
      offset |= OffsetW'(b) & {OffsetW{chosen[b]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_first_q   <= 1'b0;
      starts_left_q <= '0;
      left_q        <= '0;
      cur_q         <= '0;
    end else if (move) begin
      cur_valid_q   <= 1'b1;
      cur_first_q   <= next_q.first;
      starts_left_q <= next_q.count;
      left_q        <= next_q.starts;
      cur_q         <= next_q;
    end else if (piece_fire) begin
      cur_valid_q   <= !last_piece;
      cur_first_q   <= 1'b0;
      starts_left_q <= starts_left_q - 1'b1;
      left_q        <= remaining;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q  <= 1'b0;
      b1_robs_q   <= '0;
      b1_bounds_q <= '0;
      b1_offset_q <= '0;
      b1_virt_q   <= 1'b0;
      b1_rob_q    <= '0;
      b1_event_q  <= '0;
      b1_first_q  <= 1'b0;
    end else if (piece_advance) begin
      b1_valid_q <= piece_fire;
      if (piece_fire) begin
        b1_robs_q   <= cur_q.robs;
        b1_bounds_q <= cur_q.bounds;
        b1_offset_q <= offset;
        b1_virt_q   <= |(chosen & cur_q.virt);
        b1_rob_q    <= {cur_q.word, offset};
        b1_event_q  <= cur_q.event_info;
        b1_first_q  <= cur_first_q;
      end
    end
  end

  // The piece is cut from the word pair one cycle after it is chosen, to
  // keep the shift out of the choice loop, and its end is found in the
  // cycle after that, while the server is read.
  logic [PIECE_ROBS-1:0] piece_robs;
  logic [PIECE_ROBS-1:0] piece_bounds;

  assign piece_robs = PIECE_ROBS'(b1_robs_q >> b1_offset_q);
  assign piece_bounds = PIECE_ROBS'(b1_bounds_q >> ((OffsetW + 1)'(b1_offset_q) + 1'b1));

  assign srv_rd_o = b1_valid_q && piece_advance;
  assign srv_rob_o = b1_rob_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q  <= 1'b0;
      b2_robs_q   <= '0;
      b2_bounds_q <= '0;
      b2_virt_q   <= 1'b0;
      b2_event_q  <= '0;
      b2_first_q  <= 1'b0;
    end else begin
      b2_valid_q <= srv_rd_o;
      if (srv_rd_o) begin
        b2_robs_q   <= piece_robs;
        b2_bounds_q <= piece_bounds;
        b2_virt_q   <= b1_virt_q;
        b2_event_q  <= b1_event_q;
        b2_first_q  <= b1_first_q;
      end
    end
  end

  // ==========================================================================
  // Request forming and server check
  // ==========================================================================

  // ROB P+i belongs to the piece while no start lies in P+1 to P+i
  logic [PIECE_ROBS-1:0] in_piece;
  logic [PIECE_ROBS-1:0] request_robs;

  always_comb begin
    logic [PIECE_ROBS-1:0] seen;
    seen = b2_bounds_q;
    for (int level = 0; level < OffsetW; level++) begin
      seen = seen | (seen << (1 << level));
    end
    in_piece = ~(seen << 1);
  end

  assign request_robs = b2_robs_q & in_piece;

  logic [Servers-1:0] served_q;
  logic               new_event;
  logic               second;
  req_t               req_beat;

  assign new_event = b2_first_q;
  assign second = !new_event && served_q[srv_server_i];
  assign span_err_o = b2_valid_q && (b2_virt_q || second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else if (b2_valid_q) begin
      if (new_event) begin
        served_q <= Servers'(1) << srv_server_i;
      end else begin
        served_q[srv_server_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    req_beat        = '0;
    req_beat.l1id   = b2_event_q.l1id;
    req_beat.node   = b2_event_q.node;
    req_beat.server = srv_server_i;
    req_beat.handle = b2_event_q.handle;
    req_beat.lrs    = b2_event_q.lrs;
    req_beat.robs   = request_robs;
  end

  // ==========================================================================
  // Request queue and port
  // ==========================================================================

  logic req_head_valid;
  logic req_pop;
  req_t req_head;
  logic out_valid_q;
  req_t out_q;
  logic out_load;

  /* verilator lint_off PINCONNECTEMPTY */
  lrb_fifo #(
      .DEPTH (ReqFifoDepth),
      .data_t(req_t)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b2_valid_q),
      .push_ready_o(),
      .push_data_i (req_beat),
      .pop_valid_o (req_head_valid),
      .pop_ready_i (req_pop),
      .pop_data_o  (req_head),
      .count_o     (req_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Under quiesce queued requests are dropped, never presented
  assign out_load = req_head_valid && !quiesce_i && (!out_valid_q || req_ready_i);
  assign req_pop  = out_load || (req_head_valid && quiesce_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
        out_q       <= req_head;
      end else if (req_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = out_valid_q;
  assign req_o = out_q;
  assign req_dest_o = out_q.server;
  assign quiet_o = !out_valid_q;

  assign idle_o = !on_q && !w1_valid_q && !w2_valid_q && !w3_valid_q && !word_valid &&
      !next_valid_q && !cur_valid_q &&
      !b1_valid_q && !b2_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_word_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_push |-> (32'(word_count) < WordFifoDepth))
  else $error("lrb_robreq_walk: word queue overflow");

  a_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b2_valid_q |-> (32'(req_count) < ReqFifoDepth))
  else $error("lrb_robreq_walk: request queue overflow");

  a_single_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_q |-> (last_piece == (remaining == '0)))
  else $error("lrb_robreq_walk: last-start flag disagrees with the starts left");

  a_word_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_q |-> (32'(next_q.count) == $countones(
      next_q.starts
  )))
  else $error("lrb_robreq_walk: start count of a queued word is wrong");

  a_piece_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b2_valid_q |-> (request_robs != '0))
  else $error("lrb_robreq_walk: request with an empty bitmap");

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_valid_o && !req_ready_i) |=> (req_valid_o && $stable(
      req_o
  )))
  else $error("lrb_robreq_walk: request changed before it was taken");

  a_no_start_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !start)
  else $error("lrb_robreq_walk: walk started during a server table write");
`endif

endmodule
