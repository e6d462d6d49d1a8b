// ============================================================================
// lrb_assemble_oldest.sv
// Pointer to the oldest open slot
// ============================================================================

module lrb_assemble_oldest
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    localparam int unsigned SlotBits = $clog2(CFG.slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Open slots as stored, and the table's write on its way to them
    input logic [CFG.slots-1:0] stored_open_i,
    input logic                 write_valid_i,
    input logic [ SlotBits-1:0] write_slot_i,
    input logic                 write_open_i,
    input logic                 active_i,

    // Slots of operations that have compared against the pointer but not
    // yet written their slot
    input logic [1:0]               hold_valid_i,
    input logic [1:0][SlotBits-1:0] hold_slot_i,

    // A slot opened behind the pointer, or the first one opened
    input logic              set_i,
    input logic [L1ID_W-1:0] set_l1id_i,

    output logic [SlotBits-1:0] slot_o,
    output logic [  L1ID_W-1:0] l1id_o,
    output logic                step_o,
    output logic                settled_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned GroupSize = (Slots < 16) ? Slots : 16;
  localparam int unsigned GroupBits = $clog2(GroupSize);
  localparam int unsigned Groups = Slots / GroupSize;
  localparam int unsigned HighBits = L1ID_W - SlotBits;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [GroupBits-1:0] offset_t;

  slot_t                   slot_q;
  logic    [ HighBits-1:0] high_q;
  slot_t                   group_base;
  slot_t                   next_base;
  offset_t                 offset;
  logic    [GroupSize-1:0] group_open;
  logic    [GroupSize-1:0] group_hold;
  logic    [GroupSize-1:0] stop;
  logic                    found;
  offset_t                 first;
  slot_t                   next_slot;
  logic                    wrap;
  logic                    step;

  // ==========================================================================
  // Scan of one group of slots per cycle
  // ==========================================================================

  // The pointer passes slots that are not open, stopping at the first open
  // one. It never passes a slot held by an operation in flight, because
  // that operation decided against the pointer as it was.
  assign group_base = slot_q & ~slot_t'(GroupSize - 1);
  assign next_base  = group_base + slot_t'(GroupSize);
  assign offset     = offset_t'(slot_q);

  // The group is read from the stored states and the table's pending write
  // is laid over it here, so that write reaches sixteen bits rather than
  // every slot ahead of the group select.
  logic [GroupSize-1:0] stored_group;

  if (Groups > 1) begin : g_groups
    logic [Groups-1:0][GroupSize-1:0] open_by_group;

    assign open_by_group = stored_open_i;
    assign stored_group  = open_by_group[slot_q[SlotBits-1:GroupBits]];
  end else begin : g_one_group
    assign stored_group = stored_open_i;
  end

  always_comb begin
    group_open = stored_group;
    if (write_valid_i && ((write_slot_i & ~slot_t'(GroupSize - 1)) == group_base)) begin
      group_open[offset_t'(write_slot_i)] = write_open_i;
    end
  end

  always_comb begin
    group_hold = '0;
    for (int h = 0; h < 2; h++) begin
      if (hold_valid_i[h] && ((hold_slot_i[h] & ~slot_t'(GroupSize - 1)) == group_base)) begin
        group_hold[offset_t'(hold_slot_i[h])] = 1'b1;
      end
    end
  end

  assign stop = (group_open | group_hold) & ({GroupSize{1'b1}} << offset);

  always_comb begin
    found = 1'b0;
    first = '0;
    for (int b = int'(GroupSize) - 1; b >= 0; b--) begin
      if (stop[b]) begin
        found = 1'b1;
        first = offset_t'(b);
      end
    end
  end

  assign next_slot = found ? (group_base | slot_t'(first)) : next_base;
  assign wrap      = !found && (next_base == '0);
  assign step      = active_i && (next_slot != slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      high_q <= '0;
    end else if (set_i) begin
      slot_q <= slot_t'(set_l1id_i);
      high_q <= set_l1id_i[L1ID_W-1:SlotBits];
    end else if (step) begin
      slot_q <= next_slot;
      if (wrap) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  assign slot_o    = slot_q;
  assign l1id_o    = {high_q, slot_q};
  assign step_o    = step && !set_i;
  assign settled_o = !active_i || group_open[offset];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step && !set_i) |=> (l1id_o - $past(
      l1id_o
  )) <= GroupSize)
  else $error("lrb_assemble_oldest: pointer moved by more than one group");

  logic open_now;

  assign open_now = (write_valid_i && (write_slot_i == slot_q)) ? write_open_i :
      stored_open_i[slot_q];

  a_stop_at_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active_i && open_now) |-> !step)
  else $error("lrb_assemble_oldest: pointer leaves open slot %0d", slot_q);

  a_stop_at_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (active_i && ((hold_valid_i[0] && (hold_slot_i[0] == slot_q)) ||
                    (hold_valid_i[1] && (hold_slot_i[1] == slot_q)))) |-> !step)
  else $error("lrb_assemble_oldest: pointer leaves held slot %0d", slot_q);
`endif

endmodule
