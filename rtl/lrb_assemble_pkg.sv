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
    HOLD_NEXT
  } hold_kind_e;

  // Sequence rule applied at the decision stage
  typedef enum logic [2:0] {
    ACT_SLOT,
    ACT_HOLD,
    ACT_VOTE,
    ACT_RESOLVE,
    ACT_STEP,
    ACT_DROP,
    ACT_BLOCK
  } act_e;

  // Close request kind of a slot at three quarters of its timeout
  localparam logic [1:0] CLOSE_AGED = 2'd2;

  // Vote table for the reference L1ID, aged in units of one event at 1 MHz
  localparam int unsigned VOTE_ENTRIES = 4;
  localparam int unsigned EVENT_CYCLES = 480;

  // Released tags this many ECRs behind the newest placed L1ID are kept
  localparam int unsigned ECR_KEEP = 64;
  localparam int unsigned ECR_W = 8;

endpackage
