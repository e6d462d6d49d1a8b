// =============================================================================
// lrb_skid.sv
// Two-entry registered stage for a ready/valid input
// =============================================================================

module lrb_skid #(
    parameter type data_t = logic [7:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  hold_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  out_valid_q;
  data_t out_q;
  logic  spare_valid_q;
  data_t spare_q;
  logic  ready_q;

  logic  push;
  logic  pop;
  logic  out_free;
  logic  spare_valid_next;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  // Ready is a register so that the port sees no logic behind it but the hold
  // gate. It goes low when the spare entry fills, one cycle after the stall.
  assign in_ready_o = ready_q && !hold_i;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign out_free = !out_valid_q || pop;

  assign spare_valid_next = spare_valid_q ? !out_free : (push && !out_free);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= spare_valid_q || push;
      end
      spare_valid_q <= spare_valid_next;
      ready_q       <= !spare_valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && spare_valid_q) begin
      out_q <= spare_q;
    end else if (out_free && push) begin
      out_q <= in_data_i;
    end
    if (push && !out_free) begin
      spare_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_spare_behind_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> out_valid_q)
  else $error("lrb_skid: spare entry held with the output entry empty");

  a_ready_follows_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> ready_q == !spare_valid_q)
  else $error("lrb_skid: ready register disagrees with the spare entry");

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> !push)
  else $error("lrb_skid: push with both entries full");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !out_ready_i |=> out_valid_q && $stable(
      out_q
  ))
  else $error("lrb_skid: output entry changed before it was taken");
`endif

endmodule
