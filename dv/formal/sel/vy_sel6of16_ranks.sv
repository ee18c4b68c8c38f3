// Rank steps of the vy_sel6of16 proof, on the internal comparison and rank signals
module vy_sel6of16_ranks
  import vy_pkg::*;
#(
  parameter int unsigned W = PostW,
  parameter int unsigned Cands = GfSize,
  parameter int unsigned RankW = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic en_i,

  input logic [Cands-1:0][W-1:0] val_i,
  input logic [Cands-1:0]        valid_i,

  input logic [Cands-1:0][Cands-1:0] beats_i,
  input logic [Cands-1:0][    W-1:0] stage_val_i,
  input logic [Cands-1:0][RankW-1:0] rank_i
);

  `include "vy_assert.svh"

  // Inputs of the first stage now on view, one enabled cycle back
  logic [Cands-1:0][W-1:0] val_q;
  logic [Cands-1:0]        valid_q;
  logic                    loaded_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      val_q   <= val_i;
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (en_i) begin
      loaded_q <= 1'b1;
    end
  end

  // Candidate x ranks ahead of y: valid, lower value, or equal value and lower index
  function automatic logic ahead(input int unsigned x, input int unsigned y);
    return valid_q[x] && (!valid_q[y] || val_q[x] < val_q[y] || (val_q[x] == val_q[y] && x < y));
  endfunction

  logic order_ok;
  logic monotone_ok;
  logic successor_ok;

  always_comb begin
    order_ok     = stage_val_i == val_q;
    monotone_ok  = 1'b1;
    successor_ok = 1'b1;
    for (int x = 0; x < Cands; x++) begin
      for (int y = 0; y < Cands; y++) begin
        logic between;
        if (beats_i[y][x] != (x != y && ahead(y, x))) begin
          order_ok = 1'b0;
        end
        if (x != y && beats_i[y][x] && rank_i[y] >= rank_i[x]) begin
          monotone_ok = 1'b0;
        end
        between = 1'b0;
        for (int z = 0; z < Cands; z++) begin
          if (beats_i[y][z] && beats_i[z][x]) begin
            between = 1'b1;
          end
        end
        if (x != y && beats_i[y][x] && !between && rank_i[x] != rank_i[y] + 1'b1) begin
          successor_ok = 1'b0;
        end
      end
    end
  end

  // The first stage holds the comparisons of its inputs, a candidate ranks below
  // every candidate ahead of it, and exactly one below the one just ahead of it
  `VY_PROVE(a_beats_order, !loaded_q || order_ok)
  `VY_PROVE(a_rank_monotone, !loaded_q || monotone_ok)
  `VY_PROVE(a_rank_successor, !loaded_q || successor_ok)

endmodule
