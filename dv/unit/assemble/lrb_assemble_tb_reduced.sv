// ============================================================================
// lrb_assemble_tb_reduced.sv
// Assembler tests at the reduced configuration
// ============================================================================

module lrb_assemble_tb_reduced;

  lrb_assemble_tb #(.CFG(lrb_pkg::CFG_REDUCED)) u_tb ();

endmodule
