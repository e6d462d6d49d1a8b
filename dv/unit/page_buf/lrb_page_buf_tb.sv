// ============================================================================
// lrb_page_buf_tb.sv
// Page store testbench top
// ============================================================================

module lrb_page_buf_tb;

  import lrb_pkg::*;

  // Sixteen links on 32 pages, for exhaustion with many open chains and for
  // the page reserve
  localparam cfg_t CfgSmall = '{
      links: 16,
      slots: 4,
      pages: 32,
      fifo_words: 16,
      nodes: 2,
      handles: 4,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  // The bench whose label matches +cfg= runs, and the others stay idle.
  page_buf_bench #(
      .CFG  (CFG_FULL),
      .LABEL("full")
  ) u_full ();

  page_buf_bench #(
      .CFG  (CFG_REDUCED),
      .LABEL("reduced")
  ) u_reduced ();

  page_buf_bench #(
      .CFG  (CFG_FORMAL),
      .LABEL("formal")
  ) u_formal ();

  page_buf_bench #(
      .CFG  (CfgSmall),
      .LABEL("small")
  ) u_small ();

endmodule
