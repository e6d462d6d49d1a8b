// =============================================================================
// lrb_ram_1r1w.sv
// One-write one-read RAM wrapper
// =============================================================================

module lrb_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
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

    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // ---------------------------------------------------------------------------
    // Tiling onto register-file macros
    // ---------------------------------------------------------------------------

    // Tile size follows the macro that wastes least depth.
    localparam int unsigned TileDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned DepthTiles = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = WidthTiles * TileWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;

    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [  SelectWidth-1:0] write_select;
    logic [  SelectWidth-1:0] read_select;
    logic [   DepthTiles-1:0] read_hit;
    logic [   DepthTiles-1:0] read_hit_q;
    logic [     PadWidth-1:0] wdata_padded;
    logic [     PadWidth-1:0] tile_rdata   [DepthTiles];
    logic [     PadWidth-1:0] read_data;

    assign tile_waddr   = TileAddrWidth'(waddr_i);
    assign tile_raddr   = TileAddrWidth'(raddr_i);
    assign wdata_padded = PadWidth'(wdata_i);

    if (DepthTiles > 1) begin : g_select
      assign write_select = SelectWidth'(waddr_i >> TileAddrWidth);
      assign read_select  = SelectWidth'(raddr_i >> TileAddrWidth);
    end else begin : g_no_select
      assign write_select = '0;
      assign read_select  = '0;
    end

    // The tile select follows the data out of the macro by one cycle. It is
    // kept one-hot, so the read data is an AND-OR over the tiles with no
    // select decode behind the macro clock-to-output.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_hit_q <= read_hit;
      end
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      logic tile_we;
      logic tile_re;

      assign read_hit[d] = (read_select == SelectWidth'(d));
      assign tile_we = we_i && (write_select == SelectWidth'(d));
      assign tile_re = re_i && read_hit[d];

      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        if (TileDepth == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[d][w*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[w*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[d][w*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[w*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[d][w*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[w*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    // Select codes past the last tile hit no tile and read zero
    always_comb begin
      read_data = '0;
      for (int d = 0; d < int'(DepthTiles); d++) begin
        read_data = read_data | (tile_rdata[d] & {PadWidth{read_hit_q[d]}});
      end
    end

    assign rdata_o = read_data[WIDTH-1:0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < DEPTH))
  else $error("lrb_ram_1r1w: write address %0d past depth %0d", waddr_i, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < DEPTH))
  else $error("lrb_ram_1r1w: read address %0d past depth %0d", raddr_i, DEPTH);
`endif

endmodule
