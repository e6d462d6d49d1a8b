// =============================================================================
// lrb_dispatch_tb_formal.sv
// Dispatch tests at the formal configuration
// =============================================================================

module lrb_dispatch_tb_formal;

  lrb_dispatch_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
