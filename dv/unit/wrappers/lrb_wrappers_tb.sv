// =============================================================================
// lrb_wrappers_tb.sv
// Testbench for the shared RTL wrappers
// =============================================================================

module lrb_wrappers_tb;

  localparam int unsigned Cycles = 4000;
  localparam int unsigned ResetAt = 2100;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned Harnesses = 29;

  typedef struct packed {
    logic [63:0] payload;
    logic [5:0]  tag;
    logic        last;
  } wide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int cycle = 0;

  int checks[Harnesses];
  int errors[Harnesses];

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WatchdogCycles)) begin
      $fatal(1, "lrb_wrappers_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs: flops, and tiles of each macro shape when built for synthesis
  // ---------------------------------------------------------------------------

  tb_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_1r1w_small (
      .clk_i   (clk),
      .checks_o(checks[0]),
      .errors_o(errors[0])
  );

  tb_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(70)
  ) u_ram_1r1w_wide (
      .clk_i   (clk),
      .checks_o(checks[1]),
      .errors_o(errors[1])
  );

  tb_ram_1r1w #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_ram_1r1w_wider (
      .clk_i   (clk),
      .checks_o(checks[2]),
      .errors_o(errors[2])
  );

  tb_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(150)
  ) u_ram_1r1w_widest (
      .clk_i   (clk),
      .checks_o(checks[3]),
      .errors_o(errors[3])
  );

  // Nine tiles, the last one part used, for the one-hot tile select
  tb_ram_1r1w #(
      .DEPTH(1100),
      .WIDTH(40)
  ) u_ram_1r1w_tiles (
      .clk_i   (clk),
      .checks_o(checks[22]),
      .errors_o(errors[22])
  );

  // Entries folded into macro words: four to a word over three tiles, the
  // last one part used
  tb_ram_1r1w #(
      .DEPTH(1100),
      .WIDTH(13)
  ) u_ram_1r1w_fold_part (
      .clk_i   (clk),
      .checks_o(checks[21]),
      .errors_o(errors[21])
  );

  // Folded arrays of the reduced and full-size builds: page next pointers
  // and free list, handle free list, slot open time
  tb_ram_1r1w #(
      .DEPTH(1024),
      .WIDTH(10)
  ) u_ram_1r1w_fold_reduced (
      .clk_i   (clk),
      .checks_o(checks[23]),
      .errors_o(errors[23])
  );

  tb_ram_1r1w #(
      .DEPTH(8192),
      .WIDTH(13)
  ) u_ram_1r1w_fold_pages (
      .clk_i   (clk),
      .checks_o(checks[24]),
      .errors_o(errors[24])
  );

  tb_ram_1r1w #(
      .DEPTH(16384),
      .WIDTH(14)
  ) u_ram_1r1w_fold_handles (
      .clk_i   (clk),
      .checks_o(checks[25]),
      .errors_o(errors[25])
  );

  tb_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(17)
  ) u_ram_1r1w_fold_stamps (
      .clk_i   (clk),
      .checks_o(checks[26]),
      .errors_o(errors[26])
  );

  tb_ram_1p #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_1p_small (
      .clk_i   (clk),
      .checks_o(checks[4]),
      .errors_o(errors[4])
  );

  tb_ram_1p #(
      .DEPTH(300),
      .WIDTH(20)
  ) u_ram_1p_deep (
      .clk_i   (clk),
      .checks_o(checks[5]),
      .errors_o(errors[5])
  );

  tb_ram_1p #(
      .DEPTH(100),
      .WIDTH(50)
  ) u_ram_1p_wide (
      .clk_i   (clk),
      .checks_o(checks[6]),
      .errors_o(errors[6])
  );

  tb_ram_1p #(
      .DEPTH(200),
      .WIDTH(30)
  ) u_ram_1p_narrow (
      .clk_i   (clk),
      .checks_o(checks[7]),
      .errors_o(errors[7])
  );

  tb_ram_1p #(
      .DEPTH(64),
      .WIDTH(80)
  ) u_ram_1p_wider (
      .clk_i   (clk),
      .checks_o(checks[8]),
      .errors_o(errors[8])
  );

  tb_ram_1p #(
      .DEPTH (4096),
      .WIDTH (18),
      .SPREAD(61)
  ) u_ram_1p_map (
      .clk_i   (clk),
      .checks_o(checks[20]),
      .errors_o(errors[20])
  );

  // ---------------------------------------------------------------------------
  // FIFOs: flops at odd depths, and the RAM-backed form
  // ---------------------------------------------------------------------------

  tb_fifo #(
      .DEPTH(1)
  ) u_fifo_1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[9]),
      .errors_o(errors[9])
  );

  tb_fifo #(
      .DEPTH(4)
  ) u_fifo_4 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[10]),
      .errors_o(errors[10])
  );

  tb_fifo #(
      .DEPTH (5),
      .data_t(wide_t)
  ) u_fifo_5 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[11]),
      .errors_o(errors[11])
  );

  tb_fifo #(
      .DEPTH (100),
      .data_t(wide_t)
  ) u_fifo_ram (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[12]),
      .errors_o(errors[12])
  );

  // One whole macro tile, and two entries folded into each macro word
  tb_fifo #(
      .DEPTH (128),
      .data_t(logic [63:0])
  ) u_fifo_ram_tile (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[27]),
      .errors_o(errors[27])
  );

  tb_fifo #(
      .DEPTH (200),
      .data_t(logic [23:0])
  ) u_fifo_ram_fold (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[28]),
      .errors_o(errors[28])
  );

  tb_fifo #(
      .DEPTH (4),
      .data_t(logic [2047:0])
  ) u_fifo_ram_4 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[13]),
      .errors_o(errors[13])
  );

  tb_fifo #(
      .DEPTH (3),
      .data_t(logic [2047:0])
  ) u_fifo_wide_3 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[19]),
      .errors_o(errors[19])
  );

  // ---------------------------------------------------------------------------
  // Arbiters and reset synchronizer
  // ---------------------------------------------------------------------------

  tb_rr_arb #(
      .N(1)
  ) u_arb_1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[14]),
      .errors_o(errors[14])
  );

  tb_rr_arb #(
      .N(4)
  ) u_arb_4 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[15]),
      .errors_o(errors[15])
  );

  tb_rr_arb #(
      .N(5)
  ) u_arb_5 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[16]),
      .errors_o(errors[16])
  );

  tb_rr_arb #(
      .N(16)
  ) u_arb_16 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[17]),
      .errors_o(errors[17])
  );

  tb_rst_sync u_rst_sync (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .checks_o(checks[18]),
      .errors_o(errors[18])
  );

  // ---------------------------------------------------------------------------
  // Sequence and result
  // ---------------------------------------------------------------------------

  initial begin
    string name;
    int    total_checks;
    int    total_errors;

    if (!$value$plusargs("LRB_TEST=%s", name)) begin
      name = "wrappers";
    end

    // Reset pulled and released between edges, then pulled again under traffic
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    wait (cycle == int'(ResetAt));
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #4 rst_n = 1'b1;
    wait (cycle == int'(Cycles));
    @(posedge clk);

    u_ram_1r1w_small.finish();
    u_ram_1r1w_wide.finish();
    u_ram_1r1w_wider.finish();
    u_ram_1r1w_widest.finish();
    u_ram_1r1w_tiles.finish();
    u_ram_1r1w_fold_part.finish();
    u_ram_1r1w_fold_reduced.finish();
    u_ram_1r1w_fold_pages.finish();
    u_ram_1r1w_fold_handles.finish();
    u_ram_1r1w_fold_stamps.finish();
    u_fifo_1.finish();
    u_fifo_4.finish();
    u_fifo_5.finish();
    u_fifo_ram.finish();
    u_fifo_ram_tile.finish();
    u_fifo_ram_fold.finish();
    u_fifo_ram_4.finish();
    u_fifo_wide_3.finish();
    u_arb_4.finish();
    u_arb_5.finish();
    u_arb_16.finish();

    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < int'(Harnesses); i++) begin
      if (checks[i] == 0) begin
        $error("lrb_wrappers_tb: harness %0d made no checks", i);
        total_errors++;
      end
      total_checks += checks[i];
      total_errors += errors[i];
    end

    if (total_errors == 0) begin
      $display("LRB-TEST PASS %s checks=%0d", name, total_checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, total_checks, total_errors);
    end
    $finish;
  end

endmodule
