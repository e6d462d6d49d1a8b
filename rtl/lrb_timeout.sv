// ============================================================================
// lrb_timeout.sv
// Slot open times and the timeout sweep
// ============================================================================

module lrb_timeout
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type tclose_t = lrb_pkg::tclose_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [STAMP_W-1:0] timeout_i,

    // Slot openings and state from the assembler
    input logic                 open_valid_i,
    input logic [   SLOT_W-1:0] open_slot_i,
    input logic [CFG.slots-1:0] slot_open_i,
    input logic [CFG.slots-1:0] slot_cover_i,
    input logic                 oldest_valid_i,
    input logic [   SLOT_W-1:0] oldest_slot_i,

    // Close requests into the slot pipeline
    output logic    tclose_valid_o,
    input  logic    tclose_ready_i,
    output tclose_t tclose_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned SlotBits = $clog2(Slots);

  typedef logic [SlotBits-1:0] slot_t;

  // ==========================================================================
  // Cycle counter and open times
  // ==========================================================================

  logic  [STAMP_W-1:0] now_q;
  logic  [STAMP_W-1:0] stamp;
  slot_t               visit_q;
  slot_t               open_slot;

  assign open_slot = slot_t'(open_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  lrb_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .clk_i  (clk_i),
      .we_i   (open_valid_i),
      .waddr_i(open_slot),
      .wdata_i(now_q),
      .re_i   (1'b1),
      .raddr_i(visit_q),
      .rdata_o(stamp)
  );

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // A round visits every slot once, one per cycle, and the next round starts
  // at the oldest open slot. TIMEOUT is taken in the first cycle of a round.
  slot_t               round_pos_q;
  logic                round_end;
  logic  [STAMP_W-1:0] round_timeout_q;

  assign round_end = (round_pos_q == slot_t'(Slots - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_pos_q     <= '0;
      visit_q         <= '0;
      round_timeout_q <= '0;
    end else begin
      round_pos_q <= round_pos_q + 1'b1;
      if (round_end && oldest_valid_i) begin
        visit_q <= slot_t'(oldest_slot_i);
      end else begin
        visit_q <= visit_q + 1'b1;
      end
      if (round_pos_q == '0) begin
        round_timeout_q <= timeout_i;
      end
    end
  end

  // ==========================================================================
  // Sweep pipeline
  // ==========================================================================

  // A slot opened while its visit is in flight has a stamp that the read
  // missed. Such a visit is taken as fresh and closes nothing on time.
  //
  // A slot is overdue in a round when its age in the round's first cycle
  // reaches the round's TIMEOUT, so that slots falling due during a round
  // wait for the next one and every round closes in visit order. The check
  // of the visit at offset o sees the age o + 1 cycles after that first
  // cycle, and its limit grows by one a cycle to match.
  slot_t               age_slot_q;
  logic                age_fresh_q;
  slot_t               check_slot_q;
  logic                check_fresh_q;
  logic  [STAMP_W-1:0] check_age_q;
  logic                fresh_read;
  logic                fresh_age;
  logic                fresh_check;
  logic                overdue;
  logic                aged;
  logic  [STAMP_W-1:0] aged_limit_q;
  logic  [STAMP_W-1:0] due_limit_q;
  logic                close_open;
  logic                close_cover;

  assign fresh_read  = open_valid_i && (open_slot == visit_q);
  assign fresh_age   = age_fresh_q || (open_valid_i && (open_slot == age_slot_q));
  assign fresh_check = check_fresh_q || (open_valid_i && (open_slot == check_slot_q));

  // Only the slot numbers are reset, so that the first checks after a reset
  // read a known slot, which is not open
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_slot_q   <= '0;
      check_slot_q <= '0;
    end else begin
      age_slot_q   <= visit_q;
      check_slot_q <= age_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_limit_q <= '0;
    end else if (round_pos_q == slot_t'(1)) begin
      due_limit_q <= round_timeout_q + 1'b1;
    end else begin
      due_limit_q <= due_limit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    aged_limit_q  <= ((round_timeout_q >> 2) > STAMP_W'(Slots)) ?
        round_timeout_q - (round_timeout_q >> 2) :
        (round_timeout_q > STAMP_W'(Slots)) ? round_timeout_q - STAMP_W'(Slots) : '0;
    age_fresh_q <= fresh_read;
    check_fresh_q <= fresh_age;
    check_age_q <= now_q - stamp;
  end

  assign overdue     = !fresh_check && (check_age_q >= due_limit_q);
  assign aged        = !fresh_check && (check_age_q >= aged_limit_q);
  assign close_open  = slot_open_i[check_slot_q];
  assign close_cover = slot_cover_i[check_slot_q];

  // Close request. A slot is aged from three quarters of its timeout, or a
  // round before it for short timeouts, so that the visit of the round
  // before its close finds it aged.
  tclose_t tclose_q;
  logic    tclose_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tclose_valid_q <= 1'b0;
      tclose_q       <= '0;
    end else begin
      tclose_valid_q <= close_open && (close_cover || aged || overdue);
      tclose_q.slot  <= SLOT_W'(check_slot_q);
      if (close_cover) begin
        tclose_q.kind <= CLOSE_COMPLETE;
      end else if (overdue) begin
        tclose_q.kind <= CLOSE_TIMEOUT;
      end else begin
        // Three quarters of the timeout, for held fragments of that event
        tclose_q.kind <= close_kind_e'(lrb_assemble_pkg::CLOSE_AGED);
      end
    end
  end

  assign tclose_valid_o = tclose_valid_q;
  assign tclose_o       = tclose_q;

  // Slot bits above the slot count are zero in the smaller configurations
  /* verilator lint_off UNUSED */
  logic unused_slot_bits;
  assign unused_slot_bits = ^oldest_slot_i;
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The assembler takes a close request in the cycle it is offered, so the
  // sweep never waits and the closure bound holds.
  a_tclose_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tclose_valid_o |-> tclose_ready_i)
  else $error("lrb_timeout: close request for slot %0d not taken", tclose_o.slot);

  a_open_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_valid_i |-> (32'(open_slot_i) < Slots))
  else $error("lrb_timeout: open slot %0d past %0d slots", open_slot_i, Slots);

  a_timeout_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_i <= MAX_TIMEOUT)
  else $error("lrb_timeout: timeout %0d past the maximum", timeout_i);

  a_slots_power_of_two :
  assert property (@(posedge clk_i) (Slots & (Slots - 1)) == 0)
  else $error("lrb_timeout: %0d slots is not a power of two", Slots);
`endif

endmodule
