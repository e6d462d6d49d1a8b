// =============================================================================
// tb_rr_arb.sv
// Random requests and reference check for lrb_rr_arb
// =============================================================================

module tb_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   checks_o,
    output int   errors_o
);

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic [       N-1:0] req = '0;
  logic                take = 1'b0;
  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                gnt_valid;

  lrb_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .take_i     (take),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // The model keeps the last winner and searches onwards from the one after it.
  int last_winner = int'(N) - 1;
  int taken                     [N];

  task automatic check(input bit condition, input string what);
    checks_o++;
    if (!condition) begin
      errors_o++;
      $error("tb_rr_arb %0d: %s", N, what);
    end
  endtask

  initial begin
    checks_o = 0;
    errors_o = 0;
    for (int i = 0; i < int'(N); i++) begin
      taken[i] = 0;
    end
  end

  always @(posedge clk_i) begin
    int winner;
    logic [N-1:0] expected;

    if (!rst_ni) begin
      last_winner = int'(N) - 1;
      req  <= '0;
      take <= 1'b0;
    end else begin
      winner = -1;
      for (int step = 1; step <= int'(N); step++) begin
        int candidate;
        candidate = (last_winner + step) % int'(N);
        if (winner < 0 && req[candidate]) begin
          winner = candidate;
        end
      end
      expected = '0;
      if (winner >= 0) begin
        expected[winner] = 1'b1;
      end

      check(gnt === expected, $sformatf("req %b grant %b, expected %b", req, gnt, expected));
      check(gnt_valid === (winner >= 0), $sformatf("req %b grant valid %b", req, gnt_valid));
      if (winner >= 0) begin
        check(32'(gnt_idx) == winner, $sformatf("grant index %0d, expected %0d", gnt_idx, winner));
      end

      if (take && winner >= 0) begin
        last_winner = winner;
        taken[winner]++;
      end

      // Dense, sparse and all-on request patterns
      case ($urandom_range(
          3, 0
      ))
        0: req <= N'($urandom) & N'($urandom);
        1: req <= '1;
        default: req <= N'($urandom);
      endcase
      take <= ($urandom_range(3, 0) != 0);
    end
  end

  // Called by the top once traffic has stopped.
  task automatic finish();
    for (int i = 0; i < int'(N); i++) begin
      check(taken[i] > 0, $sformatf("requester %0d never won", i));
    end
  endtask

endmodule
