// Proof harness of vy_ecn. The selector is cut out and its outputs follow the slot
// form of its contract, so this proof covers the sums, the merge and the valid
// pipeline.
module vy_ecn_harness
  import vy_pkg::*;
(
  input logic  clk_i,
  input logic  rst_ni,
  input logic  valid_i,
  input list_t a_i,
  input list_t b_i
);

  logic  valid;
  list_t list;

  vy_ecn u_dut (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .a_i    (a_i),
    .b_i    (b_i),
    .valid_o(valid),
    .c_o    (list)
  );

  vy_sel6of16_contract #(
    .W    (LlrW),
    .Cands(GfSize)
  ) u_contract (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .val_i  (u_dut.merged_q),
    .valid_i(u_dut.present_q),
    .sym_o  (u_dut.sel_sym),
    .val_o  (u_dut.sel_llr)
  );

  vy_ecn_invariants u_invariants (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_i         (u_dut.sym_q[0]),
    .merged_valid_i(u_dut.valid_q[1]),
    .present_i     (u_dut.present_q),
    .valid_i       (valid),
    .list_i        (list),
    .first_llr_i   (u_dut.sel_llr[0])
  );

  // Distinct symbols and nondecreasing LLRs, entry 0 is zero by the list format
  function automatic logic well_formed(input list_t candidate);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < Nm; i++) begin
      for (int j = i + 1; j < Nm; j++) begin
        if (candidate.sym[i] == candidate.sym[j]) begin
          ok = 1'b0;
        end
      end
    end
    for (int k = 2; k < Nm; k++) begin
      if (candidate.llr[k] < candidate.llr[k-1]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Environment: reset first, well-formed lists whenever valid_i is set
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (valid_i) begin
      assume (well_formed(a_i) && well_formed(b_i));
    end
  end

  // The checked output must be reachable within the depth
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_output : cover (valid);
    end
  end

endmodule
