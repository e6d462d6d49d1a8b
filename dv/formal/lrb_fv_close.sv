// =============================================================================
// lrb_fv_close.sv
// Closure bound and close order of the timeout sweep
// =============================================================================

// The sweep runs against a model of the assembler that keeps its guarantees:
// a slot opens only when not open, with open_valid_o in the cycle it shows
// open, every close request is taken at once, and a close request for an
// open slot closes whatever opening the slot holds CloseLatency cycles
// later. Slots also close and open again at any other time, as completion,
// release and new fragments do.
module lrb_fv_close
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

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Margin = 5;
  localparam int unsigned CloseLatency = 4;

  typedef logic [SlotBits-1:0] slot_t;

  // ===========================================================================
  // Timeout
  // ===========================================================================

  // TIMEOUT is taken while reset is asserted and held, anywhere from the slot
  // count to the specified maximum. The simulation draws small values so
  // that slots time out between its resets.
  logic [STAMP_W-1:0] timeout_q;
  logic [STAMP_W+1:0] bound;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
`ifdef FORMAL
      timeout_q <= stim_i[STAMP_W-1:0];
`else
      timeout_q <= STAMP_W'(Slots) + STAMP_W'(stim_i[7:0]);
`endif
    end
  end

  assign bound = (STAMP_W + 2)'(timeout_q) + (STAMP_W + 2)'(2 * Slots) + (STAMP_W + 2)'(Margin);

  // ===========================================================================
  // Assembler model
  // ===========================================================================

  logic    [ Slots-1:0]      open_q;
  logic    [ Slots-1:0][2:0] close_wait_q;
  logic                      open_valid;
  slot_t                     open_slot;
  logic    [ Slots-1:0]      slot_open;
  logic                      tclose_valid;
  tclose_t                   tclose;
  slot_t                     close_slot;
  logic                      close_request;
  slot_t                     drop_slot;
  logic                      drop;
  logic    [L1ID_W-1:0]      oldest_l1id;

  assign open_slot = slot_t'(stim_i[1:0]);
  assign open_valid = stim_i[2] && !open_q[open_slot];
  assign close_slot = slot_t'(tclose.slot);
  assign close_request = tclose_valid && (tclose.kind != close_kind_e'(lrb_assemble_pkg::CLOSE_AGED));
  assign drop_slot = slot_t'(stim_i[4:3]);
  assign drop = (stim_i[7:5] == 3'b000);
  assign oldest_l1id = stim_i[63:32];

  always_comb begin
    slot_open = open_q;
    if (open_valid) begin
      slot_open[open_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      close_wait_q <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (close_wait_q[s] != '0) begin
          close_wait_q[s] <= close_wait_q[s] - 1'b1;
          if (close_wait_q[s] == 3'd1) begin
            open_q[s] <= 1'b0;
          end
        end
      end
      if (close_request && slot_open[close_slot] && (close_wait_q[close_slot] == '0)) begin
        close_wait_q[close_slot] <= 3'(CloseLatency - 1);
      end
      if (drop) begin
        open_q[drop_slot] <= 1'b0;
      end
      if (open_valid) begin
        open_q[open_slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  lrb_timeout #(
      .CFG(CFG)
  ) u_timeout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timeout_i     (timeout_q),
      .open_valid_i  (open_valid),
      .open_slot_i   (SLOT_W'(open_slot)),
      .slot_open_i   (slot_open),
      .slot_cover_i  (stim_i[11:8] & slot_open),
      .oldest_valid_i(stim_i[12]),
      .oldest_slot_i (SLOT_W'(slot_t'(oldest_l1id))),
      .tclose_valid_o(tclose_valid),
      .tclose_ready_i(1'b1),
      .tclose_o      (tclose)
  );

  // ===========================================================================
  // Slot age
  // ===========================================================================

  // Cycles since the last opening of each slot, less one. The open time that
  // the sweep keeps for a slot is the cycle count of its opening.
  logic [Slots-1:0]              stamped_q;
  logic [Slots-1:0][STAMP_W-1:0] open_age_q;
  logic [Slots-1:0]              stamp_agrees;
  logic [Slots-1:0]              reopen;
  logic                          within_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q  <= '0;
      open_age_q <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        open_age_q[s] <= open_age_q[s] + 1'b1;
      end
      if (open_valid) begin
        stamped_q[open_slot]  <= 1'b1;
        open_age_q[open_slot] <= '0;
      end
    end
  end

  // A slot opened at t0 is no longer open at t0 + TIMEOUT + 2 x slots + 5
  always_comb begin
    within_bound = 1'b1;
    for (int s = 0; s < int'(Slots); s++) begin
      reopen[s] = open_valid && (open_slot == slot_t'(s));
      stamp_agrees[s] = !stamped_q[s] ||
          (STAMP_W'(u_timeout.now_q - u_timeout.u_stamp.g_flops.mem_q[s]) ==
           open_age_q[s] + 1'b1);
      if (open_q[s] && (!stamped_q[s] || ((STAMP_W + 2)'(open_age_q[s]) + 1'b1 >= bound))) begin
        within_bound = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Rounds
  // ===========================================================================

  // The harness keeps its own rounds of the slot count of cycles from reset.
  // A round's reference time is its first cycle, and its start slot is the
  // oldest slot offered in the cycle before, or the last start when none is
  // offered. The close requests of a round leave three cycles behind its
  // visits, so request offset o leaves o + 3 cycles after the reference time.
  localparam int unsigned RequestLag = 3;

  slot_t       position_q;
  slot_t       start_q;
  slot_t       request_start_q;
  logic  [2:0] warm_q;
  slot_t       request_pos;
  logic        request_round;

  assign request_pos   = position_q - slot_t'(RequestLag);
  assign request_round = (position_q == slot_t'(RequestLag));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q      <= '0;
      start_q         <= '0;
      request_start_q <= '0;
      warm_q          <= '0;
    end else begin
      position_q <= position_q + 1'b1;
      if (warm_q != 3'd7) begin
        warm_q <= warm_q + 1'b1;
      end
      if ((position_q == slot_t'(Slots - 1)) && stim_i[12]) begin
        start_q <= slot_t'(oldest_l1id);
      end
      if (position_q == slot_t'(RequestLag - 1)) begin
        request_start_q <= start_q;
      end
    end
  end

  // ===========================================================================
  // Slots due at the reference time
  // ===========================================================================

  // A slot is due in a round when it is open, with the same opening, at the
  // round's reference time and its age then has reached TIMEOUT. The age at
  // the reference time is the age now less the request offset less the lag.
  // Due slots are kept from the round's first request until a close request
  // other than an aged one names them or their opening ends.
  logic  [Slots-1:0]              due_q;
  logic  [Slots-1:0]              due_now;
  logic  [Slots-1:0]              asked_q;
  logic  [Slots-1:0][        1:0] asked_age_q;
  logic  [Slots-1:0][STAMP_W+1:0] ref_age;
  logic  [Slots-1:0]              ahead;
  logic                           tout_request;
  slot_t                          request_offset;

  assign tout_request   = tclose_valid && (tclose.kind == CLOSE_TIMEOUT);
  assign request_offset = close_slot - request_start_q;

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      ref_age[s] = (STAMP_W + 2)'(open_age_q[s]) + 1'b1 - (STAMP_W + 2)'(request_pos) -
          (STAMP_W + 2)'(RequestLag);
      ahead[s] = (slot_t'(s) - request_start_q) >= request_pos;
      if (request_round) begin
        due_now[s] = slot_open[s] && !reopen[s] && stamped_q[s] &&
            !ref_age[s][STAMP_W+1] && (ref_age[s] >= (STAMP_W + 2)'(timeout_q));
      end else begin
        due_now[s] = due_q[s] && slot_open[s] && !reopen[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q       <= '0;
      asked_q     <= '0;
      asked_age_q <= '0;
    end else begin
      due_q <= due_now;
      for (int s = 0; s < int'(Slots); s++) begin
        if (asked_q[s] && (asked_age_q[s] != 2'd3)) begin
          asked_age_q[s] <= asked_age_q[s] + 1'b1;
        end
        if (!slot_open[s] || reopen[s]) begin
          asked_q[s] <= 1'b0;
        end
      end
      if (close_request && slot_open[close_slot] && !reopen[close_slot]) begin
        due_q[close_slot] <= 1'b0;
        if (!asked_q[close_slot]) begin
          asked_q[close_slot]     <= 1'b1;
          asked_age_q[close_slot] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties and invariants
  // ===========================================================================

  // Order: a close request with TOUT names a slot due in its round, and no
  // slot that lies before it in the round's visit order is still due.
  // Completion: every slot due in a round has had its close request when
  // the next round's requests begin. With the round started at the oldest
  // open slot, visit order is L1ID order.
  logic order_kept;
  logic due_met;
  logic rounds_agree;
  logic [Slots-1:0] age_follows;

  always_comb begin
    order_kept = 1'b1;
    if (tout_request) begin
      if (slot_open[close_slot] && !reopen[close_slot] && !due_now[close_slot]) begin
        order_kept = 1'b0;
      end
      for (int s = 0; s < int'(Slots); s++) begin
        if (due_now[s] && ((slot_t'(s) - request_start_q) < request_offset)) begin
          order_kept = 1'b0;
        end
      end
    end
    due_met = 1'b1;
    if (request_round) begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (due_q[s] && slot_open[s] && !reopen[s]) begin
          due_met = 1'b0;
        end
      end
    end
  end

  // The sweep's rounds and pipeline follow the harness rounds, and its
  // limits follow TIMEOUT
  slot_t age_visit_q;
  slot_t check_visit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_visit_q   <= '0;
      check_visit_q <= '0;
    end else begin
      age_visit_q   <= start_q + position_q;
      check_visit_q <= age_visit_q;
    end
  end

  assign rounds_agree = (slot_t'(u_timeout.round_pos_q) == position_q) &&
      (slot_t'(u_timeout.visit_q) == start_q + position_q) &&
      (slot_t'(u_timeout.age_slot_q) == age_visit_q) &&
      (slot_t'(u_timeout.check_slot_q) == check_visit_q) &&
      ((warm_q < 3'd1) || (u_timeout.round_timeout_q == timeout_q)) &&
      ((warm_q < 3'd2) ||
       ((u_timeout.due_limit_q == timeout_q + STAMP_W'(slot_t'(position_q - slot_t'(2))) + 1'b1) &&
        (u_timeout.age_fresh_q || !stamped_q[u_timeout.age_slot_q] ||
         (u_timeout.stamp == u_timeout.u_stamp.g_flops.mem_q[u_timeout.age_slot_q])) &&
        (u_timeout.check_fresh_q || !stamped_q[u_timeout.check_slot_q] ||
         (u_timeout.check_age_q == STAMP_W'(u_timeout.now_q - 1'b1 -
                                            u_timeout.u_stamp.g_flops.mem_q[u_timeout.check_slot_q]))))) &&
      ((warm_q < 3'd3) || !tclose_valid || (close_slot == request_start_q + request_pos)) &&
      ((position_q < slot_t'(RequestLag)) || (request_start_q == start_q));

  // An open slot without a close request is not due, or due and not yet
  // passed by the requests, and was not due in the round before. A slot
  // with a close request closes at most four cycles after it.
  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      age_follows[s] = !open_q[s] || !stamped_q[s] || (warm_q < 3'd3) ||
          (asked_q[s] ?
           ((asked_age_q[s] != 2'd3) && (close_wait_q[s] != '0) &&
            (close_wait_q[s] + 3'(asked_age_q[s]) <= 3'(CloseLatency - 1)) &&
            ((STAMP_W + 2)'(open_age_q[s]) <= (STAMP_W + 2)'(timeout_q) +
             (STAMP_W + 2)'(2 * Slots + 1) + (STAMP_W + 2)'(asked_age_q[s]))) :
           ((ref_age[s][STAMP_W+1] || (ref_age[s] < (STAMP_W + 2)'(timeout_q) + (STAMP_W + 2)'(Slots))) &&
            (due_now[s] == (!ref_age[s][STAMP_W+1] && (ref_age[s] >= (STAMP_W + 2)'(timeout_q)))) &&
            (!due_now[s] || ahead[s])));
    end
  end

  assign check_o = rst_ni && (|open_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);
  f_timeout_range :
  assume property (@(posedge clk_i) (timeout_q >= STAMP_W'(Slots)) && (timeout_q <= MAX_TIMEOUT));

  f_stamp_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || (&stamp_agrees));
  f_rounds_agree :
  assert property (@(posedge clk_i) init_q || !rst_ni || rounds_agree);
  f_age_follows :
  assert property (@(posedge clk_i) init_q || !rst_ni || (&age_follows));
  f_within_bound :
  assert property (@(posedge clk_i) init_q || !rst_ni || within_bound);
  f_order_kept :
  assert property (@(posedge clk_i) init_q || !rst_ni || order_kept);
  f_due_met :
  assert property (@(posedge clk_i) init_q || !rst_ni || due_met);
`else
  a_stamp_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &stamp_agrees)
  else $error("lrb_fv_close: open time of the sweep disagrees with the slot age");

  a_rounds_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rounds_agree)
  else $error("lrb_fv_close: sweep rounds disagree with the harness rounds");

  a_age_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &age_follows)
  else $error("lrb_fv_close: slot age disagrees with its round, slots %b", ~age_follows);

  a_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) within_bound)
  else
    $error("lrb_fv_close: slot open past TIMEOUT + 2 x slots + 5 cycles, TIMEOUT %0d", timeout_q);

  a_order_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_kept)
  else $error("lrb_fv_close: TOUT for slot %0d ahead of a due slot or not due", close_slot);

  a_due_met :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_met)
  else $error("lrb_fv_close: a slot due in a round had no close request in it");
`endif

endmodule
