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
  typedef logic [L1ID_W-MultipleBits-1:0] upper_t;

  slot_t                   slot_q;
  l1id_t                   l1id_q;
  l1id_t                   base_q;
  slot_t                   group_base;
  slot_t                   next_base;
  offset_t                 offset;
  logic    [GroupSize-1:0] group_open;
  logic    [GroupSize-1:0] group_hold;
  logic    [GroupSize-1:0] stop;
  logic    [GroupSize-1:0] earlier;
  logic    [  GroupSize:0] pick;
  logic                    found;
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

  // First stop as a one-hot pick, the last bit standing for the next
  // group's base. A one-hot select keeps the encoder off the L1ID path.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int b = 0; b < int'(GroupSize); b++) begin
      earlier[b] = seen;
      seen |= stop[b];
    end
  end

  assign found = |stop;
  assign pick  = {!found, stop & ~earlier};

  // With a single group the next base is the pointer's own slot 0, and the
  // pointer stays there rather than stepping a whole round of slots.
  assign step  = active_i && (found ? !stop[offset] : (next_base != slot_q));

  // ==========================================================================
  // Candidate pointers
  // ==========================================================================

  // Consecutive slots hold L1IDs N apart. The L1ID of every slot position
  // in the group and of the next group's base is formed from the group's
  // base and registered multiples of N while the scan runs. A multiple is
  // narrower than an L1ID, so only its low bits are added and the upper
  // bits take the base or one shared increment of it.
  multiple_t multiple_q[GroupSize+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (multiple_q[b]) multiple_q[b] <= multiple_t'(b);
    end else begin
      foreach (multiple_q[b]) multiple_q[b] <= multiple_t'(b) * multiple_t'(chip_i.count);
    end
  end

  upper_t                  base_upper;
  upper_t                  base_upper_next;
  logic                    base_upper_last;
  logic   [MultipleBits:0] lower_sum       [GroupSize+1];
  l1id_t                   position        [GroupSize+1];
  logic   [   GroupSize:0] position_wrap;
  l1id_t                   candidate_l1id  [GroupSize+1];
  slot_t                   candidate_slot  [GroupSize+1];
  l1id_t                   candidate_base  [GroupSize+1];

  assign base_upper      = base_q[L1ID_W-1:MultipleBits];
  assign base_upper_next = base_upper + upper_t'(1);
  assign base_upper_last = &base_upper;

  // A step past the last L1ID restarts the pointer at slot 0 with L1ID k,
  // because the quotient restarts there. The slots it passes on the way
  // hold events from before the wrap, older than the pointer, so none is
  // open.
  always_comb begin
    for (int b = 0; b <= int'(GroupSize); b++) begin
      lower_sum[b] = {1'b0, base_q[MultipleBits-1:0]} + {1'b0, multiple_q[b]};
      position[b] = {
        lower_sum[b][MultipleBits] ? base_upper_next : base_upper, lower_sum[b][MultipleBits-1:0]
      };
      position_wrap[b] = lower_sum[b][MultipleBits] && base_upper_last;
      if (position_wrap[b]) begin
        candidate_l1id[b] = L1ID_W'(chip_i.index);
        candidate_slot[b] = '0;
        candidate_base[b] = L1ID_W'(chip_i.index);
      end else if (b == int'(GroupSize)) begin
        candidate_l1id[b] = position[b];
        candidate_slot[b] = next_base;
        candidate_base[b] = position[b];
      end else begin
        candidate_l1id[b] = position[b];
        candidate_slot[b] = group_base | slot_t'(b);
        candidate_base[b] = base_q;
      end
    end
  end

  l1id_t next_l1id;
  slot_t next_slot;
  l1id_t next_group_l1id;
  l1id_t set_base;

  always_comb begin
    next_l1id       = '0;
    next_slot       = '0;
    next_group_l1id = '0;
    for (int b = 0; b <= int'(GroupSize); b++) begin
      next_l1id |= candidate_l1id[b] & {L1ID_W{pick[b]}};
      next_slot |= candidate_slot[b] & {SlotBits{pick[b]}};
      next_group_l1id |= candidate_base[b] & {L1ID_W{pick[b]}};
    end
  end

  // Base of a set pointer's group, split in the same way
  upper_t                  set_upper;
  logic   [MultipleBits:0] set_lower;

  assign set_upper = set_l1id_i[L1ID_W-1:MultipleBits];
  assign set_lower = {1'b0, set_l1id_i[MultipleBits-1:0]} -
      {1'b0, multiple_q[position_t'(offset_t'(set_slot_i))]};
  assign set_base = {
    set_lower[MultipleBits] ? set_upper - upper_t'(1) : set_upper, set_lower[MultipleBits-1:0]
  };

  // ==========================================================================
  // Pointer
  // ==========================================================================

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
      slot_q <= next_slot;
      l1id_q <= next_l1id;
      base_q <= next_group_l1id;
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

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pick))
  else $error("lrb_assemble_oldest: scan pick %b not one-hot", pick);
`endif

endmodule
