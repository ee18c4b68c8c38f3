// Proof harness of vy_sel6of16 against the definition of select
module vy_sel6of16_harness
  import vy_pkg::*;
#(
  parameter int unsigned W = LlrW,
  parameter int unsigned Cands = GfSize
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [Cands-1:0][W-1:0] val_i,
  input logic [Cands-1:0]        valid_i
);

  gf_t  [Nm-1:0]        sym;
  logic [Nm-1:0][W-1:0] val;

  vy_sel6of16 #(
    .W    (W),
    .Cands(Cands)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .val_i  (val_i),
    .valid_i(valid_i),
    .sym_o  (sym),
    .val_o  (val)
  );

  // Environment: reset first, the enable tied high as in vy_ecn and vy_ingest
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Inputs of the output now on view, two cycles back
  logic [Cands-1:0][W-1:0] val_s1_q;
  logic [Cands-1:0][W-1:0] val_s2_q;
  logic [Cands-1:0]        valid_s1_q;
  logic [Cands-1:0]        valid_s2_q;
  logic [      1:0]        filled_q = '0;

  always @(posedge clk_i) begin
    val_s1_q   <= val_i;
    valid_s1_q <= valid_i;
    val_s2_q   <= val_s1_q;
    valid_s2_q <= valid_s1_q;
    if (filled_q != 2'd2) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // (val, sym) ordering of select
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

  logic slot_ok;

  always_comb begin
    slot_ok = 1'b1;
    for (int k = 0; k < Nm; k++) begin
      if (ref_found[k] && (sym[k] != ref_sym[k] || val[k] != ref_val[k])) begin
        slot_ok = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && filled_q == 2'd2) begin
      a_select : assert (slot_ok);
    end
  end

endmodule
