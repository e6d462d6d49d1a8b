// ============================================================================
// lrb_perf_reduced_tb.sv
// Performance bench at the reduced size
// ============================================================================

module lrb_perf_reduced_tb;

  lrb_perf_bench #(.CFG(lrb_pkg::CFG_REDUCED)) bench ();

endmodule
