// ============================================================================
// lrb_assemble_seq_cmp.sv
// Compare stage of the L1ID sequence rules
// ============================================================================

module lrb_assemble_seq_cmp
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    localparam int unsigned SlotBits = $clog2(CFG.slots),
    localparam int unsigned BlockBits = L1ID_W - SlotBits
) (
    // Incoming L1ID and the tag of its slot
    input logic [L1ID_W-1:0] l1id_i,
    input logic [L1ID_W-1:0] tag_i,

    // The link's L, L + 1, first L1ID after its next ECR, and its held L1ID
    // with the two that follow it
    input logic [L1ID_W-1:0] last_i,
    input logic [L1ID_W-1:0] step_i,
    input logic [L1ID_W-1:0] ecr_i,
    input logic [L1ID_W-1:0] held_next_i,
    input logic [L1ID_W-1:0] held_i,
    input logic [L1ID_W-1:0] held_ecr_i,

    // References with their slot-count blocks either side
    input logic [   L1ID_W-1:0] ref_i,
    input logic [BlockBits-1:0] ref_up_i,
    input logic [BlockBits-1:0] ref_down_i,
    input logic [   L1ID_W-1:0] old_i,
    input logic [BlockBits-1:0] old_up_i,
    input logic [BlockBits-1:0] old_down_i,
    input logic [   L1ID_W-1:0] prev_i,
    input logic [BlockBits-1:0] prev_up_i,
    input logic [BlockBits-1:0] prev_down_i,
    input logic [   L1ID_W-1:0] voted_i,
    input logic [BlockBits-1:0] voted_up_i,
    input logic [BlockBits-1:0] voted_down_i,

    output seq_rel_t rel_o
);

  typedef logic [L1ID_W-1:0] l1id_t;
  typedef logic [BlockBits-1:0] block_t;

  // Less than a slot count apart. The slot-count blocks of b either side are
  // kept stepped in flops, so no carry chain runs through the compare.
  function automatic logic in_window(l1id_t a, l1id_t b, block_t b_up, block_t b_down);
    return (a[L1ID_W-1:SlotBits] == b[L1ID_W-1:SlotBits]) ||
        ((a[L1ID_W-1:SlotBits] == b_up) && (a[SlotBits-1:0] < b[SlotBits-1:0])) ||
        ((a[L1ID_W-1:SlotBits] == b_down) && (a[SlotBits-1:0] > b[SlotBits-1:0]));
  endfunction

  // The first slot count of L1IDs after the next ECR
  function automatic logic ecr_start(logic [7:0] a_ecr, logic [L1ID_W-9:SlotBits] a_count,
                                     logic [7:0] b_ecr);
    return (a_ecr == b_ecr + 8'd1) && (a_count == '0);
  endfunction

  l1id_t dist_last;
  l1id_t dist_ref;
  l1id_t dist_prev;

  assign dist_last = l1id_sub(l1id_i, last_i);
  assign dist_ref  = l1id_sub(l1id_i, ref_i);
  assign dist_prev = l1id_sub(l1id_i, prev_i);

  always_comb begin
    rel_o.next = (dist_last == l1id_t'(1));
    rel_o.ecr = (l1id_i == ecr_i);
    rel_o.same = (dist_last == '0);
    rel_o.ahead = !dist_last[L1ID_W-1] && (dist_last[L1ID_W-2:1] != '0);
    rel_o.skip2 = (dist_last == l1id_t'(2));
    rel_o.held_next = (l1id_i == held_next_i);
    rel_o.held_same = (l1id_i == held_i);
    rel_o.held_ecr = (l1id_i == held_ecr_i);
    rel_o.in_window = in_window(l1id_i, ref_i, ref_up_i, ref_down_i);
    rel_o.in_window_prev = in_window(l1id_i, prev_i, prev_up_i, prev_down_i);
    rel_o.step_window = in_window(step_i, ref_i, ref_up_i, ref_down_i);
    rel_o.step_window_prev = in_window(step_i, prev_i, prev_up_i, prev_down_i);
    rel_o.last_window = in_window(last_i, ref_i, ref_up_i, ref_down_i);
    rel_o.last_window_prev = in_window(last_i, prev_i, prev_up_i, prev_down_i);
    rel_o.in_window_old = in_window(l1id_i, old_i, old_up_i, old_down_i);
    rel_o.ecr_start = ecr_start(l1id_i[L1ID_W-1-:8], l1id_i[L1ID_W-9:SlotBits], ref_i[L1ID_W-1-:8]);
    rel_o.ecr_start_prev =
        ecr_start(l1id_i[L1ID_W-1-:8], l1id_i[L1ID_W-9:SlotBits], prev_i[L1ID_W-1-:8]);
    rel_o.step_window_old = in_window(step_i, old_i, old_up_i, old_down_i);
    rel_o.last_window_old = in_window(last_i, old_i, old_up_i, old_down_i);
    rel_o.ref_newer = !dist_ref[L1ID_W-1] && (dist_ref != '0);
    rel_o.ref_newer_prev = !dist_prev[L1ID_W-1] && (dist_prev != '0);
    rel_o.tag_window = in_window(tag_i, ref_i, ref_up_i, ref_down_i);
    rel_o.tag_window_prev = in_window(tag_i, prev_i, prev_up_i, prev_down_i);
    rel_o.tag_window_old = in_window(tag_i, old_i, old_up_i, old_down_i);
    rel_o.tag_ecr_start =
        ecr_start(tag_i[L1ID_W-1-:8], tag_i[L1ID_W-9:SlotBits], ref_i[L1ID_W-1-:8]);
    rel_o.tag_ecr_start_prev =
        ecr_start(tag_i[L1ID_W-1-:8], tag_i[L1ID_W-9:SlotBits], prev_i[L1ID_W-1-:8]);
    rel_o.tag_window_voted = in_window(tag_i, voted_i, voted_up_i, voted_down_i);
    rel_o.step = step_i;
  end

endmodule
