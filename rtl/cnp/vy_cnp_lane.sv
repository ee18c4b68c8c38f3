// One check-node lane. V2C lists are turned into the check domain on entry and
// run through a forward ECN loop, while the V2C lists and forward results of each
// layer parity are kept in two buffers. When the last edge of a group arrives, a
// backward ECN loop and a merge ECN walk the edges back down, and every C2V list is
// divided by its edge coefficient and delayed to its retire cycle. The ECNs are
// vy_ecn, and the rest of the lane sits in vy_cnp_lane_pipe.
module vy_cnp_lane
  import vy_pkg::*;
#(
  parameter int unsigned BufAw = 8,
  parameter int unsigned OutStages = 9
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // the submodules clear flops and disable assertions with rst_ni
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
  output list_t c2v_o
);

  // Multiply, buffers, stream muxes and exit
  logic  fwd_ecn_valid;
  list_t fwd_ecn_a;
  list_t fwd_ecn_b;
  logic  bwd_ecn_valid;
  list_t bwd_ecn_a;
  list_t bwd_ecn_b;
  logic  merge_ecn_valid;
  list_t merge_ecn_a;
  list_t merge_ecn_b;
  logic  fwd_result_valid;
  list_t fwd_result;
  logic  bwd_result_valid;
  list_t bwd_result;
  logic  merge_result_valid;
  list_t merge_result;

  vy_cnp_lane_pipe #(
    .BufAw    (BufAw),
    .OutStages(OutStages)
  ) u_pipe (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .in_valid_i          (in_valid_i),
    .in_coef_i           (in_coef_i),
    .v2c_i               (v2c_i),
    .fwd_valid_i         (fwd_valid_i),
    .fwd_from_v2c_i      (fwd_from_v2c_i),
    .v2c_we_next_i       (v2c_we_next_i),
    .v2c_waddr_next_i    (v2c_waddr_next_i),
    .fwd_we_next_i       (fwd_we_next_i),
    .fwd_waddr_next_i    (fwd_waddr_next_i),
    .buf_re_next_i       (buf_re_next_i),
    .v2c_raddr_next_i    (v2c_raddr_next_i),
    .fwd_raddr_next_i    (fwd_raddr_next_i),
    .bwd_first_i         (bwd_first_i),
    .bwd_valid_i         (bwd_valid_i),
    .out_valid_i         (out_valid_i),
    .out_from_fwd_i      (out_from_fwd_i),
    .out_from_last_i     (out_from_last_i),
    .out_coef_i          (out_coef_i),
    .c2v_o               (c2v_o),
    .fwd_ecn_valid_o     (fwd_ecn_valid),
    .fwd_ecn_a_o         (fwd_ecn_a),
    .fwd_ecn_b_o         (fwd_ecn_b),
    .bwd_ecn_valid_o     (bwd_ecn_valid),
    .bwd_ecn_a_o         (bwd_ecn_a),
    .bwd_ecn_b_o         (bwd_ecn_b),
    .merge_ecn_valid_o   (merge_ecn_valid),
    .merge_ecn_a_o       (merge_ecn_a),
    .merge_ecn_b_o       (merge_ecn_b),
    .fwd_result_valid_i  (fwd_result_valid),
    .fwd_result_i        (fwd_result),
    .bwd_result_valid_i  (bwd_result_valid),
    .bwd_result_i        (bwd_result),
    .merge_result_valid_i(merge_result_valid),
    .merge_result_i      (merge_result)
  );

  // Forward loop
  vy_ecn u_fwd_ecn (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(fwd_ecn_valid),
    .a_i    (fwd_ecn_a),
    .b_i    (fwd_ecn_b),
    .valid_o(fwd_result_valid),
    .c_o    (fwd_result)
  );

  // Backward loop
  vy_ecn u_bwd_ecn (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(bwd_ecn_valid),
    .a_i    (bwd_ecn_a),
    .b_i    (bwd_ecn_b),
    .valid_o(bwd_result_valid),
    .c_o    (bwd_result)
  );

  // Merge
  vy_ecn u_merge_ecn (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(merge_ecn_valid),
    .a_i    (merge_ecn_a),
    .b_i    (merge_ecn_b),
    .valid_o(merge_result_valid),
    .c_o    (merge_result)
  );

endmodule
