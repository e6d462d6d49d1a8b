// =============================================================================
// lrb_decide_sweep_tb_pass.sv
// Sweep pass test with five nodes and 16,384 entries
// =============================================================================

module lrb_decide_sweep_tb_pass;

  localparam lrb_pkg::cfg_t Pass = '{
      links: 2,
      slots: 4,
      pages: 8,
      fifo_words: 16,
      nodes: 5,
      handles: 16384,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  lrb_decide_sweep_tb #(.CFG(Pass)) u_tb ();

endmodule
