// ============================================================================
// lrb_link_own_tb.sv
// L1ID ownership recurrence testbench
// ============================================================================

module lrb_link_own_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned RandomPerChip = 300;
  localparam int unsigned Latency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(Watchdog)) $fatal(1, "lrb_link_own_tb: watchdog expired");
  end

  chip_t              chip = CHIP_SINGLE;
  logic  [L1ID_W-1:0] word = '0;
  logic               take = 1'b0;
  logic               ready;
  own_t               own;

  lrb_link_own #(
      .CFG  (CFG),
      .own_t(own_t)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .chip_i (chip),
      .word_i (word),
      .take_i (take),
      .ready_o(ready),
      .own_o  (own)
  );

  // ==========================================================================
  // Reference and checks
  // ==========================================================================

  int                checks = 0;
  int                errors = 0;
  int                results = 0;
  int                taken = 0;
  int                latency_max = 0;
  logic [L1ID_W-1:0] expect_q        [$];
  int                take_cycle_q    [$];

  function automatic own_t reference(input logic [L1ID_W-1:0] l1id, input chip_t c);
    own_t              want;
    logic [L1ID_W-1:0] quotient;
    want       = '0;
    quotient   = l1id / L1ID_W'(c.count);
    want.rem   = CHIP_INDEX_W'(l1id % L1ID_W'(c.count));
    want.slot  = SLOT_W'(quotient % L1ID_W'(CFG.slots));
    want.owner = (want.rem == c.index);
    return want;
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("lrb_link_own_tb: %s", what);
    end
  endfunction

  logic ready_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
      if (ready && !ready_q) begin
        if (expect_q.size() == 0) begin
          check(1'b0, "result with no L1ID taken");
        end else begin
          automatic logic [L1ID_W-1:0] l1id = expect_q.pop_front();
          automatic own_t want = reference(l1id, chip);
          automatic int latency = cycle - take_cycle_q.pop_front();
          results++;
          if (latency > latency_max) latency_max = latency;
          check(own == want, $sformatf(
                "N %0d k %0d L1ID %h: owner %0b rem %0d slot %0d, expected %0b %0d %0d",
                chip.count,
                chip.index,
                l1id,
                own.owner,
                own.rem,
                own.slot,
                want.owner,
                want.rem,
                want.slot
                ));
          check(latency == Latency, $sformatf("result %0d cycles after the take", latency));
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Take marks the L1ID in its own cycle, and other cycles carry junk. The
  // gap counts the cycles after the take, at least three.
  task automatic send(input logic [L1ID_W-1:0] l1id, input int gap);
    word <= l1id;
    take <= 1'b1;
    expect_q.push_back(l1id);
    // The cycle count steps on this edge after the task resumes
    take_cycle_q.push_back(cycle + 1);
    taken++;
    @(posedge clk);
    take <= 1'b0;
    repeat (gap) begin
      word <= $urandom();
      @(posedge clk);
    end
  endtask

  task automatic run_chip(input int n, input int k);
    logic [L1ID_W-1:0] corners[$];
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    chip.count <= CHIP_COUNT_W'(n);
    chip.index <= CHIP_INDEX_W'(k);
    @(posedge clk);
    rst_n <= 1'b1;
    corners = '{
        32'h0,
        32'h1,
        L1ID_W'(n - 1),
        L1ID_W'(n),
        L1ID_W'(n + 1),
        L1ID_W'(2 * n - 1),
        L1ID_W'(k),
        L1ID_W'(16 * n - 1),
        L1ID_W'(256 * n + k),
        32'hFFFF_FFFF,
        32'hFFFF_FFFE,
        32'hFFFF_FFF0,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'hFF00_0000,
        32'h00FF_FFFF
    };
    for (int ecr = 1; ecr < 256; ecr += 17) begin
      corners.push_back(L1ID_W'(ecr) << 24);
      corners.push_back((L1ID_W'(ecr) << 24) + L1ID_W'(1));
      corners.push_back((L1ID_W'(ecr) << 24) - L1ID_W'(1));
    end
    foreach (corners[i]) send(corners[i], $urandom_range(6, 3));
    for (int i = 0; i < int'(RandomPerChip); i++) begin
      logic [L1ID_W-1:0] l1id = $urandom();
      // Runs of consecutive L1IDs step the remainder through every value
      if (i % 50 == 0) begin
        for (int j = 0; j < 2 * n + 1; j++) send(l1id + L1ID_W'(j), 3);
      end
      send(l1id, $urandom_range(8, 3));
    end
    repeat (4) @(posedge clk);
    check(expect_q.size() == 0, $sformatf("N %0d k %0d: %0d results missing", n, k, expect_q.size()
          ));
  endtask

  initial begin
    string name;
    if (!$value$plusargs("LRB_TEST=%s", name)) name = "own_divide";
    repeat (3) @(posedge clk);
    for (int n = 1; n <= int'(MAX_CHIPS); n++) begin
      for (int k = 0; k < n; k++) begin
        run_chip(n, k);
      end
    end
    // A reset with an L1ID in flight leaves no result behind.
    send(32'h1234_5678, 0);
    rst_n <= 1'b0;
    void'(expect_q.pop_back());
    void'(take_cycle_q.pop_back());
    repeat (2) @(posedge clk);
    check(!ready, "result ready during reset");
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(!ready, "result ready after a reset with no L1ID taken");
    check(results + 1 == taken, $sformatf("%0d results for %0d L1IDs", results, taken));
    $display("lrb_link_own_tb %0d slots: %0d L1IDs, %0d results, latency %0d cycles", CFG.slots,
             taken, results, latency_max);
    if (errors == 0) $display("LRB-TEST PASS %s checks=%0d", name, checks);
    else $display("LRB-TEST FAIL %s errors=%0d checks=%0d", name, errors, checks);
    $finish;
  end

endmodule
