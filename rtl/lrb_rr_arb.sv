// =============================================================================
// lrb_rr_arb.sv
// Round-robin arbiter
// =============================================================================

module lrb_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                take_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                gnt_valid_o
);

  logic [IdxWidth-1:0] pointer_q;
  logic [       N-1:0] upper_mask;
  logic [       N-1:0] upper_req;
  logic [       N-1:0] pick_from;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // Requests at or above the pointer win over those below it.
  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      upper_mask[i] = (i >= int'(pointer_q));
    end
  end

  assign upper_req = req_i & upper_mask;
  assign pick_from = (upper_req != '0) ? upper_req : req_i;

  // Lowest set bit of pick_from
  always_comb begin
    gnt_o = '0;
    gnt_idx_o = '0;
    for (int i = int'(N) - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        gnt_o = '0;
        gnt_o[i] = 1'b1;
        gnt_idx_o = IdxWidth'(unsigned'(i));
      end
    end
  end

  assign gnt_valid_o = (req_i != '0);

  // ---------------------------------------------------------------------------
  // Priority pointer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && gnt_valid_o) begin
      pointer_q <= (32'(gnt_idx_o) == N - 1) ? '0 : gnt_idx_o + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("lrb_rr_arb: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("lrb_rr_arb: grant without request");

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid_o == (gnt_o != '0))
  else $error("lrb_rr_arb: grant valid disagrees with grant");

  a_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pointer_q) < N)
  else $error("lrb_rr_arb: pointer %0d past %0d", pointer_q, N);
`endif

endmodule
