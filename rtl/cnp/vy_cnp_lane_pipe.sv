// Check-node lane around its three ECNs. We scale each V2C list into the check
// domain on entry, delay it for the forward stream and keep the V2C lists and
// forward results of each layer parity in two buffers. The stream muxes feed the
// ECNs from these, and each C2V list is picked from the streams, divided by its
// edge coefficient and delayed to its retire cycle.
module vy_cnp_lane_pipe
  import vy_pkg::*;
#(
  parameter int unsigned BufAw = 8,
  parameter int unsigned OutStages = 9
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Entry
  input logic  in_valid_i,
  input gf_t   in_coef_i,
  input list_t v2c_i,

  // Forward loop and buffer writes of the next cycle
  input logic             fwd_valid_i,
  input logic             fwd_from_v2c_i,
  input logic             v2c_we_next_i,
  input logic [BufAw-1:0] v2c_waddr_next_i,
  input logic             fwd_we_next_i,
  input logic [BufAw-1:0] fwd_waddr_next_i,

  // Backward loop and merge, buffer reads of the next cycle
  input logic             buf_re_next_i,
  input logic [BufAw-1:0] v2c_raddr_next_i,
  input logic [BufAw-1:0] fwd_raddr_next_i,
  input logic             bwd_first_i,
  input logic             bwd_valid_i,

  // Exit
  input  logic  out_valid_i,
  input  logic  out_from_fwd_i,
  input  logic  out_from_last_i,
  input  gf_t   out_coef_i,
  output list_t c2v_o,

  // ECN operands
  output logic  fwd_ecn_valid_o,
  output list_t fwd_ecn_a_o,
  output list_t fwd_ecn_b_o,
  output logic  bwd_ecn_valid_o,
  output list_t bwd_ecn_a_o,
  output list_t bwd_ecn_b_o,
  output logic  merge_ecn_valid_o,
  output list_t merge_ecn_a_o,
  output list_t merge_ecn_b_o,

  // ECN results
  input logic  fwd_result_valid_i,
  input list_t fwd_result_i,
  input logic  bwd_result_valid_i,
  input list_t bwd_result_i,
  input logic  merge_result_valid_i,
  input list_t merge_result_i
);

  `include "vy_assert.svh"

  localparam int unsigned EcnStages = 4;
  localparam int unsigned BufWords = 2 * MaxDeg * Groups;

  function automatic list_t scale(input list_t list, input gf_t coef);
    list_t result;
    result = list;
    for (int unsigned k = 0; k < Nm; k++) begin
      result.sym[k] = vy_gf_pkg::gf_mul(list.sym[k], coef);
    end
    return result;
  endfunction

  // ECN results
  list_t fwd_result;
  list_t bwd_result;
  list_t merge_result;

  assign fwd_result   = fwd_result_i;
  assign bwd_result   = bwd_result_i;
  assign merge_result = merge_result_i;

  // Entry multiply
  list_t v2c_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      v2c_q <= scale(v2c_i, in_coef_i);
    end
  end

  // V2C delay, gives F_0 = V_0 to the forward stream
  list_t [EcnStages-1:0] v2c_delay_q;

  always_ff @(posedge clk_i) begin
    v2c_delay_q <= {v2c_delay_q[EcnStages-2:0], v2c_q};
  end

  // Forward loop
  list_t fwd_stream;

  assign fwd_stream = fwd_from_v2c_i ? v2c_delay_q[EcnStages-1] : fwd_result;

  // Buffer controls arrive a cycle early and are registered here, so that every
  // lane drives its own macros from a flop. A shared net to the macros of all
  // sixteen lanes does not meet the clock.
  logic             v2c_we_q;
  logic [BufAw-1:0] v2c_waddr_q;
  logic             fwd_we_q;
  logic [BufAw-1:0] fwd_waddr_q;
  logic             buf_re_q;
  logic [BufAw-1:0] v2c_raddr_q;
  logic [BufAw-1:0] fwd_raddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2c_we_q    <= 1'b0;
      v2c_waddr_q <= '0;
      fwd_we_q    <= 1'b0;
      fwd_waddr_q <= '0;
      buf_re_q    <= 1'b0;
      v2c_raddr_q <= '0;
      fwd_raddr_q <= '0;
    end else begin
      v2c_we_q <= v2c_we_next_i;
      fwd_we_q <= fwd_we_next_i;
      buf_re_q <= buf_re_next_i;
      if (v2c_we_next_i) begin
        v2c_waddr_q <= v2c_waddr_next_i;
      end
      if (fwd_we_next_i) begin
        fwd_waddr_q <= fwd_waddr_next_i;
      end
      if (buf_re_next_i) begin
        v2c_raddr_q <= v2c_raddr_next_i;
        fwd_raddr_q <= fwd_raddr_next_i;
      end
    end
  end

  // Buffers, one half per layer parity
  list_t v2c_rdata;
  list_t fwd_rdata;

  vy_ram_1r1w #(
    .Words(BufWords),
    .Width(ListW)
  ) u_v2c_buf (
    .clk_i  (clk_i),
    .we_i   (v2c_we_q),
    .waddr_i(v2c_waddr_q),
    .wdata_i(v2c_q),
    .re_i   (buf_re_q),
    .raddr_i(v2c_raddr_q),
    .rdata_o(v2c_rdata)
  );

  vy_ram_1r1w #(
    .Words(BufWords),
    .Width(ListW)
  ) u_fwd_buf (
    .clk_i  (clk_i),
    .we_i   (fwd_we_q),
    .waddr_i(fwd_waddr_q),
    .wdata_i(fwd_stream),
    .re_i   (buf_re_q),
    .raddr_i(fwd_raddr_q),
    .rdata_o(fwd_rdata)
  );

  // Backward loop, B_{d-1} = V_{d-1} comes straight from the entry register
  list_t bwd_stream;

  assign bwd_stream = bwd_first_i ? v2c_q : bwd_result;

  // C_0 = B_1 waits as long as a merge would
  list_t [EcnStages-1:0] last_delay_q;

  always_ff @(posedge clk_i) begin
    last_delay_q <= {last_delay_q[EcnStages-2:0], bwd_stream};
  end

  // ECN operands, the merge shares the backward valid
  assign fwd_ecn_valid_o   = fwd_valid_i;
  assign fwd_ecn_a_o       = fwd_stream;
  assign fwd_ecn_b_o       = v2c_q;
  assign bwd_ecn_valid_o   = bwd_valid_i;
  assign bwd_ecn_a_o       = bwd_stream;
  assign bwd_ecn_b_o       = v2c_rdata;
  assign merge_ecn_valid_o = bwd_valid_i;
  assign merge_ecn_a_o     = fwd_rdata;
  assign merge_ecn_b_o     = bwd_stream;

  // Exit divide and delay to the retire cycle
  list_t                 c2v;
  list_t [OutStages-1:0] out_q;

  always_comb begin
    if (out_from_fwd_i) begin
      c2v = fwd_stream;
    end else if (out_from_last_i) begin
      c2v = last_delay_q[EcnStages-1];
    end else begin
      c2v = merge_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_i) begin
      out_q[0] <= scale(c2v, out_coef_i);
    end
    for (int unsigned k = 1; k < OutStages; k++) begin
      out_q[k] <= out_q[k-1];
    end
  end

  assign c2v_o = out_q[OutStages-1];

  // Checks
  `VY_ASSERT(a_fwd_result_ready, fwd_valid_i && !fwd_from_v2c_i |-> fwd_result_valid_i)
  `VY_ASSERT(a_bwd_result_ready, bwd_valid_i && !bwd_first_i |-> bwd_result_valid_i)
  `VY_ASSERT(a_merge_ready,
             out_valid_i && !out_from_fwd_i && !out_from_last_i |-> merge_result_valid_i)
  `VY_ASSERT(a_one_source, !(out_from_fwd_i && out_from_last_i))
  `VY_ASSERT(a_buf_order, !(v2c_we_q && buf_re_q && v2c_waddr_q == v2c_raddr_q))
  `VY_ASSERT(a_fwd_buf_order, !(fwd_we_q && buf_re_q && fwd_waddr_q == fwd_raddr_q))
  `VY_ASSERT_INIT(a_buf_fits, BufWords <= (1 << BufAw))

endmodule
