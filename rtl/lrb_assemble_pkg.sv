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
    OP_RELEASE = 2'd2
  } op_kind_e;

  // Released tags this many ECRs behind the newest placed L1ID are kept
  localparam int unsigned ECR_KEEP = 64;
  localparam int unsigned ECR_W = 8;

endpackage
