// ============================================================================
// lrb_assemble_tb_full.sv
// Assembler tests at the full configuration
// ============================================================================

module lrb_assemble_tb_full;

  lrb_assemble_tb #(.CFG(lrb_pkg::CFG_FULL)) u_tb ();

endmodule
