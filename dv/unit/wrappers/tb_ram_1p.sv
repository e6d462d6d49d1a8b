// =============================================================================
// tb_ram_1p.sv
// Random traffic and reference check for lrb_ram_1p
// =============================================================================

module tb_ram_1p #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned SPREAD = 1
) (
    input  logic clk_i,
    output int   checks_o,
    output int   errors_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 en = 1'b0;
  logic                 we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic [    WIDTH-1:0] wdata = '0;
  logic [    WIDTH-1:0] rdata;

  lrb_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model_mem             [DEPTH];
  bit               model_written         [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_valid = 1'b0;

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
    // Read data holds until the next access
    if (expected_valid) begin
      checks_o++;
      if (rdata !== expected) begin
        errors_o++;
        $error("tb_ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end

    if (en && we) begin
      model_mem[addr] = wdata;
      model_written[addr] = 1'b1;
      expected_valid = 1'b0;
    end else if (en) begin
      expected_valid = model_written[addr];
      expected = model_mem[addr];
    end

    en    <= ($urandom_range(3, 0) != 0);
    we    <= ($urandom_range(1, 0) != 0);
    // With SPREAD above one, addresses fall on a coarse grid over the whole
    // depth, so that a deep RAM sees reads of written words in every tile.
    addr <= AddrWidth'($urandom_range((DEPTH - 1) / SPREAD, 0) * SPREAD);
    wdata <= random_word();
  end

endmodule
