// =============================================================================
// lrb_rst_sync.sv
// Reset synchronizer with soft reset
// =============================================================================

module lrb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic soft_rst_i,
    output logic rst_no
);

  // The last flop drives asynchronous resets downstream by design, so the
  // synchronizer chain is both flopped data and a reset net.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Synchronizer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else if (soft_rst_i) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_soft_reset_asserts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) soft_rst_i |=> !rst_no)
  else $error("lrb_rst_sync: soft reset did not assert rst_no");

  a_release_takes_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      rst_no
  ) |-> $past(
      sync_q[0]
  ) && !$past(
      rst_no
  ))
  else $error("lrb_rst_sync: rst_no released without passing both flops");
`endif

endmodule
