// =============================================================================
// tb_rst_sync.sv
// Reference check for lrb_rst_sync
// =============================================================================

module tb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output int   checks_o,
    output int   errors_o
);

  logic soft_rst = 1'b0;
  logic rst_n_out;

  lrb_rst_sync u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst),
      .rst_no    (rst_n_out)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Cycles since the last reset request, pin or soft
  int quiet_edges = 0;

  task automatic check(input bit condition, input string what);
    checks_o++;
    if (!condition) begin
      errors_o++;
      $error("tb_rst_sync: %s", what);
    end
  endtask

  initial begin
    checks_o = 0;
    errors_o = 0;
  end

  // Asserted at once by the pin, without a clock edge
  always @(negedge rst_ni) begin
    #1;
    check(rst_n_out === 1'b0, "rst_no not asserted by the pin");
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_edges = 0;
      check(rst_n_out === 1'b0, "rst_no released while the pin is low");
      soft_rst <= 1'b0;
    end else begin
      check(rst_n_out === (quiet_edges >= 2), $sformatf(
            "rst_no %b after %0d quiet edges", rst_n_out, quiet_edges));
      quiet_edges = soft_rst ? 0 : quiet_edges + 1;
      soft_rst <= ($urandom_range(15, 0) == 0);
    end
  end

endmodule
