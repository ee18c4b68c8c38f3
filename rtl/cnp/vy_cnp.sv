// Check-node processor: sixteen lanes in lockstep behind one sequencer. The
// forward recurrence follows the V2C stream, and the last edge of each group starts
// a backward token that circulates every four cycles, stepping the backward and
// merge ECNs down to edge 0. Each token also schedules one C2V list, which leaves
// exactly LatCnp cycles after the V2C arrival of the last edge plus four cycles per
// edge below it, on the cycle of its retire event. The sequencer is vy_cnp_seq.
module vy_cnp
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // the submodules clear flops and disable assertions with rst_ni
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic              v2c_valid_i,
  input edge_t             v2c_edge_i,
  input list_t [Lanes-1:0] v2c_i,

  input  logic              ret_valid_i,
  input  edge_t             ret_i,
  output logic              c2v_valid_o,
  output list_t [Lanes-1:0] c2v_o
);

  localparam int unsigned EntryStages = 1;
  localparam int unsigned OutStages = LatCnp - EntryStages;
  localparam int unsigned HalfWords = MaxDeg * Groups;
  localparam int unsigned BufAw = $clog2(2 * HalfWords);

  // Sequencer
  logic [Lanes-1:0]            in_valid;
  gf_t  [Lanes-1:0]            in_coef;
  logic [Lanes-1:0]            fwd_valid;
  logic [Lanes-1:0]            fwd_from_v2c;
  logic [Lanes-1:0]            v2c_we_next;
  logic [Lanes-1:0][BufAw-1:0] v2c_waddr_next;
  logic [Lanes-1:0]            fwd_we_next;
  logic [Lanes-1:0][BufAw-1:0] fwd_waddr_next;
  logic [Lanes-1:0]            buf_re_next;
  logic [Lanes-1:0][BufAw-1:0] v2c_raddr_next;
  logic [Lanes-1:0][BufAw-1:0] fwd_raddr_next;
  logic [Lanes-1:0]            bwd_first;
  logic [Lanes-1:0]            bwd_valid;
  logic [Lanes-1:0]            out_valid;
  logic [Lanes-1:0]            out_from_fwd;
  logic [Lanes-1:0]            out_from_last;
  gf_t  [Lanes-1:0]            out_coef;

  vy_cnp_seq #(
    .BufAw    (BufAw),
    .OutStages(OutStages)
  ) u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .squash_i        (squash_i),
    .v2c_valid_i     (v2c_valid_i),
    .v2c_edge_i      (v2c_edge_i),
    .ret_valid_i     (ret_valid_i),
    .ret_i           (ret_i),
    .c2v_valid_o     (c2v_valid_o),
    .in_valid_o      (in_valid),
    .in_coef_o       (in_coef),
    .fwd_valid_o     (fwd_valid),
    .fwd_from_v2c_o  (fwd_from_v2c),
    .v2c_we_next_o   (v2c_we_next),
    .v2c_waddr_next_o(v2c_waddr_next),
    .fwd_we_next_o   (fwd_we_next),
    .fwd_waddr_next_o(fwd_waddr_next),
    .buf_re_next_o   (buf_re_next),
    .v2c_raddr_next_o(v2c_raddr_next),
    .fwd_raddr_next_o(fwd_raddr_next),
    .bwd_first_o     (bwd_first),
    .bwd_valid_o     (bwd_valid),
    .out_valid_o     (out_valid),
    .out_from_fwd_o  (out_from_fwd),
    .out_from_last_o (out_from_last),
    .out_coef_o      (out_coef)
  );

  // Lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    vy_cnp_lane #(
      .BufAw    (BufAw),
      .OutStages(OutStages)
    ) u_lane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (in_valid[lane]),
      .in_coef_i       (in_coef[lane]),
      .v2c_i           (v2c_i[lane]),
      .fwd_valid_i     (fwd_valid[lane]),
      .fwd_from_v2c_i  (fwd_from_v2c[lane]),
      .v2c_we_next_i   (v2c_we_next[lane]),
      .v2c_waddr_next_i(v2c_waddr_next[lane]),
      .fwd_we_next_i   (fwd_we_next[lane]),
      .fwd_waddr_next_i(fwd_waddr_next[lane]),
      .buf_re_next_i   (buf_re_next[lane]),
      .v2c_raddr_next_i(v2c_raddr_next[lane]),
      .fwd_raddr_next_i(fwd_raddr_next[lane]),
      .bwd_first_i     (bwd_first[lane]),
      .bwd_valid_i     (bwd_valid[lane]),
      .out_valid_i     (out_valid[lane]),
      .out_from_fwd_i  (out_from_fwd[lane]),
      .out_from_last_i (out_from_last[lane]),
      .out_coef_i      (out_coef[lane]),
      .c2v_o           (c2v_o[lane])
    );
  end

endmodule
