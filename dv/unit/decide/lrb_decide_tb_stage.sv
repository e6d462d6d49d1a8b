// =============================================================================
// lrb_decide_tb_stage.sv
// Decision table tests behind the decision input stage
// =============================================================================

module lrb_decide_tb_stage;

  lrb_decide_tb #(
      .CFG  (lrb_pkg::CFG_FULL),
      .STAGE(1'b1)
  ) u_tb ();

endmodule
