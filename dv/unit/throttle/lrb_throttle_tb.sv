// ============================================================================
// lrb_throttle_tb.sv
// Water mark, XOFF and BUSY testbench
// ============================================================================

module lrb_throttle_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int LINKS = CFG.links;
  localparam int Cycles = 60_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 1000) $fatal(1, "lrb_throttle_tb: watchdog expired");
  end

  marks_t              marks;
  logic   [ LINKS-1:0] skid_xoff;
  logic                quiesce;
  logic   [  SLOT_W:0] slots_used;
  logic   [  PAGE_W:0] free_pages;
  logic   [HANDLE_W:0] dec_used;
  logic                credit_avail;
  logic   [ LINKS-1:0] link_xoff;
  logic                busy;

  lrb_throttle #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .marks_i       (marks),
      .skid_xoff_i   (skid_xoff),
      .quiesce_i     (quiesce),
      .slots_used_i  (slots_used),
      .free_pages_i  (free_pages),
      .dec_used_i    (dec_used),
      .credit_avail_i(credit_avail),
      .link_xoff_o   (link_xoff),
      .busy_o        (busy)
  );

  // ==========================================================================
  // Stimulus and model
  // ==========================================================================

  int unsigned rng_state = 32'h1357_9BDF;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int step(int value, int low, int high, int size);
    int next = value + int'(rnd() % (2 * size + 1)) - size;
    if (next < low) next = low;
    if (next > high) next = high;
    return next;
  endfunction

  int checks = 0;
  int errors = 0;
  int xoff_rises = 0;
  int busy_rises = 0;
  int busy_falls = 0;

  // Resources walk around their marks so that every band is visited
  int slots = 0;
  int pages = 8000;
  int decs = 0;
  bit model_xoff = 1'b0;
  bit model_busy = 1'b0;
  logic [LINKS-1:0] want_xoff = '0;
  bit want_busy = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit hit_slot, hit_page, hit_dec, low_slot, low_page, low_dec;
      checks++;
      if (link_xoff != want_xoff || busy != want_busy) begin
        errors++;
        $error("lrb_throttle_tb: cycle %0d: XOFF %b BUSY %b, expected %b %b", cycle, link_xoff,
               busy, want_xoff, want_busy);
      end

      // Marks as the specification states them
      hit_slot = 32'(slots_used) >= 32'(marks.slot_hi);
      hit_page = 32'(free_pages) < 32'(marks.page_on);
      hit_dec  = 32'(dec_used) >= 32'(marks.dec_hi);
      low_slot = 32'(slots_used) < 32'(marks.slot_lo);
      low_page = 32'(free_pages) >= 32'(marks.page_off);
      low_dec  = 32'(dec_used) < 32'(marks.dec_lo);
      if (hit_slot || hit_page) begin
        if (!model_xoff) xoff_rises++;
        model_xoff = 1'b1;
      end else if (low_slot && low_page) begin
        model_xoff = 1'b0;
      end
      if (hit_slot || hit_page || hit_dec || !credit_avail) begin
        if (!model_busy) busy_rises++;
        model_busy = 1'b1;
      end else if (low_slot && low_page && low_dec && credit_avail) begin
        if (model_busy) busy_falls++;
        model_busy = 1'b0;
      end
      want_xoff = skid_xoff | {LINKS{model_xoff || quiesce}};
      want_busy = model_busy;
    end else begin
      model_xoff = 1'b0;
      model_busy = 1'b0;
      want_xoff  = '0;
      want_busy  = 1'b0;
    end

    #1;
    slots = step(slots, 0, 256, 3);
    pages = step(pages, 0, 8192, 40);
    decs  = step(decs, 0, 16384, 40);
    // Land exactly on a mark now and then
    case (rnd() % 40)
      0: slots = int'(marks.slot_hi);
      1: slots = int'(marks.slot_lo);
      2: pages = int'(marks.page_on);
      3: pages = int'(marks.page_off);
      4: decs = int'(marks.dec_hi);
      5: decs = int'(marks.dec_lo);
      6: slots = int'(marks.slot_hi) - 1;
      7: pages = int'(marks.page_off) - 1;
      8: decs = int'(marks.dec_lo) - 1;
      default: ;
    endcase
    slots_used   = (SLOT_W + 1)'(slots);
    free_pages   = (PAGE_W + 1)'(pages);
    dec_used     = (HANDLE_W + 1)'(decs);
    credit_avail = (rnd() % 100) < 97;
    skid_xoff    = ((rnd() % 100) < 10) ? LINKS'(rnd()) : '0;
    quiesce      = (rnd() % 1000) < 5;
    if ((rnd() % 2000) == 0) begin
      marks.slot_hi  = 9'(200 + rnd() % 50);
      marks.slot_lo  = 9'(100 + rnd() % 90);
      marks.page_on  = 14'(500 + rnd() % 1000);
      marks.page_off = 14'(1500 + rnd() % 3000);
    end
  end

  initial begin
    string name;
    if (!$value$plusargs("LRB_TEST=%s", name)) name = "throttle";
    marks.slot_hi = 9'd224;
    marks.slot_lo = 9'd192;
    marks.page_on = 14'd1024;
    marks.page_off = 14'd2048;
    marks.dec_hi = 15'd16320;
    marks.dec_lo = 15'd16128;
    // Pages start near their marks so that they cross both
    pages = 1800;
    slots = 190;
    decs = 16200;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    if (xoff_rises < 5 || busy_rises < 5 || busy_falls < 5) begin
      errors++;
      $error("lrb_throttle_tb: marks crossed too rarely (XOFF %0d, BUSY %0d up %0d down)",
             xoff_rises, busy_rises, busy_falls);
    end
    if (errors == 0) begin
      $display("lrb_throttle_tb: XOFF rose %0d times, BUSY %0d", xoff_rises, busy_rises);
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule
