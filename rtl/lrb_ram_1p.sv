// =============================================================================
// lrb_ram_1p.sv
// One-port RAM wrapper
// =============================================================================

module lrb_ram_1p #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 16,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned Bits = DEPTH * WIDTH;
  localparam int unsigned FlopLimit = 4096;

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacro = Synthesis && (Bits > FlopLimit);

  if (!UseMacro) begin : g_flops

    // ---------------------------------------------------------------------------
    // Storage in flops
    // ---------------------------------------------------------------------------

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Read data is defined only after a read. A write leaves it unknown, so
    // that a user relying on it shows up in simulation.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
          rdata_q <= 'x;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // ---------------------------------------------------------------------------
    // Tiling onto register-file macros
    // ---------------------------------------------------------------------------

    // The platform's one-port RAMs run their M4 power rails to 24 nm from the
    // signal pins, so a wire that reaches a pin in line with a rail breaks
    // the M4 spacing rules. The port is therefore laid onto the register
    // files of the one-write one-read wrapper, with one address for both: a
    // read and a write never share a cycle.
    lrb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .we_i   (en_i && we_i),
        .waddr_i(addr_i),
        .wdata_i(wdata_i),
        .re_i   (en_i && !we_i),
        .raddr_i(addr_i),
        .rdata_o(rdata_o)
    );

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> (32'(addr_i) < DEPTH))
  else $error("lrb_ram_1p: address %0d past depth %0d", addr_i, DEPTH);
`endif

endmodule
