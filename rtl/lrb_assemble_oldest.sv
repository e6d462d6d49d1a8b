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
    input logic  clk_i,
    input logic  rst_ni,
    input chip_t chip_i,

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
    input logic                set_i,
    input logic [  L1ID_W-1:0] set_l1id_i,
    input logic [SlotBits-1:0] set_slot_i,

    output logic [SlotBits-1:0] slot_o,
    output logic [  L1ID_W-1:0] l1id_o,
    output logic                step_o,
    output logic                settled_o
);

  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned GroupSize = (Slots < 16) ? Slots : 16;
  localparam int unsigned GroupBits = $clog2(GroupSize);
  localparam int unsigned Groups = Slots / GroupSize;
  localparam int unsigned MultipleBits = GroupBits + 1 + CHIP_COUNT_W;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [GroupBits-1:0] offset_t;
  typedef logic [L1ID_W-1:0] l1id_t;
  typedef logic [MultipleBits-1:0] multiple_t;
  typedef logic [GroupBits:0] position_t;

  slot_t                   slot_q;
  l1id_t                   l1id_q;
  l1id_t                   base_q;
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
  assign step      = active_i && (next_slot != slot_q);

  // ==========================================================================
  // L1ID of the pointer
  // ==========================================================================

  // Consecutive slots hold L1IDs N apart. The L1IDs of every slot position
  // in the group and of the next group's base are added ahead of the scan
  // from registered multiples of N, so the scan result only selects one.
  multiple_t               multiple_q    [GroupSize+1];
  l1id_t                   position      [GroupSize+1];
  logic      [GroupSize:0] position_wrap;
  l1id_t                   next_l1id;
  l1id_t                   set_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (multiple_q[b]) multiple_q[b] <= multiple_t'(b);
    end else begin
      foreach (multiple_q[b]) multiple_q[b] <= multiple_t'(b) * multiple_t'(chip_i.count);
    end
  end

  always_comb begin
    for (int b = 0; b <= int'(GroupSize); b++) begin
      {position_wrap[b], position[b]} = {1'b0, base_q} + (L1ID_W + 1)'(multiple_q[b]);
    end
  end

  assign next_l1id = found ? position[position_t'(first)] : position[GroupSize];
  assign wrap      = found ? position_wrap[position_t'(first)] : position_wrap[GroupSize];
  assign set_base  = set_l1id_i - L1ID_W'(multiple_q[position_t'(offset_t'(set_slot_i))]);

  // A step past the last L1ID restarts the pointer at slot 0 with L1ID k,
  // because the quotient restarts there. The slots it passes on the way
  // hold events from before the wrap, older than the pointer, so none is
  // open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      l1id_q <= '0;
      base_q <= '0;
    end else if (set_i) begin
      slot_q <= set_slot_i;
      l1id_q <= set_l1id_i;
      base_q <= set_base;
    end else if (step) begin
      if (wrap) begin
        slot_q <= '0;
        l1id_q <= L1ID_W'(chip_i.index);
        base_q <= L1ID_W'(chip_i.index);
      end else begin
        slot_q <= next_slot;
        l1id_q <= next_l1id;
        if (!found) base_q <= next_l1id;
      end
    end
  end

  assign slot_o    = slot_q;
  assign l1id_o    = l1id_q;
  assign step_o    = step && !set_i;
  assign settled_o = !active_i || group_open[offset];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step && !set_i) |=> (l1id_o - $past(
      l1id_o
  )) <= (GroupSize + 1) * chip_i.count)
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
