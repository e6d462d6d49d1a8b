// =============================================================================
// lrb_decide_sweep_tb_small.sv
// Sweep tests with five nodes and 32 entries
// =============================================================================

module lrb_decide_sweep_tb_small;

  localparam lrb_pkg::cfg_t Small = '{
      links: 2,
      slots: 4,
      pages: 8,
      fifo_words: 16,
      nodes: 5,
      handles: 32,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  lrb_decide_sweep_tb #(.CFG(Small)) u_tb ();

endmodule
