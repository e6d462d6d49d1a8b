// =============================================================================
// tb_ram_1r1w.sv
// Random traffic and reference check for lrb_ram_1r1w
// =============================================================================

module tb_ram_1r1w #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
) (
    input  logic clk_i,
    output int   checks_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Aligned groups of entries that can share one 64-bit macro word, found
  // here without reference to the wrapper: the largest power of two of
  // entries that fits in 64 bits, for entries of at most 32 bits.
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Group = (WIDTH > MacroWidth / 2) ? 1 :
      (WIDTH > MacroWidth / 4) ? 2 : (WIDTH > MacroWidth / 8) ? 4 :
      (WIDTH > MacroWidth / 16) ? 8 : (WIDTH > MacroWidth / 32) ? 16 : 32;
  localparam int unsigned GroupBits = $clog2(Group);

  logic                 we = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  logic [    WIDTH-1:0] wdata = '0;
  logic                 re = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  logic [    WIDTH-1:0] rdata;

  lrb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model_mem                 [DEPTH];
  bit               model_written             [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid = 1'b0;
  bit               expected_neighbour = 1'b0;
  int               collisions = 0;
  int               neighbours = 0;
  int               neighbour_checks = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < int'(WIDTH); i++) begin
      word[i] = 1'($urandom);
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'($urandom_range(DEPTH - 1, 0));
  endfunction

  // Another entry of the same group, or the entry itself in a group of one
  function automatic logic [AddrWidth-1:0] neighbour_of(logic [AddrWidth-1:0] addr);
    logic [AddrWidth-1:0] other;
    other = addr;
    if (Group > 1) begin
      other = AddrWidth'((addr >> GroupBits) << GroupBits) |
          AddrWidth'($urandom_range(Group - 1, 0));
      if (other == addr) begin
        other = addr ^ AddrWidth'(1);
      end
      if (32'(other) >= DEPTH) begin
        other = addr;
      end
    end
    return other;
  endfunction

  function automatic bit same_group(logic [AddrWidth-1:0] a, logic [AddrWidth-1:0] b);
    return (Group > 1) && (a != b) && ((a >> GroupBits) == (b >> GroupBits));
  endfunction

  initial begin
    checks_o = 0;
    errors_o = 0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      model_written[i] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    logic        [AddrWidth-1:0] next_waddr;
    int unsigned                 aim;

    // Compare the registered read
    if (expected_valid) begin
      checks_o++;
      if (expected_neighbour) begin
        neighbour_checks++;
      end
      if (rdata !== expected) begin
        errors_o++;
        $error("tb_ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    // Apply this edge to the model, reading before writing
    if (re) begin
      expected_valid = model_written[raddr];
      expected = model_mem[raddr];
      expected_neighbour = we && same_group(raddr, waddr);
      if (we && (waddr == raddr)) begin
        collisions++;
      end
      if (expected_neighbour) begin
        neighbours++;
      end
    end
    if (we) begin
      model_mem[waddr] = wdata;
      model_written[waddr] = 1'b1;
    end

    // Next stimulus. A quarter of the reads aim at the address being
    // written and a quarter at another entry of its group. Half of the
    // writes go to the group just read, so that neighbours hold data.
    next_waddr = random_addr();
    if ($urandom_range(1, 0) == 0) begin
      next_waddr = neighbour_of(raddr);
    end
    aim = $urandom_range(3, 0);
    we    <= ($urandom_range(3, 0) != 0);
    waddr <= next_waddr;
    wdata <= random_word();
    re    <= ($urandom_range(2, 0) != 0);
    raddr <= (aim == 0) ? next_waddr : (aim == 1) ? neighbour_of(next_waddr) : random_addr();
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------

  // Called by the top once traffic has stopped. Every harness must have met
  // a read and a write of one entry in one cycle, and a grouped one a read
  // of a written neighbour in the cycle of a write to its group.
  task automatic finish();
    if (collisions == 0) begin
      errors_o++;
      $error("tb_ram_1r1w %0dx%0d: no read and write of one address in one cycle", DEPTH, WIDTH);
    end
    if ((Group > 1) && (neighbour_checks == 0)) begin
      errors_o++;
      $error("tb_ram_1r1w %0dx%0d: no checked read of a neighbour under a write (%0d met)", DEPTH,
             WIDTH, neighbours);
    end
    $display("tb_ram_1r1w %0dx%0d: %0d checks, %0d same-address and %0d checked neighbour reads",
             DEPTH, WIDTH, checks_o, collisions, neighbour_checks);
  endtask

endmodule
