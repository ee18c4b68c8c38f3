// One-read one-write RAM wrapper. Read data is registered, appears one cycle
// after re_i and holds until the next read. A read of the address written in the
// same cycle returns the old word, so the schedule keeps every read at least one
// cycle after its write. With VY_ASAP7_MACROS, arrays over 4,096 bits are tiled
// from 128 x 64 register-file macros. With WriteMask set, a write stores only the
// bits whose wmask_i bit is high.
module vy_ram_1r1w #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 32,
  parameter bit WriteMask = 1'b0,
  localparam int unsigned Aw = (Words > 1) ? $clog2(Words) : 1
) (
  input logic clk_i,

  input logic             we_i,
  input logic [   Aw-1:0] waddr_i,
  input logic [Width-1:0] wdata_i,
  input logic [Width-1:0] wmask_i = '1,

  input  logic             re_i,
  input  logic [   Aw-1:0] raddr_i,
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
    localparam int unsigned TileWords = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAw = 7;
    localparam int unsigned TileRows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned TileCols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = TileCols * TileWidth;
    localparam int unsigned RowW = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [PadWidth-1:0]               wdata_pad;
    logic [PadWidth-1:0]               wmask_pad;
    logic [TileRows-1:0][PadWidth-1:0] tile_rdata;
    logic [    RowW-1:0]               wrow;
    logic [    RowW-1:0]               rrow;
    logic [    RowW-1:0]               rrow_q;

    assign wdata_pad = PadWidth'(wdata_i);

    // The LEF and Liberty files give no polarity for wmask_in. We drive it active
    // high like wen_in, and the pad bits are always written, as zeros.
    assign wmask_pad = WriteMask ? ~PadWidth'(~wmask_i) : '1;

    assign wrow = (TileRows > 1) ? RowW'(waddr_i >> TileAw) : '0;
    assign rrow = (TileRows > 1) ? RowW'(raddr_i >> TileAw) : '0;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar col = 0; col < TileCols; col++) begin : g_col
        fakeregfile_128x64 u_tile (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i && rrow == RowW'(unsigned'(row))),
          .raddr_in (TileAw'(raddr_i)),
          .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
          .wen_in   (we_i && wrow == RowW'(unsigned'(row))),
          .waddr_in (TileAw'(waddr_i)),
          .wdata_in (wdata_pad[col*TileWidth+:TileWidth]),
          .wmask_in (wmask_pad[col*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata_o = tile_rdata[rrow_q][Width-1:0];
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];

    if (WriteMask) begin : g_masked
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          for (int unsigned b = 0; b < Width; b++) begin
            if (wmask_i[b]) begin
              mem_q[waddr_i][b] <= wdata_i[b];
            end
          end
        end
      end
    end else begin : g_whole
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

  `VY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < Words, clk_i, 1'b1)
  `VY_ASSERT(a_wmask_full, we_i && !WriteMask |-> &wmask_i, clk_i, 1'b1)
  `VY_ASSERT(a_raddr_range, re_i |-> 32'(raddr_i) < Words, clk_i, 1'b1)

endmodule
