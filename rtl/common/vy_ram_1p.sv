// Single-port RAM wrapper. Read data is registered and appears one cycle after
// an enabled cycle with we_i low, and holds until the next read. With
// VY_ASAP7_MACROS, arrays over 4,096 bits are tiled from 256 x 64 RAM macros.
module vy_ram_1p #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned Aw = (Words > 1) ? $clog2(Words) : 1
) (
  input logic clk_i,

  input  logic             en_i,
  input  logic             we_i,
  input  logic [   Aw-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  `include "vy_assert.svh"

`ifdef VY_ASAP7_MACROS
  localparam int unsigned MacroBits = 4096;
  localparam bit UseMacro = (Words * Width > MacroBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned TileWords = 256;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAw = 8;
    localparam int unsigned TileRows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned TileCols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = TileCols * TileWidth;
    localparam int unsigned RowW = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [ PadWidth-1:0]               wdata_pad;
    logic [ TileRows-1:0][PadWidth-1:0] tile_rdata;
    logic [     RowW-1:0]               row_sel;
    logic [     RowW-1:0]               row_q;

    assign wdata_pad = PadWidth'(wdata_i);
    assign row_sel = (TileRows > 1) ? RowW'(addr_i >> TileAw) : '0;

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        fakeram_256x64 u_tile (
          .clk    (clk_i),
          .ce_in  (en_i && row_sel == RowW'(unsigned'(row))),
          .we_in  (we_i),
          .addr_in(TileAw'(addr_i)),
          .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
          .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata_o = tile_rdata[row_q][Width-1:0];
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

  `VY_ASSERT(a_addr_range, en_i |-> 32'(addr_i) < Words, clk_i, 1'b1)

endmodule
