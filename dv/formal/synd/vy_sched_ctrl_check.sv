// End decisions of vy_sched_ctrl against the syndrome results of the running decode
module vy_sched_ctrl_check
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic dec_start_i,
  input logic syn_valid_i,
  input logic syn_zero_i,
  input logic dec_end_valid_i,
  input logic dec_end_success_i,

  // End decision waiting for the output buffer
  input logic busy_i,
  input logic hold_i,
  input logic hold_success_i
);

  `include "vy_assert.svh"

  // Latest syndrome result of the decode, cleared at its start
  logic result_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_zero_q <= 1'b0;
    end else if (dec_start_i) begin
      result_zero_q <= 1'b0;
    end else if (syn_valid_i) begin
      result_zero_q <= syn_zero_i;
    end
  end

  `VY_PROVE(a_success_zero, !(dec_end_valid_i && dec_end_success_i) || result_zero_q)

  // A held success keeps its result, because no decode starts while it waits
  `VY_PROVE(a_hold_busy, !hold_i || busy_i)
  `VY_PROVE(a_hold_success_zero, !(hold_i && hold_success_i) || result_zero_q)

endmodule
