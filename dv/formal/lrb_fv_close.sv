// =============================================================================
// lrb_fv_close.sv
// Slot closure bound of the timeout sweep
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
  localparam int unsigned Margin = 16;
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

  assign bound = (STAMP_W + 2)'(timeout_q) + (STAMP_W + 2)'(Slots) + (STAMP_W + 2)'(Margin);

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
      .oldest_l1id_i (oldest_l1id),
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

  // A slot opened at t0 is no longer open at t0 + TIMEOUT + slots + 16
  always_comb begin
    within_bound = 1'b1;
    for (int s = 0; s < int'(Slots); s++) begin
      stamp_agrees[s] = !stamped_q[s] ||
          (STAMP_W'(u_timeout.now_q - u_timeout.u_stamp.g_flops.mem_q[s]) ==
           open_age_q[s] + 1'b1);
      if (open_q[s] && (!stamped_q[s] || ((STAMP_W + 2)'(open_age_q[s]) + 1'b1 >= bound))) begin
        within_bound = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Sweep visits
  // ===========================================================================

  // A round visits every slot once, one per cycle from its start slot, so a
  // slot visited at offset o of the round was visited round_pos - o cycles
  // ago, and one not yet visited in this round less than a round before
  // this round began. The check of a visit comes two cycles later, and the
  // checks follow the same rounds two cycles behind once the pipeline has
  // filled after reset. An open slot keeps its age within TIMEOUT plus the
  // cycles since a check last found it not overdue. A check that finds it
  // overdue dooms it: its close request leaves in the next cycle and closes
  // it CloseLatency cycles later.
  logic  [Slots-1:0][4:0] since_visit_q;
  logic  [Slots-1:0][4:0] since_check_q;
  logic  [Slots-1:0][4:0] since_ok_q;
  logic  [Slots-1:0]      doomed_q;
  logic  [      1:0]      warm_q;
  logic  [Slots-1:0][2:0] doom_age_q;
  logic  [Slots-1:0]      visit_regular;
  logic  [Slots-1:0]      age_follows;
  slot_t                  round_start;
  slot_t                  round_pos;
  slot_t                  check_slot;
  slot_t                  check_pos;
  slot_t                  check_start;
  logic                   check_overdue;

  assign round_pos     = slot_t'(u_timeout.round_pos_q);
  assign round_start   = slot_t'(u_timeout.visit_q) - round_pos;
  assign check_slot    = slot_t'(u_timeout.check_slot_q);
  assign check_pos     = round_pos - slot_t'(2);
  assign check_start   = check_slot - check_pos;
  assign check_overdue = u_timeout.overdue && u_timeout.close_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_visit_q <= '0;
      since_check_q <= '0;
      since_ok_q    <= '0;
      doomed_q      <= '0;
      doom_age_q    <= '0;
      warm_q        <= '0;
    end else begin
      if (warm_q != 2'd3) begin
        warm_q <= warm_q + 1'b1;
      end
      for (int s = 0; s < int'(Slots); s++) begin
        if (slot_t'(u_timeout.visit_q) == slot_t'(s)) begin
          since_visit_q[s] <= '0;
        end else if (since_visit_q[s] != '1) begin
          since_visit_q[s] <= since_visit_q[s] + 1'b1;
        end
        if (check_slot == slot_t'(s)) begin
          since_check_q[s] <= '0;
        end else if (since_check_q[s] != '1) begin
          since_check_q[s] <= since_check_q[s] + 1'b1;
        end
        // Doomed from the first check that found the slot overdue
        if (!slot_open[s] || (open_valid && (open_slot == slot_t'(s)))) begin
          doomed_q[s] <= 1'b0;
        end else if ((check_slot == slot_t'(s)) && check_overdue && !doomed_q[s]) begin
          doomed_q[s]   <= 1'b1;
          doom_age_q[s] <= '0;
        end else if (doomed_q[s] && (doom_age_q[s] != '1)) begin
          doom_age_q[s] <= doom_age_q[s] + 1'b1;
        end
        if (!slot_open[s] || (open_valid && (open_slot == slot_t'(s))) ||
            ((check_slot == slot_t'(s)) && !check_overdue)) begin
          since_ok_q[s] <= '0;
        end else if (since_ok_q[s] != '1) begin
          since_ok_q[s] <= since_ok_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      slot_t offset;
      slot_t check_offset;
      offset = slot_t'(s) - round_start;
      check_offset = slot_t'(s) - check_start;
      visit_regular[s] = ((offset < round_pos) ?
          (32'(since_visit_q[s]) == 32'(round_pos) - 32'(offset) - 1) :
          (32'(since_visit_q[s]) <= 32'(round_pos) + Slots - 1)) &&
          ((warm_q != 2'd3) ? (32'(since_check_q[s]) <= 32'(warm_q)) :
          (check_offset < check_pos) ?
          (32'(since_check_q[s]) <= 32'(check_pos) - 32'(check_offset) - 1) :
          (32'(since_check_q[s]) <= 32'(check_pos) + Slots - 1));
      age_follows[s] = !open_q[s] || !stamped_q[s] ||
          (((STAMP_W + 2)'(open_age_q[s]) <= (STAMP_W + 2)'(timeout_q) + (STAMP_W + 2)'(since_ok_q[s])) &&
           (!doomed_q[s] ? (since_ok_q[s] <= since_check_q[s]) :
            ((32'(since_ok_q[s]) <= 32'(doom_age_q[s]) + 2 * Slots + 3) &&
             ((doom_age_q[s] == '0) ?
              (close_request && (close_slot == slot_t'(s))) :
              ((close_wait_q[s] != '0) &&
               (32'(close_wait_q[s]) + 32'(doom_age_q[s]) <= CloseLatency))))));
    end
  end

  assign check_o = rst_ni && (|open_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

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
  f_within_bound :
  assert property (@(posedge clk_i) init_q || !rst_ni || within_bound);
  f_visit_regular :
  assert property (@(posedge clk_i) init_q || !rst_ni || (&visit_regular));
  f_age_follows :
  assert property (@(posedge clk_i) init_q || !rst_ni || (&age_follows));
`else
  a_stamp_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &stamp_agrees)
  else $error("lrb_fv_close: open time of the sweep disagrees with the slot age");

  a_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) within_bound)
  else $error("lrb_fv_close: slot open past TIMEOUT + slots + 16 cycles, TIMEOUT %0d", timeout_q);

  a_visit_regular :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &visit_regular)
  else $error("lrb_fv_close: a slot missed its visit in a round");

  a_age_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &age_follows)
  else $error("lrb_fv_close: a slot stayed open after a check found it overdue");
`endif

endmodule
