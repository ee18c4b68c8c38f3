// One-read one-write RAM wrapper. Read data is registered and appears one cycle
// after re_i. A read of the address written in the same cycle returns the old
// word, so the schedule keeps every read at least one cycle after its write.
module vy_ram_1r1w #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned Aw = (Words > 1) ? $clog2(Words) : 1
) (
  input logic clk_i,

  input logic             we_i,
  input logic [   Aw-1:0] waddr_i,
  input logic [Width-1:0] wdata_i,

  input  logic             re_i,
  input  logic [   Aw-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  `include "vy_assert.svh"

  logic [Width-1:0] mem_q[Words];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `VY_ASSERT(a_waddr_range, we_i |-> 32'(waddr_i) < Words, clk_i, 1'b1)
  `VY_ASSERT(a_raddr_range, re_i |-> 32'(raddr_i) < Words, clk_i, 1'b1)

endmodule
