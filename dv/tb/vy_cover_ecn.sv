// Cover points of the ECN merge, bound into every vy_ecn of the design.
module vy_cover_ecn
  import vy_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          sum_valid,
  input llr_t  [Nm-1:0][    Nm-1:0]    sum_q,
  input gf_t   [Nm-1:0][    Nm-1:0]    sym_q,
  input logic                          merged_valid,
  input llr_t  [GfSize-1:0]            merged_q,
  input logic  [GfSize-1:0]            present_q
);

  localparam int unsigned Levels = LlrMax + 1;

  // Two or more sums of one symbol, every one of them saturated
  function automatic logic saturated_merge(input llr_t [Nm-1:0][Nm-1:0] sums,
                                           input gf_t [Nm-1:0][Nm-1:0] syms);
    int unsigned count[GfSize];
    logic        below_max[GfSize];
    logic        found;
    for (int s = 0; s < GfSize; s++) begin
      count[s]     = 0;
      below_max[s] = 1'b0;
    end
    for (int i = 0; i < Nm; i++) begin
      for (int j = 0; j < Nm; j++) begin
        count[syms[i][j]]++;
        if (sums[i][j] != llr_t'(LlrMax)) begin
          below_max[syms[i][j]] = 1'b1;
        end
      end
    end
    found = 1'b0;
    for (int s = 0; s < GfSize; s++) begin
      if (count[s] > 1 && !below_max[s]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // The sixth and seventh best merged values are equal, so the symbol index decides
  // which of them is kept
  function automatic logic tie_at_cut(input llr_t [GfSize-1:0] values, input logic [GfSize-1:0] present);
    int unsigned at_level[Levels];
    int unsigned ahead;
    logic        found;
    for (int v = 0; v < Levels; v++) begin
      at_level[v] = 0;
    end
    for (int s = 0; s < GfSize; s++) begin
      if (present[s]) begin
        at_level[values[s]]++;
      end
    end
    ahead = 0;
    found = 1'b0;
    for (int v = 0; v < Levels; v++) begin
      if (ahead < Nm && ahead + at_level[v] > Nm) begin
        found = 1'b1;
      end
      ahead += at_level[v];
    end
    return found;
  endfunction

  c_ecn_merged_saturate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sum_valid && saturated_merge(sum_q, sym_q));

  c_ecn_tie_at_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  merged_valid && tie_at_cut(merged_q, present_q));

endmodule
