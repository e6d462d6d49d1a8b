// ============================================================================
// lrb_record_tb_formal.sv
// Record builder testbench at the formal size
// ============================================================================

module lrb_record_tb_formal;

  lrb_record_tb #(.CFG(lrb_pkg::CFG_FORMAL)) u_tb ();

endmodule
