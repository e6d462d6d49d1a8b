// ============================================================================
// lrb_csr_log_tb_formal.sv
// Error log and per-node counter testbench at the formal size
// ============================================================================

module lrb_csr_log_tb_formal;

  lrb_csr_log_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
