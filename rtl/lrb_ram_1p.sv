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

    // Read data is defined only after a read. A write leaves it unknown, as
    // the macro does, so that a user relying on it shows up in simulation.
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
    // Tiling onto one-port macros
    // ---------------------------------------------------------------------------

    localparam int unsigned TileDepth = (DEPTH > 256) ? 2048 : (DEPTH > 64) ? 256 : 64;
    localparam int unsigned TileWidth = (TileDepth == 2048) ? 39 :
        ((TileDepth == 256) && (WIDTH <= 32)) ? 32 : 256;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned DepthTiles = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = WidthTiles * TileWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [  SelectWidth-1:0] select;
    logic [  SelectWidth-1:0] select_q;
    logic [     PadWidth-1:0] wdata_padded;
    logic [     PadWidth-1:0] tile_rdata   [2**SelectWidth];

    assign tile_addr = TileAddrWidth'(addr_i);
    assign wdata_padded = PadWidth'(wdata_i);

    if (DepthTiles > 1) begin : g_select
      assign select = SelectWidth'(addr_i >> TileAddrWidth);
    end else begin : g_no_select
      assign select = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        select_q <= select;
      end
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      logic tile_ce;

      assign tile_ce = en_i && (select == SelectWidth'(d));

      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        if (TileDepth == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[w*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
          );
        end else if (TileWidth == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[w*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[w*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[w*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[d][w*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Select codes past the last tile read zero
    for (genvar d = DepthTiles; d < 2 ** SelectWidth; d++) begin : g_unused
      assign tile_rdata[d] = '0;
    end

    assign rdata_o = tile_rdata[select_q][WIDTH-1:0];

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
