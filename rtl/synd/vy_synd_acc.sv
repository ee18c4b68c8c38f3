// Syndrome accumulators of both decision parities. The placed products of every
// last-touch write are XORed into the checks of their parity. After the last write
// of an iteration the set is tested for zero over three stages and cleared.
module vy_synd_acc
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic                          s2_valid_i,
  input logic                          s2_last_i,
  input logic                          s2_dpar_i,
  input gf_t  [MaxRows-1:0][Lanes-1:0] s2_residue_i,
  input logic [MaxRows-1:0][    Z-1:0] s2_mask_i,

  output logic syn_valid_o,
  output logic syn_zero_o
);

  `include "vy_assert.svh"

  localparam int unsigned NumPar = 2;
  localparam int unsigned NumBlocks = MaxRows * Groups;

  typedef gf_t [Z-1:0] checks_t;

  // Accumulators, cleared after their result and on squash
  checks_t [NumPar-1:0][MaxRows-1:0] acc_q;
  logic                              s3_last_q;
  logic                              s3_dpar_q;
  logic    [NumPar-1:0]              acc_clear;

  always_comb begin
    for (int unsigned p = 0; p < NumPar; p++) begin
      acc_clear[p] = squash_i || (s3_last_q && s3_dpar_q == 1'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPar; p++) begin
        if (acc_clear[p]) begin
          acc_q[p] <= '0;
        end else if (s2_valid_i && s2_dpar_i == 1'(p)) begin
          for (int unsigned r = 0; r < MaxRows; r++) begin
            for (int unsigned i = 0; i < Z; i++) begin
              if (s2_mask_i[r][i]) begin
                acc_q[p][r][i] <= acc_q[p][r][i] ^ s2_residue_i[r][i%Lanes];
              end
            end
          end
        end
      end
    end
  end

  // Zero test: blocks of 16 checks, then the whole set
  logic [NumPar-1:0][NumBlocks-1:0] block_nonzero;

  always_comb begin
    for (int unsigned p = 0; p < NumPar; p++) begin
      for (int unsigned r = 0; r < MaxRows; r++) begin
        for (int unsigned b = 0; b < Groups; b++) begin
          block_nonzero[p][r*Groups+b] = |acc_q[p][r][b*Lanes+:Lanes];
        end
      end
    end
  end

  logic                 z1_valid_q;
  logic [NumBlocks-1:0] z1_nonzero_q;
  logic                 z2_valid_q;
  logic                 z2_nonzero_q;
  logic                 syn_valid_q;
  logic                 syn_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_last_q   <= 1'b0;
      z1_valid_q  <= 1'b0;
      z2_valid_q  <= 1'b0;
      syn_valid_q <= 1'b0;
    end else if (squash_i) begin
      s3_last_q   <= 1'b0;
      z1_valid_q  <= 1'b0;
      z2_valid_q  <= 1'b0;
      syn_valid_q <= 1'b0;
    end else begin
      s3_last_q   <= s2_last_i;
      z1_valid_q  <= s3_last_q;
      z2_valid_q  <= z1_valid_q;
      syn_valid_q <= z2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_last_i) begin
      s3_dpar_q <= s2_dpar_i;
    end
    if (s3_last_q) begin
      z1_nonzero_q <= block_nonzero[s3_dpar_q];
    end
    if (z1_valid_q) begin
      z2_nonzero_q <= |z1_nonzero_q;
    end
    if (z2_valid_q) begin
      syn_zero_q <= !z2_nonzero_q;
    end
  end

  assign syn_valid_o = syn_valid_q;
  assign syn_zero_o  = syn_zero_q;

  // Invariants
  `VY_ASSERT(a_clear_idle, s3_last_q |-> !(s2_valid_i && s2_dpar_i == s3_dpar_q))
  `VY_ASSERT(a_last_spacing, s2_last_i |-> !s3_last_q && !$past(s3_last_q))

endmodule
