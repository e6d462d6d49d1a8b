// ============================================================================
// lrb_csr_tb_formal.sv
// Register testbench at the formal size
// ============================================================================

module lrb_csr_tb_formal;

  lrb_csr_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
