// =============================================================================
// lrb_decide_sweep_tb_reduced.sv
// Sweep tests at the reduced configuration
// =============================================================================

module lrb_decide_sweep_tb_reduced;

  lrb_decide_sweep_tb #(.CFG(lrb_pkg::CFG_REDUCED)) u_tb ();

endmodule
