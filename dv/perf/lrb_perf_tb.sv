// ============================================================================
// lrb_perf_tb.sv
// Performance bench at the full RoIB-D size
// ============================================================================

module lrb_perf_tb;

  lrb_perf_bench #(.CFG(lrb_pkg::CFG_FULL_D)) bench ();

endmodule
