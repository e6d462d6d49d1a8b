// =============================================================================
// lrb_decide_sweep_tb_stage.sv
// Full-size sweep tests behind the decision input stage
// =============================================================================

module lrb_decide_sweep_tb_stage;

  localparam lrb_pkg::cfg_t Full = '{
      links: 2,
      slots: 4,
      pages: 8,
      fifo_words: 16,
      nodes: 256,
      handles: 16384,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  lrb_decide_sweep_tb #(
      .CFG  (Full),
      .STAGE(1'b1)
  ) u_tb ();

endmodule
