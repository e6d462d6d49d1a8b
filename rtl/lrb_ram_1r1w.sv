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

  // Macros in depth for a number of lanes
  function automatic int unsigned tiles(int unsigned depth, int unsigned lanes,
                                        int unsigned tile_depth);
    int unsigned rows;
    rows = (depth + lanes - 1) / lanes;
    return (rows + tile_depth - 1) / tile_depth;
  endfunction

  // Entries per macro word. Entries of at most half the macro width are
  // folded into one word, as many as fit, in a power of two so that the
  // lane is the low address bits. The count is then halved while that costs
  // no further macro.
  function automatic int unsigned fold(int unsigned depth, int unsigned width,
                                       int unsigned tile_depth, int unsigned tile_width);
    int unsigned lanes;
    int unsigned halved;
    int unsigned full;
    lanes = 1;
    if (2 * width > tile_width) begin
      return 1;
    end
    for (int i = 0; i < 6; i++) begin
      if (2 * lanes * width <= tile_width) begin
        lanes = 2 * lanes;
      end
    end
    for (int i = 0; i < 6; i++) begin
      if (lanes > 1) begin
        halved = tiles(depth, lanes / 2, tile_depth);
        full   = tiles(depth, lanes, tile_depth);
        if (halved == full) begin
          lanes = lanes / 2;
        end
      end
    end
    return lanes;
  endfunction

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

    // Tile size follows the macro that wastes least depth. Only the two
    // register files whose abstracts hold their M4 power rails 72 nm off the
    // signal pins are used: the platform's 128 x 64 register file, like its
    // one-port RAMs, runs its rails to 24 nm from the pins, so a wire that
    // reaches a pin in line with a rail breaks the M4 spacing rules.
    localparam int unsigned TileDepth = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);

    // Entries per macro word
    localparam int unsigned Lanes = fold(DEPTH, WIDTH, TileDepth, TileWidth);
    localparam int unsigned LaneBits = $clog2(Lanes);
    localparam int unsigned Rows = (DEPTH + Lanes - 1) / Lanes;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WordWidth = Lanes * WIDTH;

    localparam int unsigned DepthTiles = (Rows + TileDepth - 1) / TileDepth;
    localparam int unsigned WidthTiles = (WordWidth + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = WidthTiles * TileWidth;
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
    localparam int unsigned Sources = DepthTiles * Lanes;

    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [SelectWidth-1:0] write_select;
    logic [SelectWidth-1:0] read_select;
    logic [Lanes-1:0] write_lane;
    logic [Lanes-1:0] read_lane;
    logic [DepthTiles-1:0] read_hit;
    logic [Sources-1:0] read_source;
    logic [Sources-1:0] read_source_q;
    logic [PadWidth-1:0] wdata_padded;
    logic [PadWidth-1:0] wmask_padded;
    logic [PadWidth-1:0] tile_rdata[DepthTiles];
    logic [WIDTH-1:0] read_data;

    assign write_row  = RowWidth'(waddr_i >> LaneBits);
    assign read_row   = RowWidth'(raddr_i >> LaneBits);
    assign tile_waddr = TileAddrWidth'(write_row);
    assign tile_raddr = TileAddrWidth'(read_row);

    if (DepthTiles > 1) begin : g_select
      assign write_select = SelectWidth'(write_row >> TileAddrWidth);
      assign read_select  = SelectWidth'(read_row >> TileAddrWidth);
    end else begin : g_no_select
      assign write_select = '0;
      assign read_select  = '0;
    end

    // Each entry is a lane of the macro word. A write sets only the bit mask
    // of its own lane, so the other entries of the word keep their contents.
    if (Lanes > 1) begin : g_lanes
      assign write_lane = Lanes'(1) << waddr_i[LaneBits-1:0];
      assign read_lane  = Lanes'(1) << raddr_i[LaneBits-1:0];
    end else begin : g_one_lane
      assign write_lane = 1'b1;
      assign read_lane  = 1'b1;
    end

    always_comb begin
      wdata_padded = '0;
      wmask_padded = '0;
      for (int l = 0; l < int'(Lanes); l++) begin
        wdata_padded[l*WIDTH+:WIDTH] = wdata_i;
        wmask_padded[l*WIDTH+:WIDTH] = {WIDTH{write_lane[l]}};
      end
    end

    // The tile and lane of a read follow the data out of the macro by one
    // cycle. They are kept as one one-hot select, so the read data is one
    // AND-OR over tiles and lanes with no decode behind the macro
    // clock-to-output.
    always_comb begin
      for (int d = 0; d < int'(DepthTiles); d++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          read_source[d*Lanes+l] = read_hit[d] && read_lane[l];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_source_q <= read_source;
      end
    end

    for (genvar d = 0; d < DepthTiles; d++) begin : g_depth
      logic tile_we;
      logic tile_re;

      assign read_hit[d] = (read_select == SelectWidth'(d));
      assign tile_we = we_i && (write_select == SelectWidth'(d));
      assign tile_re = re_i && read_hit[d];

      for (genvar w = 0; w < WidthTiles; w++) begin : g_width
        if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (tile_re),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata[d][w*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (tile_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_padded[w*TileWidth+:TileWidth]),
              .wmask_in (wmask_padded[w*TileWidth+:TileWidth])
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
              .wmask_in (wmask_padded[w*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Select codes past the last tile hit no tile and read zero
    always_comb begin
      read_data = '0;
      for (int d = 0; d < int'(DepthTiles); d++) begin
        for (int l = 0; l < int'(Lanes); l++) begin
          read_data = read_data |
              (tile_rdata[d][l*WIDTH+:WIDTH] & {WIDTH{read_source_q[d*Lanes+l]}});
        end
      end
    end

    assign rdata_o = read_data;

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
