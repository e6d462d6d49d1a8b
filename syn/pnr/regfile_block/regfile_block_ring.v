// =============================================================================
// regfile_block_ring.v
// One register file with a flop on every pin
// =============================================================================

module regfile_block_ring (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] state_i,
    output logic [63:0] rdata_o
);

  localparam int Width = 64;
  localparam int AddrWidth = 6;

  logic [Width-1:0] wdata_q;
  logic [Width-1:0] wmask_q;
  logic [AddrWidth-1:0] waddr_q;
  logic [AddrWidth-1:0] raddr_q;
  logic wen_q;
  logic ren_q;
  logic [Width-1:0] rdata;
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_q <= '0;
      wmask_q <= '0;
      waddr_q <= '0;
      raddr_q <= '0;
      wen_q   <= 1'b0;
      ren_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      wdata_q <= state_i;
      wmask_q <= ~{state_i[31:0], state_i[63:32]};
      waddr_q <= state_i[AddrWidth-1:0];
      raddr_q <= state_i[20+:AddrWidth];
      wen_q   <= state_i[40];
      ren_q   <= state_i[48];
      rdata_q <= rdata;
    end
  end

  fakeregfile_64x64 u_macro (
      .rclk     (clk_i),
      .ren_in   (ren_q),
      .raddr_in (raddr_q),
      .rdata_out(rdata),
      .wclk     (clk_i),
      .wen_in   (wen_q),
      .waddr_in (waddr_q),
      .wdata_in (wdata_q),
      .wmask_in (wmask_q)
  );

  assign rdata_o = rdata_q;

endmodule
