// Contract of vy_sel6of16, checked in its own proof and assumed in the ECN proof
module vy_sel6of16_contract
  import vy_pkg::*;
#(
  parameter int unsigned W = PostW,
  parameter int unsigned Cands = GfSize
) (
  input logic clk_i,
  input logic rst_ni,
  input logic en_i,

  input logic [Cands-1:0][W-1:0] val_i,
  input logic [Cands-1:0]        valid_i,

  input gf_t  [Nm-1:0]        sym_o,
  input logic [Nm-1:0][W-1:0] val_o
);

  `include "vy_assert.svh"

  localparam int unsigned Loaded = 2;

  // Inputs of the output now on view, two enabled cycles back
  logic [Cands-1:0][W-1:0] val_s1_q;
  logic [Cands-1:0][W-1:0] val_s2_q;
  logic [Cands-1:0]        valid_s1_q;
  logic [Cands-1:0]        valid_s2_q;
  logic [      1:0]        loaded_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      val_s1_q   <= val_i;
      valid_s1_q <= valid_i;
      val_s2_q   <= val_s1_q;
      valid_s2_q <= valid_s1_q;
    end
  end

  // The selector stages have no reset, so the check waits for two loads after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else if (en_i && loaded_q != 2'(Loaded)) begin
      loaded_q <= loaded_q + 1'b1;
    end
  end

  function automatic logic ahead(input logic [W-1:0] val_a, input gf_t sym_a,
                                 input logic [W-1:0] val_b, input gf_t sym_b);
    return val_a < val_b || (val_a == val_b && sym_a < sym_b);
  endfunction

  // Reference: take the best remaining valid candidate six times
  gf_t  [Nm-1:0]        ref_sym;
  logic [Nm-1:0][W-1:0] ref_val;
  logic [Nm-1:0]        ref_found;

  always_comb begin
    logic [Cands-1:0] left;
    left = valid_s2_q;
    for (int k = 0; k < Nm; k++) begin
      ref_found[k] = 1'b0;
      ref_sym[k]   = '0;
      ref_val[k]   = '0;
      for (int x = 0; x < Cands; x++) begin
        if (left[x] && (!ref_found[k] || ahead(
                val_s2_q[x], gf_t'(x), ref_val[k], ref_sym[k]
            ))) begin
          ref_found[k] = 1'b1;
          ref_sym[k]   = gf_t'(x);
          ref_val[k]   = val_s2_q[x];
        end
      end
      if (ref_found[k]) begin
        left[ref_sym[k]] = 1'b0;
      end
    end
  end

  // With fewer than six valid candidates only the filled slots are checked
  logic slot_ok;

  always_comb begin
    slot_ok = 1'b1;
    for (int k = 0; k < Nm; k++) begin
      if (ref_found[k] && (sym_o[k] != ref_sym[k] || val_o[k] != ref_val[k])) begin
        slot_ok = 1'b0;
      end
    end
  end

  `VY_PROVE(a_select, loaded_q != 2'(Loaded) || slot_ok)

  // The same contract slot by slot: every filled slot holds a valid candidate with
  // its value, each slot ranks ahead of the next, and with six or more valid
  // candidates none left out ranks ahead of slot 5
  localparam int unsigned ValidCountW = $clog2(Cands + 1);

  logic [ValidCountW-1:0] valid_count;
  logic                   fill_ok;
  logic                   order_ok;
  logic                   best_ok;

  always_comb begin
    valid_count = '0;
    for (int x = 0; x < Cands; x++) begin
      valid_count = valid_count + ValidCountW'(valid_s2_q[x]);
    end
  end

  always_comb begin
    fill_ok  = 1'b1;
    order_ok = 1'b1;
    best_ok  = 1'b1;
    for (int k = 0; k < Nm; k++) begin
      if (32'(valid_count) > k) begin
        if (32'(sym_o[k]) >= Cands || !valid_s2_q[sym_o[k]] || val_o[k] != val_s2_q[sym_o[k]]) begin
          fill_ok = 1'b0;
        end
        if (k > 0 && !ahead(val_o[k-1], sym_o[k-1], val_o[k], sym_o[k])) begin
          order_ok = 1'b0;
        end
      end
    end
    for (int x = 0; x < Cands; x++) begin
      logic listed;
      listed = 1'b0;
      for (int k = 0; k < Nm; k++) begin
        if (sym_o[k] == gf_t'(x)) begin
          listed = 1'b1;
        end
      end
      if (32'(valid_count) >= Nm && valid_s2_q[x] && !listed && !ahead(
              val_o[Nm-1], sym_o[Nm-1], val_s2_q[x], gf_t'(x)
          )) begin
        best_ok = 1'b0;
      end
    end
  end

  `VY_PROVE(a_slot_fill, loaded_q != 2'(Loaded) || fill_ok)
  `VY_PROVE(a_slot_order, loaded_q != 2'(Loaded) || order_ok)
  `VY_PROVE(a_slot_best, loaded_q != 2'(Loaded) || best_ok)

endmodule
