// Elementary check node of two lists, one pair per cycle and four cycles deep.
// Stage 1 forms the 36 saturated sums with their symbols. Stage 2 merges them by
// symbol, where each grid row holds at most one sum per output symbol, so the
// merged value is the minimum of six one-hot picks. Stages 3 and 4 select the six
// best symbols.
module vy_ecn
  import vy_pkg::*;
(
  input  logic  clk_i,
  // verilator lint_off SYNCASYNCNET // the disable iff of every assertion is a synchronous use
  input  logic  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic  valid_i,
  input  list_t a_i,
  input  list_t b_i,
  output logic  valid_o,
  output list_t c_o
);

  `include "vy_assert.svh"

  localparam int unsigned Stages = 4;
  localparam int unsigned Pairs = Nm / 2;
  localparam int unsigned SumW = LlrW + 1;
  localparam logic [SumW-1:0] Absent = SumW'(1 << LlrW);

  // Full LLR columns, entry 0 is zero
  llr_t [Nm-1:0] a_llr;
  llr_t [Nm-1:0] b_llr;

  assign a_llr = {a_i.llr, llr_t'(0)};
  assign b_llr = {b_i.llr, llr_t'(0)};

  // Stage 1: sum grid
  llr_t [Nm-1:0][Nm-1:0] sum_d;
  llr_t [Nm-1:0][Nm-1:0] sum_q;
  gf_t  [Nm-1:0][Nm-1:0] sym_d;
  gf_t  [Nm-1:0][Nm-1:0] sym_q;

  always_comb begin
    for (int unsigned i = 0; i < Nm; i++) begin
      for (int unsigned j = 0; j < Nm; j++) begin
        logic [SumW-1:0] sum;
        sum = SumW'(a_llr[i]) + SumW'(b_llr[j]);
        sum_d[i][j] = sum[LlrW] ? llr_t'(LlrMax) : sum[LlrW-1:0];
        sym_d[i][j] = a_i.sym[i] ^ b_i.sym[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
    sym_q <= sym_d;
  end

  // Stage 2: merge by symbol, an absent symbol carries the value Absent
  logic [GfSize-1:0][SumW-1:0] merged_d;
  llr_t [GfSize-1:0]           merged_q;
  logic [GfSize-1:0]           present_q;

  always_comb begin
    for (int unsigned s = 0; s < GfSize; s++) begin
      logic [Nm-1:0][SumW-1:0] row_val;
      logic [Pairs-1:0][SumW-1:0] pair_min;
      logic [SumW-1:0] quad_min;

      for (int unsigned i = 0; i < Nm; i++) begin
        logic hit;
        llr_t pick;
        hit  = 1'b0;
        pick = '0;
        for (int unsigned j = 0; j < Nm; j++) begin
          if (sym_q[i][j] == gf_t'(s)) begin
            hit  = 1'b1;
            pick = pick | sum_q[i][j];
          end
        end
        row_val[i] = hit ? SumW'(pick) : Absent;
      end

      for (int unsigned k = 0; k < Pairs; k++) begin
        pair_min[k] = (row_val[2*k+1] < row_val[2*k]) ? row_val[2*k+1] : row_val[2*k];
      end
      quad_min = (pair_min[1] < pair_min[0]) ? pair_min[1] : pair_min[0];
      merged_d[s] = (pair_min[2] < quad_min) ? pair_min[2] : quad_min;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < GfSize; s++) begin
      merged_q[s]  <= merged_d[s][LlrW-1:0];
      present_q[s] <= !merged_d[s][LlrW];
    end
  end

  // Stages 3 and 4: best six
  gf_t  [Nm-1:0] sel_sym;
  llr_t [Nm-1:0] sel_llr;

  vy_sel6of16 #(
    .W(LlrW)
  ) u_sel (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .val_i  (merged_q),
    .valid_i(present_q),
    .sym_o  (sel_sym),
    .val_o  (sel_llr)
  );

  assign c_o.sym = sel_sym;
  assign c_o.llr = sel_llr[Nm-1:1];

  // Valid pipeline
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // Checks
  function automatic logic distinct(input gf_t [Nm-1:0] sym);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < Nm; i++) begin
      for (int unsigned j = i + 1; j < Nm; j++) begin
        if (sym[i] == sym[j]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic ordered(input gf_t [Nm-1:0] sym, input llr_t [Nm-1:0] llr);
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 1; k < Nm; k++) begin
      if (llr[k] < llr[k-1] || (llr[k] == llr[k-1] && sym[k] < sym[k-1])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic int unsigned count_present(input logic [GfSize-1:0] present);
    int unsigned count;
    count = 0;
    for (int unsigned s = 0; s < GfSize; s++) begin
      count += 32'(present[s]);
    end
    return count;
  endfunction

  // The merge tree below is written for six rows
  `VY_ASSERT_INIT(a_six_rows, Nm == 6)
  `VY_ASSERT(a_a_distinct, valid_i |-> distinct(a_i.sym))
  `VY_ASSERT(a_b_distinct, valid_i |-> distinct(b_i.sym))
  `VY_ASSERT(a_enough_present, valid_q[1] |-> count_present(present_q) >= Nm)
  `VY_ASSERT(a_out_distinct, valid_o |-> distinct(c_o.sym))
  `VY_ASSERT(a_out_ordered, valid_o |-> ordered(sel_sym, sel_llr))
  `VY_ASSERT(a_out_first_zero, valid_o |-> sel_llr[0] == '0)

endmodule
