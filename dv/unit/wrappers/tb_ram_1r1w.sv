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

  logic [WIDTH-1:0] model_mem             [DEPTH];
  bit               model_written         [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid = 1'b0;
  int               collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < int'(WIDTH); i++) begin
      word[i] = 1'($urandom);
    end
    return word;
  endfunction

  initial begin
    checks_o = 0;
    errors_o = 0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      model_written[i] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    logic [AddrWidth-1:0] next_waddr;

    // Compare the registered read
    if (expected_valid) begin
      checks_o++;
      if (rdata !== expected) begin
        errors_o++;
        $error("tb_ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    // Apply this edge to the model, reading before writing
    if (re) begin
      expected_valid = model_written[raddr];
      expected = model_mem[raddr];
      if (we && (waddr == raddr)) begin
        collisions++;
      end
    end
    if (we) begin
      model_mem[waddr] = wdata;
      model_written[waddr] = 1'b1;
    end

    // Next stimulus, with a quarter of reads aimed at the address being written
    next_waddr = AddrWidth'($urandom_range(DEPTH - 1, 0));
    we    <= ($urandom_range(3, 0) != 0);
    waddr <= next_waddr;
    wdata <= random_word();
    re    <= ($urandom_range(2, 0) != 0);
    raddr <= ($urandom_range(3, 0) == 0) ? next_waddr : AddrWidth'($urandom_range(DEPTH - 1, 0));
  end

endmodule
