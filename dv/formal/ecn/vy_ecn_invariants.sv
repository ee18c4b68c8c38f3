// Output invariants of vy_ecn and the merge-stage steps of their proof
module vy_ecn_invariants
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // First row of the sum grid (a0 + b_j), one cycle ahead of the merge result
  input gf_t  [    Nm-1:0] row_i,
  input logic              merged_valid_i,
  input logic [GfSize-1:0] present_i,

  // Output list, with the LLR of entry 0 that the list format leaves out
  input logic  valid_i,
  input list_t list_i,
  input llr_t  first_llr_i
);

  `include "vy_assert.svh"

gf_t [Nm-1:0] row_q;

  always_ff @(posedge clk_i) begin
    row_q <= row_i;
  end

  logic [GfSize-1:0] row_symbols;

  always_comb begin
    row_symbols = '0;
    for (int j = 0; j < Nm; j++) begin
      row_symbols[row_q[j]] = 1'b1;
    end
  end

  llr_t [Nm-1:0] llr;

  assign llr = {list_i.llr, first_llr_i};

  function automatic logic distinct(input gf_t [Nm-1:0] sym);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < Nm; i++) begin
      for (int j = i + 1; j < Nm; j++) begin
        if (sym[i] == sym[j]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Nondecreasing LLRs, equal LLRs in rising symbol order
  function automatic logic ordered(input gf_t [Nm-1:0] sym, input llr_t [Nm-1:0] value);
    logic ok;
    ok = 1'b1;
    for (int k = 1; k < Nm; k++) begin
      if (value[k] < value[k-1] || (value[k] == value[k-1] && sym[k] < sym[k-1])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // The six first-row symbols are different and all present, so the selector
  // always has six candidates
  `VY_PROVE(a_ecn_row_present, !merged_valid_i || (distinct(row_q
            ) && (row_symbols & ~present_i) == '0))
  `VY_PROVE(a_ecn_enough_present, !merged_valid_i || $countones(present_i) >= Nm)

  `VY_PROVE(a_ecn_distinct, !valid_i || distinct(list_i.sym))
  `VY_PROVE(a_ecn_ordered, !valid_i || ordered(list_i.sym, llr))
  `VY_PROVE(a_ecn_first_zero, !valid_i || first_llr_i == '0)

endmodule
