// Two-stage lane rotator. Output k takes input (k + shift) mod Lanes, or input
// (k - shift) mod Lanes when Reverse is set. The first stage turns by the upper
// shift bits in steps of four lanes and the second by the lower bits.
module vy_rotate
  import vy_pkg::*;
#(
  parameter int unsigned Width = 8,
  parameter bit Reverse = 1'b0,
  localparam int unsigned ShiftW = $clog2(Lanes)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                         en_i,
  input logic [ShiftW-1:0]            shift_i,
  input logic [ Lanes-1:0][Width-1:0] data_i,

  output logic [Lanes-1:0][Width-1:0] data_o
);

  `include "vy_assert.svh"

  localparam int unsigned FineW = 2;
  localparam int unsigned CoarseW = ShiftW - FineW;
  localparam int unsigned CoarseStep = 1 << FineW;

  // Coarse stage
  logic [Lanes-1:0][Width-1:0] coarse_d;
  logic [Lanes-1:0][Width-1:0] coarse_q;
  logic [FineW-1:0]            fine_q;
  logic                        en_q;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      coarse_d[k] = '0;
      for (int unsigned j = 0; j < (1 << CoarseW); j++) begin
        if (shift_i[ShiftW-1:FineW] == CoarseW'(j)) begin
          coarse_d[k] = Reverse ? data_i[ShiftW'(k-j*CoarseStep)] : data_i[ShiftW'(k+j*CoarseStep)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= en_i;
    end
  end

  // The stage loads every cycle. Only a word whose enable is set reaches data_o, so
  // en_i drives one flop and not the select of every coarse bit.
  always_ff @(posedge clk_i) begin
    coarse_q <= coarse_d;
    fine_q   <= shift_i[FineW-1:0];
  end

  // Fine stage
  logic [Lanes-1:0][Width-1:0] fine_d;

  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      fine_d[k] = '0;
      for (int unsigned j = 0; j < (1 << FineW); j++) begin
        if (fine_q == FineW'(j)) begin
          fine_d[k] = Reverse ? coarse_q[ShiftW'(k-j)] : coarse_q[ShiftW'(k+j)];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_q) begin
      data_o <= fine_d;
    end
  end

  `VY_ASSERT_INIT(a_lanes_pow2, Lanes == (1 << ShiftW) && ShiftW > FineW)

endmodule
