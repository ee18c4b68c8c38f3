// Zero test of vy_synd_acc against its own accumulator, bound into the unit in simulation
module vy_synd_acc_check
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic squash_i,

  // Zero test point: the cycle after the last update of an iteration
  input logic                           test_i,
  input logic                           test_dpar_i,
  input gf_t  [1:0][MaxRows-1:0][Z-1:0] acc_i,

  input logic syn_valid_i,
  input logic syn_zero_i
);

  `include "vy_assert.svh"

  localparam int unsigned Stages = 3;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] zero_q;
  logic              tested_zero;

  assign tested_zero = acc_i[test_dpar_i] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (squash_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], test_i};
    end
  end

  always_ff @(posedge clk_i) begin
    zero_q <= {zero_q[Stages-2:0], tested_zero};
  end

  // A result exactly three cycles after its test, zero only for an all-zero accumulator
  `VY_PROVE(a_syn_after_test, syn_valid_i == valid_q[Stages-1])
  `VY_PROVE(a_syn_zero_acc, !syn_valid_i || syn_zero_i == zero_q[Stages-1])

endmodule
