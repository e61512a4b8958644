// Single-port RAM wrapper

`include "cb_assert.svh"

module cb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned MaxTiles = 16;

  // Macro tiles
  localparam int unsigned TileDepth = 256;
  localparam int unsigned TileAddrWidth = 8;
  localparam int unsigned WideTileWidth = 128;
  localparam int unsigned NarrowTileWidth = 32;
  localparam bit UseFlops = (Depth * Width) <= FlopLimit;
  localparam bit UseWideTile = (Width % WideTileWidth) == 0;
  localparam int unsigned TileWidth = UseWideTile ? WideTileWidth : NarrowTileWidth;
  localparam int unsigned DepthTiles = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned WidthTiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
  localparam int unsigned SelectRows = 1 << SelectWidth;

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else if ((Width % NarrowTileWidth) == 0 && Depth <= MaxTiles * TileDepth
               && Depth >= 2) begin : g_macros
    logic [TileAddrWidth-1:0] tile_addr;
    logic [SelectWidth-1:0] tile_select;
    logic [SelectWidth-1:0] read_select_q;
    logic read_done_q;
    logic [Width-1:0] tile_rdata[SelectRows];
    logic [Width-1:0] hold_q;

    // Split the address into tile select and row
    if (DepthTiles > 1) begin : g_select
      assign tile_select = SelectWidth'(addr_i >> TileAddrWidth);
    end else begin : g_no_select
      assign tile_select = '0;
    end
    assign tile_addr = TileAddrWidth'(addr_i);

    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      logic tile_enable;
      logic [WidthTiles*TileWidth-1:0] row_wdata;
      logic [WidthTiles*TileWidth-1:0] row_rdata;

      assign tile_enable = req_i && (tile_select == SelectWidth'(row));
      assign row_wdata = (WidthTiles * TileWidth)'(wdata_i);
      assign tile_rdata[row] = row_rdata[Width-1:0];

      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        if (UseWideTile) begin : g_wide
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[column*TileWidth+:TileWidth])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (tile_enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (row_wdata[column*TileWidth+:TileWidth]),
              .rd_out (row_rdata[column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Fill unused select rows
    for (genvar row = DepthTiles; row < SelectRows; row++) begin : g_spare_row
      assign tile_rdata[row] = '0;
    end

    // Track which tile answers the last read
    always_ff @(posedge clk_i) begin
      read_done_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        read_select_q <= tile_select;
      end
    end

    // Hold read data past the read cycle. The macro output is not defined after a
    // write or an idle cycle, so it is copied here the cycle it is valid.
    always_ff @(posedge clk_i) begin
      if (read_done_q) begin
        hold_q <= tile_rdata[read_select_q];
      end
    end

    assign rdata_o = read_done_q ? tile_rdata[read_select_q] : hold_q;

  end else begin : g_unsupported
    $fatal(1, "cb_ram_sp: no macro tiling for Depth %0d Width %0d", Depth, Width);
  end

  // Check requests, which have no reset of their own here
  `CB_ASSERT_INIT(DepthValid, Depth >= 2)
  `CB_ASSERT_AT(AddrInRange, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
