// ============================================================================
// lrb_link_rx_tb.sv
// Link receiver testbench top
// ============================================================================

module lrb_link_rx_tb;

  // The bench whose label matches +cfg= runs, and the other stays idle.
  link_rx_bench #(
      .CFG  (lrb_pkg::CFG_FULL),
      .LABEL("full")
  ) u_full ();

  link_rx_bench #(
      .CFG  (lrb_pkg::CFG_FORMAL),
      .LABEL("formal")
  ) u_formal ();

endmodule
