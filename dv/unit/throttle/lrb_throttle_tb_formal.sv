// ============================================================================
// lrb_throttle_tb_formal.sv
// Throttle testbench at the formal size
// ============================================================================

module lrb_throttle_tb_formal;

  lrb_throttle_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
