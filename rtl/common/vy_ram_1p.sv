// Single-port RAM wrapper. Read data is registered and appears one cycle after
// an enabled cycle with we_i low; a write cycle leaves rdata_o unchanged.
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

  `VY_ASSERT(a_addr_range, en_i |-> 32'(addr_i) < Words, clk_i, 1'b1)

endmodule
