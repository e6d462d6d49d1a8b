// ============================================================================
// lrb_assemble_tb_formal.sv
// Assembler tests at the formal configuration
// ============================================================================

module lrb_assemble_tb_formal;

  lrb_assemble_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
