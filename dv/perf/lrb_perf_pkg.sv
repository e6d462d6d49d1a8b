// ============================================================================
// lrb_perf_pkg.sv
// Scheduled link items and expected events for the performance tests
// ============================================================================

package lrb_perf_pkg;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_LINK_EN = 16'h0010;
  localparam logic [15:0] REG_SLOT_MARKS = 16'h0034;
  localparam logic [15:0] REG_PAGE_MARKS = 16'h0038;
  localparam logic [15:0] REG_DEC_MARKS = 16'h003C;
  localparam logic [15:0] REG_SLOTS_USED = 16'h0050;
  localparam logic [15:0] REG_FREE_PAGES = 16'h0054;
  localparam logic [15:0] REG_DEC_USED = 16'h0058;
  localparam logic [15:0] REG_NODE_CFG = 16'h0400;
  localparam logic [15:0] REG_NODE_STAT = 16'h0800;

  localparam int unsigned NODE_CFG_ENABLE_BIT = 16;

  // ==========================================================================
  // Link schedule
  // ==========================================================================

  class lrb_link_item;
    longint unsigned cycle;
    link_word_q_t    words;

    function new(longint unsigned cycle, link_word_q_t words);
      this.cycle = cycle;
      this.words = words;
    endfunction
  endclass

  // ==========================================================================
  // Expected event
  // ==========================================================================

  class lrb_event;
    logic    [   L1ID_W-1:0] l1id;
    logic    [   BCID_W-1:0] bcid;
    logic    [  TTYPE_W-1:0] ttype;
    logic    [MAX_LINKS-1:0] present;
    word_q_t                 words   [MAX_LINKS];

    function new(logic [L1ID_W-1:0] l1id);
      this.l1id    = l1id;
      this.bcid    = '0;
      this.ttype   = '0;
      this.present = '0;
    endfunction
  endclass

  // Dispatched record waiting for its decision
  typedef struct {
    logic [L1ID_W-1:0] l1id;
    logic [NODE_W-1:0] node;
    logic [GEN_W-1:0]  gen;
  } dispatch_t;

  // ==========================================================================
  // Draws
  // ==========================================================================

  function automatic real draw_exp(real mean);
    real uniform;
    uniform = (real'($urandom) + 1.0) / 4294967296.0;
    return -mean * $ln(uniform);
  endfunction

endpackage
