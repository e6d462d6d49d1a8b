// =============================================================================
// lrb_decide_tb_reduced.sv
// Decision table tests at the reduced configuration
// =============================================================================

module lrb_decide_tb_reduced;

  lrb_decide_tb #(.CFG(lrb_pkg::CFG_REDUCED)) u_tb ();

endmodule
