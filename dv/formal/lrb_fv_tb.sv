// =============================================================================
// lrb_fv_tb.sv
// Random stimulus for the formal harnesses
// =============================================================================

module lrb_fv_tb
  import lrb_pkg::*;
;

  localparam int unsigned StimWidth = 256;
  localparam int unsigned Harnesses = 6;

  typedef enum int unsigned {
    H_CREDIT = 0,
    H_DECIDE = 1,
    H_PAGES  = 2,
    H_SLOTS  = 3,
    H_CLOSE  = 4,
    H_SWEEP  = 5
  } harness_e;

  logic                  clk;
  logic  [Harnesses-1:0] rst_n;
  logic  [StimWidth-1:0] stim;
  logic  [Harnesses-1:0] check;
  chip_t                 chip;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Harnesses
  // ===========================================================================

  lrb_fv_credit u_credit (
      .clk_i  (clk),
      .rst_ni (rst_n[H_CREDIT]),
      .stim_i (stim),
      .check_o(check[H_CREDIT])
  );

  lrb_fv_decide u_decide (
      .clk_i  (clk),
      .rst_ni (rst_n[H_DECIDE]),
      .stim_i (stim),
      .check_o(check[H_DECIDE])
  );

  lrb_fv_pages u_pages (
      .clk_i  (clk),
      .rst_ni (rst_n[H_PAGES]),
      .stim_i (stim),
      .check_o(check[H_PAGES])
  );

  lrb_fv_slots #(
      .CloseBound(1'b0)
  ) u_slots (
      .clk_i  (clk),
      .rst_ni (rst_n[H_SLOTS]),
      .chip_i (chip),
      .stim_i (stim),
      .check_o(check[H_SLOTS])
  );

  lrb_fv_slots #(
      .CloseBound(1'b1)
  ) u_close (
      .clk_i  (clk),
      .rst_ni (rst_n[H_CLOSE]),
      .chip_i (chip),
      .stim_i (stim),
      .check_o(check[H_CLOSE])
  );

  lrb_fv_close u_sweep (
      .clk_i  (clk),
      .rst_ni (rst_n[H_SWEEP]),
      .stim_i (stim),
      .check_o(check[H_SWEEP])
  );

  // ===========================================================================
  // Run
  // ===========================================================================

  string       test;
  string       name;
  int unsigned cycles;
  int unsigned reset_every;
  int unsigned checks;
  harness_e    chosen;

  // Checks are counted before the edge updates the harness state
  always @(posedge clk) begin
    if (check[chosen]) begin
      checks++;
    end
  end

  // Chip count and index taken at each reset in turn, so that a run of
  // 20,000 cycles sees N = 1 and both chips of N = 2
  localparam chip_t Chips[4] = '{
      '{count: CHIP_COUNT_W'(2), index: CHIP_INDEX_W'(0)},
      '{count: CHIP_COUNT_W'(1), index: CHIP_INDEX_W'(0)},
      '{count: CHIP_COUNT_W'(2), index: CHIP_INDEX_W'(1)},
      '{count: CHIP_COUNT_W'(1), index: CHIP_INDEX_W'(0)}
  };

  function automatic logic [StimWidth-1:0] draw();
    logic [StimWidth-1:0] value;
    for (int w = 0; w < StimWidth / 32; w++) begin
      value[32*w+:32] = $urandom();
    end
    return value;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      $fatal(1, "lrb_fv_tb: no +test");
    end
    if (!$value$plusargs("LRB_TEST=%s", name)) begin
      name = test;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("reset_every=%d", reset_every)) begin
      reset_every = 5000;
    end

    case (test)
      "fv_credit": chosen = H_CREDIT;
      "fv_decide": chosen = H_DECIDE;
      "fv_pages":  chosen = H_PAGES;
      "fv_slots":  chosen = H_SLOTS;
      "fv_close":  chosen = H_CLOSE;
      "fv_sweep":  chosen = H_SWEEP;
      default:     $fatal(1, "lrb_fv_tb: unknown test %s", test);
    endcase

    // Reset, with the stimulus drawn so that values taken in reset vary
    rst_n  = '0;
    stim   = draw();
    chip   = Chips[0];
    checks = 0;
    repeat (3) @(negedge clk);
    rst_n[chosen] = 1'b1;

    // Random stimulus, with a reset in mid-traffic every reset_every cycles
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      stim = draw();
      rst_n[chosen] = ((cycle % reset_every) != reset_every - 1);
      if (!rst_n[chosen]) begin
        chip = Chips[(cycle/reset_every+1)%4];
      end
    end

    if (checks > 0) begin
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $error("lrb_fv_tb: %s checked nothing", name);
      $display("LRB-TEST FAIL %s checks=0", name);
    end
    $finish;
  end

endmodule
