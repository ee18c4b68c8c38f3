// Picks the Nm best of 16 candidate values in order, ties to the lower index.
// Stage 1 registers the pairwise comparisons, stage 2 turns them into ranks and
// selects one candidate per output slot, so every output symbol is distinct by
// construction. Invalid candidates lose to every valid one.
module vy_sel6of16
  import vy_pkg::*;
#(
  parameter int unsigned W = PostW,
  // Fewer candidates only for the proofs
  parameter int unsigned Cands = GfSize
) (
  input logic clk_i,
  /* verilator lint_off UNUSEDSIGNAL */  // reset is unused, kept for a uniform port list
  input logic rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic en_i,

  input logic [Cands-1:0][W-1:0] val_i,
  input logic [Cands-1:0]        valid_i,

  output gf_t  [Nm-1:0]        sym_o,
  output logic [Nm-1:0][W-1:0] val_o
);

  `include "vy_assert.svh"

  localparam int unsigned RankW = 4;

  // Stage 1: beats[x][y] is set when candidate x ranks ahead of candidate y
  logic [Cands-1:0][Cands-1:0] beats_d;
  logic [Cands-1:0][Cands-1:0] beats_q;
  logic [Cands-1:0][    W-1:0] val_q;

  always_comb begin
    beats_d = '0;
    for (int unsigned x = 0; x < Cands; x++) begin
      for (int unsigned y = 0; y < Cands; y++) begin
        if (x < y) begin
          beats_d[x][y] = valid_i[x] && (!valid_i[y] || val_i[x] <= val_i[y]);
        end else if (x > y) begin
          beats_d[x][y] = valid_i[x] && (!valid_i[y] || val_i[x] < val_i[y]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      beats_q <= beats_d;
      val_q   <= val_i;
    end
  end

  // Stage 2: rank is the number of candidates ahead, slot k takes rank k
  logic [Cands-1:0][RankW-1:0] rank;
  gf_t  [   Nm-1:0]            sym_d;
  logic [   Nm-1:0][    W-1:0] val_d;

  always_comb begin
    for (int unsigned x = 0; x < Cands; x++) begin
      rank[x] = '0;
      for (int unsigned y = 0; y < Cands; y++) begin
        rank[x] = rank[x] + RankW'(beats_q[y][x]);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < Nm; k++) begin
      sym_d[k] = '0;
      val_d[k] = '0;
      for (int unsigned x = 0; x < Cands; x++) begin
        if (rank[x] == RankW'(k)) begin
          sym_d[k] = sym_d[k] | gf_t'(x);
          val_d[k] = val_d[k] | val_q[x];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sym_o <= sym_d;
      val_o <= val_d;
    end
  end

  `VY_ASSERT_INIT(a_nm_fits, Nm <= Cands && Cands <= GfSize)

endmodule
