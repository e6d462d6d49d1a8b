// ============================================================================
// lrb_perf_r_tb.sv
// Performance bench at the full RoIB-R size
// ============================================================================

module lrb_perf_r_tb;

  lrb_perf_bench #(.CFG(lrb_pkg::CFG_FULL_R)) bench ();

endmodule
