// ============================================================================
// lrb_link_own_tb_formal.sv
// Ownership testbench at four slots
// ============================================================================

module lrb_link_own_tb_formal;

  lrb_link_own_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
