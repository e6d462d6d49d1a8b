// =============================================================================
// lrb_dispatch_tb_five.sv
// Dispatch tests with five nodes, a partly filled tree
// =============================================================================

module lrb_dispatch_tb_five;

  localparam lrb_pkg::cfg_t Five = '{
      links: 2,
      slots: 4,
      pages: 8,
      fifo_words: 16,
      nodes: 5,
      handles: 4,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  lrb_dispatch_tb #(.CFG(Five)) u_tb ();

endmodule
