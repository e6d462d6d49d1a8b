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

  // Candidates of the vote for the reference L1ID
  localparam int unsigned VOTE_ENTRIES = 4;

  // Relations of a commit's L1ID to its link's sequence, found one stage
  // ahead of the decision
  typedef struct packed {
    logic next;
    logic ecr;
    logic same;
    logic ahead;
    logic skip2;
    logic held_next;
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
    logic [lrb_pkg::L1ID_W-1:0] step;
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

  // A wrapping cycle stamp that has reached the given age
  function automatic logic stamp_due(stamp_t now, stamp_t stamp, stamp_t limit);
    wide_t age;
    wide_t margin;

    age    = wide_t'(stamp_t'(l1id_sub(wide_t'(now), wide_t'(stamp))));
    margin = l1id_sub(age, wide_t'(limit));
    return !margin[lrb_pkg::L1ID_W-1];
  endfunction

endpackage
