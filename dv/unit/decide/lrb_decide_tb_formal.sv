// =============================================================================
// lrb_decide_tb_formal.sv
// Decision table tests at the formal configuration
// =============================================================================

module lrb_decide_tb_formal;

  lrb_decide_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
