// ============================================================================
// lrb_record_tb_reduced.sv
// Record builder testbench at the reduced size
// ============================================================================

module lrb_record_tb_reduced;

  lrb_record_tb #(.CFG(lrb_pkg::CFG_REDUCED)) u_tb ();

endmodule
