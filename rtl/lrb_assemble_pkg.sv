// ============================================================================
// lrb_assemble_pkg.sv
// Slot states and pipeline operations of the assembler
// ============================================================================

package lrb_assemble_pkg;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_OPEN     = 2'd1,
    SLOT_QUEUED   = 2'd2,
    SLOT_RELEASED = 2'd3
  } slot_state_e;

  typedef enum logic [1:0] {
    OP_COMMIT  = 2'd0,
    OP_CLOSE   = 2'd1,
    OP_RELEASE = 2'd2,
    OP_AGED    = 2'd3
  } op_kind_e;

  // Held fragment of a link
  typedef enum logic [2:0] {
    HOLD_NONE,
    HOLD_AHEAD,
    HOLD_VOTE,
    HOLD_TAKEN,
    HOLD_LAPSED,
    HOLD_NEXT,
    HOLD_BACK
  } hold_kind_e;

  // Sequence rule applied at the decision stage
  typedef enum logic [2:0] {
    ACT_SLOT,
    ACT_HOLD,
    ACT_VOTE,
    ACT_RESOLVE,
    ACT_STEP,
    ACT_DROP,
    ACT_BLOCK,
    ACT_DUP
  } act_e;

  // Close request kind of a slot at three quarters of its timeout
  localparam logic [1:0] CLOSE_AGED = 2'd2;

  // Relations of a commit's L1ID to its link's sequence, found one stage
  // ahead of the decision
  typedef struct packed {
    logic next;
    logic ecr;
    logic same;
    logic ahead;
    logic skip2;
    logic held_next;
    logic held_same;
    logic held_ecr;
    logic in_window;
    logic in_window_prev;
    logic step_window;
    logic step_window_prev;
    logic last_window;
    logic last_window_prev;
    logic in_window_old;
    logic ecr_start;
    logic ecr_start_prev;
    logic step_window_old;
    logic last_window_old;
    logic ref_newer;
    logic ref_newer_prev;
    logic tag_window;
    logic tag_window_prev;
    logic tag_window_old;
    logic tag_ecr_start;
    logic tag_ecr_start_prev;
    logic tag_window_voted;
    logic ecr_next;
    logic held_ecr_next;
    logic ecr_window;
    logic ecr_window_prev;
    logic ecr_window_old;
    logic ecr_ecr_start;
    logic ecr_ecr_start_prev;
    logic ref_past;
    logic ref_past_prev;
    logic [lrb_pkg::L1ID_W-1:0] step;
    logic [lrb_pkg::L1ID_W-1:0] ecr_first;
  } seq_rel_t;

  // Relations of a commit's L1ID to the slot pipeline, found one stage ahead
  // of the decision
  typedef struct packed {
    logic tag_eq;
    logic tag_newer;
    logic prev_same;
    logic prev_eq;
    logic prev_newer;
    logic prev_older;
    logic prev_beyond;
    logic prev_far;
    logic ptr_older;
    logic ptr_beyond;
    logic newest_newer;
    logic newest_far;
  } slot_rel_t;

  // ==========================================================================
  // Several chips
  // ==========================================================================

  // Owner and slot of the L1ID after one whose ownership is known. The
  // remainder steps and carries into the slot at N. Both restart at zero
  // after the last L1ID, because 2^32 is not a multiple of every N.
  function automatic lrb_pkg::own_t own_next(lrb_pkg::own_t own, logic last, lrb_pkg::chip_t chip,
                                             int unsigned slot_bits);
    lrb_pkg::own_t                           next;
    logic          [lrb_pkg::CHIP_INDEX_W:0] rem;
    logic          [    lrb_pkg::SLOT_W-1:0] slot_mask;

    slot_mask = lrb_pkg::SLOT_W'((1 << slot_bits) - 1);
    rem       = {1'b0, own.rem} + 1'b1;
    next      = own;
    next.rem  = rem[lrb_pkg::CHIP_INDEX_W-1:0];
    if (rem == chip.count) begin
      next.rem  = '0;
      next.slot = (own.slot + 1'b1) & slot_mask;
    end
    if (last) begin
      next.rem  = '0;
      next.slot = '0;
    end
    next.owner = (next.rem == chip.index);
    return next;
  endfunction

  // Owner and slot of the L1ID before one whose ownership is known. Used only
  // for the first L1ID after an ECR, one before a nonzero L1ID, so the step
  // back never crosses the 2^32 wrap.
  function automatic lrb_pkg::own_t own_prev(lrb_pkg::own_t own, lrb_pkg::chip_t chip,
                                             int unsigned slot_bits);
    lrb_pkg::own_t                       prev;
    logic          [lrb_pkg::SLOT_W-1:0] slot_mask;

    slot_mask = lrb_pkg::SLOT_W'((1 << slot_bits) - 1);
    prev      = own;
    prev.rem  = own.rem - 1'b1;
    if (own.rem == '0) begin
      prev.rem  = lrb_pkg::CHIP_INDEX_W'(chip.count - 1'b1);
      prev.slot = (own.slot - 1'b1) & slot_mask;
    end
    prev.owner = (prev.rem == chip.index);
    return prev;
  endfunction

  // A forward L1ID distance of at least slots x N, found without the product:
  // the slot count is a power of two, so the distance in whole slot counts is
  // compared with N.
  function automatic logic reach_beyond(logic [lrb_pkg::L1ID_W-1:0] diff,
                                        logic [lrb_pkg::CHIP_COUNT_W-1:0] count,
                                        int unsigned slot_bits);
    logic [lrb_pkg::L1ID_W-1:0] blocks;

    blocks = diff >> slot_bits;
    return !diff[lrb_pkg::L1ID_W-1] && ((blocks[lrb_pkg::L1ID_W-1:lrb_pkg::CHIP_COUNT_W] != '0) ||
                                        (blocks[lrb_pkg::CHIP_COUNT_W-1:0] >= count));
  endfunction

  // ==========================================================================
  // L1ID difference
  // ==========================================================================

  // Synthesis builds the subtract operator as a ripple chain, which leaves no
  // time for the compares behind it at 480 MHz. This one finds the borrows
  // with a parallel prefix in five levels.
  function automatic logic [lrb_pkg::L1ID_W-1:0] l1id_sub(logic [lrb_pkg::L1ID_W-1:0] a,
                                                          logic [lrb_pkg::L1ID_W-1:0] b);
    logic [lrb_pkg::L1ID_W-1:0] gen;
    logic [lrb_pkg::L1ID_W-1:0] prop;
    logic [lrb_pkg::L1ID_W-1:0] carry;

    gen  = a & ~b;
    prop = a | ~b;
    for (int span = 1; span < int'(lrb_pkg::L1ID_W); span = 2 * span) begin
      gen  = gen | (prop & (gen << span));
      prop = prop & ((prop << span) | ~({lrb_pkg::L1ID_W{1'b1}} << span));
    end

    // The carry into the lowest bit is the one of the two's complement
    carry = {gen[lrb_pkg::L1ID_W-2:0] | prop[lrb_pkg::L1ID_W-2:0], 1'b1};
    return a ^ ~b ^ carry;
  endfunction

  typedef logic [lrb_pkg::L1ID_W-1:0] wide_t;
  typedef logic [lrb_pkg::STAMP_W-1:0] stamp_t;

  // L1ID plus one, with the same parallel-prefix carry
  function automatic wide_t l1id_next(wide_t a);
    return l1id_sub(a, '1);
  endfunction

  // Stamp difference with a borrow bit, by the same parallel prefix
  typedef logic [lrb_pkg::STAMP_W:0] stamp_diff_t;

  function automatic stamp_diff_t stamp_sub(stamp_diff_t a, stamp_diff_t b);
    stamp_diff_t gen;
    stamp_diff_t prop;
    stamp_diff_t carry;

    gen  = a & ~b;
    prop = a | ~b;
    for (int span = 1; span < int'(lrb_pkg::STAMP_W) + 1; span = 2 * span) begin
      gen  = gen | (prop & (gen << span));
      prop = prop & ((prop << span) | ~({(lrb_pkg::STAMP_W + 1) {1'b1}} << span));
    end
    carry = {gen[lrb_pkg::STAMP_W-1:0] | prop[lrb_pkg::STAMP_W-1:0], 1'b1};
    return a ^ ~b ^ carry;
  endfunction

  // Age counter plus one, held at its largest value
  function automatic stamp_t age_next(stamp_t age);
    stamp_t carry;

    carry[0] = 1'b1;
    for (int i = 1; i < int'(lrb_pkg::STAMP_W); i++) carry[i] = carry[i-1] & age[i-1];
    return (age == '1) ? age : (age ^ carry);
  endfunction

  // An age that has reached the given limit
  function automatic logic age_due(stamp_t age, stamp_t limit);
    stamp_diff_t margin;

    margin = stamp_sub({1'b0, age}, {1'b0, limit});
    return !margin[lrb_pkg::STAMP_W];
  endfunction

endpackage
