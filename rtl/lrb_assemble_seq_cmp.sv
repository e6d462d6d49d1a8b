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
    input logic clk_i,
    input logic rst_ni,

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
  l1id_t past_ref;
  l1id_t past_prev;
  l1id_t ecr_next;

  assign dist_last = l1id_sub(l1id_i, last_i);
  assign dist_ref  = l1id_sub(l1id_i, ref_i);
  assign dist_prev = l1id_sub(l1id_i, prev_i);
  assign past_ref  = l1id_sub(ref_i, last_i);
  assign past_prev = l1id_sub(prev_i, last_i);
  assign ecr_next  = {ecr_i[L1ID_W-1-:8], 24'd1};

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
    rel_o.ecr_next = (l1id_i == ecr_next);
    rel_o.held_ecr_next = (held_i == ecr_next);
    rel_o.ecr_window = in_window(ecr_i, ref_i, ref_up_i, ref_down_i);
    rel_o.ecr_window_prev = in_window(ecr_i, prev_i, prev_up_i, prev_down_i);
    rel_o.ecr_window_old = in_window(ecr_i, old_i, old_up_i, old_down_i);
    rel_o.ecr_ecr_start =
        ecr_start(ecr_i[L1ID_W-1-:8], ecr_i[L1ID_W-9:SlotBits], ref_i[L1ID_W-1-:8]);
    rel_o.ecr_ecr_start_prev =
        ecr_start(ecr_i[L1ID_W-1-:8], ecr_i[L1ID_W-9:SlotBits], prev_i[L1ID_W-1-:8]);
    rel_o.ref_past = !past_ref[L1ID_W-1] && (past_ref != '0);
    rel_o.ref_past_prev = !past_prev[L1ID_W-1] && (past_prev != '0);
    rel_o.step = step_i;
    rel_o.ecr_first = ecr_i;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The window is checked against plain subtraction both ways, wherever the
  // stepped blocks of its reference are up to date. Operands not yet written
  // after reset are skipped. These checks run in simulation only.
`ifndef SYNTHESIS
  localparam l1id_t Slots = l1id_t'(CFG.slots);
  localparam l1id_t Half = l1id_t'(1) << (L1ID_W - 1);

  function automatic logic near(l1id_t a, l1id_t b);
    return ((a - b) < Slots) || ((b - a) < Slots);
  endfunction

  function automatic logic newer(l1id_t a, l1id_t b);
    return (a != b) && ((a - b) < Half);
  endfunction

  function automatic logic blocks_ok(block_t b, block_t b_up, block_t b_down);
    return (b_up == b + 1'b1) && (b_down == b - 1'b1);
  endfunction

  logic       known;
  logic       ref_blocks_ok;
  logic       prev_blocks_ok;
  logic       want_ahead;
  logic [2:0] want_order;
  logic [3:0] want_window;
  logic [3:0] got_window;
  logic [1:0] want_window_prev;
  logic [1:0] got_window_prev;
  logic       want_ecr_start;
  logic       ok_one_distance;
  logic       ok_step;
  logic       ok_ahead;
  logic       ok_held;
  logic       ok_order;
  logic       ok_window;
  logic       ok_window_prev;
  logic       ok_ecr_start;
  logic       ok_past;
  logic       ok_ecr_next;

  assign known = !$isunknown(
      {l1id_i, tag_i, last_i, step_i, held_next_i, held_i, ref_i, ref_up_i, ref_down_i, prev_i}
  );
  assign ref_blocks_ok = blocks_ok(ref_i[L1ID_W-1:SlotBits], ref_up_i, ref_down_i);
  assign prev_blocks_ok = blocks_ok(prev_i[L1ID_W-1:SlotBits], prev_up_i, prev_down_i);
  assign want_ahead = newer(l1id_i, last_i) && ((l1id_i - last_i) > 1);
  assign want_order = {newer(l1id_i, ref_i), newer(ref_i, l1id_i), newer(l1id_i, prev_i)};
  assign want_window = {
    near(l1id_i, ref_i), near(step_i, ref_i), near(last_i, ref_i), near(tag_i, ref_i)
  };
  assign got_window = {rel_o.in_window, rel_o.step_window, rel_o.last_window, rel_o.tag_window};
  assign want_window_prev = {near(l1id_i, prev_i), near(tag_i, prev_i)};
  assign got_window_prev = {rel_o.in_window_prev, rel_o.tag_window_prev};
  assign want_ecr_start = (l1id_i[L1ID_W-1-:8] == ref_i[L1ID_W-1-:8] + 8'd1) &&
      (l1id_i[L1ID_W-9:0] < (L1ID_W - 8)'(CFG.slots));

  assign ok_one_distance = !known || (!(rel_o.same && rel_o.next) && !(rel_o.ahead && (rel_o.same ||
      rel_o.next)) && (!rel_o.skip2 || rel_o.ahead) && (rel_o.same == (l1id_i == last_i)));
  assign ok_step = !known || (step_i != last_i + 1'b1) || (rel_o.next == (l1id_i == step_i));
  assign ok_ahead = !known || (rel_o.ahead == want_ahead);
  assign ok_held = !known || (held_next_i != held_i + 1'b1) || !(rel_o.held_same &&
      rel_o.held_next);
  assign ok_order = !known || ((rel_o.ref_newer == want_order[2]) && !(rel_o.ref_newer &&
      want_order[1]) && (rel_o.ref_newer_prev == want_order[0]));
  assign ok_window = !known || !ref_blocks_ok || (got_window == want_window);
  assign ok_window_prev = !known || !prev_blocks_ok || (got_window_prev == want_window_prev);
  assign ok_ecr_start = !known || (rel_o.ecr_start == want_ecr_start);
  assign ok_past = !known || ((rel_o.ref_past == newer(
      ref_i, last_i
  )) && (rel_o.ref_past_prev == newer(
      prev_i, last_i
  )));
  assign ok_ecr_next = !known || (ecr_i != {last_i[L1ID_W-1-:8] + 8'd1, 24'd0}) ||
      ((rel_o.ecr_next == (l1id_i == ecr_i + 1'b1)) &&
       (rel_o.held_ecr_next == (held_i == ecr_i + 1'b1)) &&
       (!ref_blocks_ok || (rel_o.ecr_window == near(
      ecr_i, ref_i
  ))));

  a_cmp_one_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_one_distance)
  else $error("lrb_assemble_seq_cmp: L1ID judged at two distances from L");

  a_cmp_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_step)
  else $error("lrb_assemble_seq_cmp: L1ID after L misjudged");

  a_cmp_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_ahead)
  else $error("lrb_assemble_seq_cmp: L1ID ahead of L misjudged");

  a_cmp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_held)
  else $error("lrb_assemble_seq_cmp: L1ID both equal to and after the held one");

  a_cmp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_order)
  else $error("lrb_assemble_seq_cmp: L1ID ordered wrongly against the reference");

  a_cmp_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_window)
  else $error("lrb_assemble_seq_cmp: window of the reference misjudged");

  a_cmp_window_prev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_window_prev)
  else $error("lrb_assemble_seq_cmp: window of the previous decision misjudged");

  a_cmp_ecr_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_ecr_start)
  else $error("lrb_assemble_seq_cmp: start after an ECR misjudged");

  a_cmp_past :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_past)
  else $error("lrb_assemble_seq_cmp: reference ordered wrongly against L");

  a_cmp_ecr_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_ecr_next)
  else $error("lrb_assemble_seq_cmp: first L1ID after the link's ECR misjudged");
`endif

endmodule
