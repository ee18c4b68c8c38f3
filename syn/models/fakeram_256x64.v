// Simulation model of the ASAP7 fakeram_256x64 macro as the wrappers use it:
// one port, registered read, read data held during writes and idle cycles.
module fakeram_256x64 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [ 7:0] addr_in,
  input  wire [63:0] wd_in,
  output reg  [63:0] rd_out
);
  reg [63:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end
endmodule
