// Turns a message list into a full vector: a listed symbol takes its LLR and
// every other symbol takes the last LLR plus the offset, saturated.
module vy_expand
  import vy_pkg::*;
(
  input  list_t              list_i,
  input  llr_t               gamma_i,
  output llr_t  [GfSize-1:0] vec_o
);

  `include "vy_assert.svh"

  // Fill value for unlisted symbols
  logic [LlrW:0] fill_sum;
  llr_t          fill;

  assign fill_sum = {1'b0, list_i.llr[Nm-1]} + {1'b0, gamma_i};
  assign fill = fill_sum[LlrW] ? llr_t'(LlrMax) : fill_sum[LlrW-1:0];

  // Symbols are distinct, so at most one entry matches and the LLRs can be ORed
  always_comb begin
    for (int unsigned x = 0; x < GfSize; x++) begin
      logic hit;
      llr_t value;
      hit   = (list_i.sym[0] == gf_t'(x));
      value = '0;
      for (int unsigned k = 1; k < Nm; k++) begin
        if (list_i.sym[k] == gf_t'(x)) begin
          hit   = 1'b1;
          value = value | list_i.llr[k];
        end
      end
      vec_o[x] = hit ? value : fill;
    end
  end

endmodule
