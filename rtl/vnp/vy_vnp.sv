// Variable-node processor: sixteen lanes in lockstep. The read side turns the
// lane-order posterior, channel and C2V words into V2C lists for the check node
// seven cycles later. The retire side combines each edge's held V2C vector with
// its new C2V list into the posterior and hard decision five cycles later. The
// edges and valids of both sides run in vy_vnp_seq.
module vy_vnp
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // the submodules clear flops and disable assertions with rst_ni
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input llr_t gamma_ch_i,
  input llr_t gamma_c2v_i,
  input logic squash_i,

  input logic                 rd_valid_i,
  input edge_t                rd_edge_i,
  input postvec_t [Lanes-1:0] rd_post_i,
  input list_t    [Lanes-1:0] rd_ch_i,
  input list_t    [Lanes-1:0] rd_c2v_i,

  output logic              v2c_valid_o,
  output edge_t             v2c_edge_o,
  output list_t [Lanes-1:0] v2c_o,

  input logic              ret_valid_i,
  input edge_t             ret_i,
  input list_t [Lanes-1:0] c2v_new_i,

  output logic                 upd_valid_o,
  output edge_t                upd_edge_o,
  output postvec_t [Lanes-1:0] upd_post_o,
  output gf_t      [Lanes-1:0] upd_dec_o
);

  // Sequencer
  logic [Lanes-1:0]            squash;
  llr_t [Lanes-1:0]            gamma_ch;
  llr_t [Lanes-1:0]            gamma_c2v;
  logic [Lanes-1:0]            rd_valid;
  logic [Lanes-1:0]            rd_use_ch;
  logic [Lanes-1:0]            rd_no_c2v;
  logic [Lanes-1:0][SlotW-1:0] rd_slot;
  logic [Lanes-1:0]            ret_valid;
  logic [Lanes-1:0][SlotW-1:0] ret_slot;

  vy_vnp_seq u_seq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gamma_ch_i (gamma_ch_i),
    .gamma_c2v_i(gamma_c2v_i),
    .squash_i   (squash_i),
    .rd_valid_i (rd_valid_i),
    .rd_edge_i  (rd_edge_i),
    .v2c_valid_o(v2c_valid_o),
    .v2c_edge_o (v2c_edge_o),
    .ret_valid_i(ret_valid_i),
    .ret_i      (ret_i),
    .upd_valid_o(upd_valid_o),
    .upd_edge_o (upd_edge_o),
    .squash_o   (squash),
    .gamma_ch_o (gamma_ch),
    .gamma_c2v_o(gamma_c2v),
    .rd_valid_o (rd_valid),
    .rd_use_ch_o(rd_use_ch),
    .rd_no_c2v_o(rd_no_c2v),
    .rd_slot_o  (rd_slot),
    .ret_valid_o(ret_valid),
    .ret_slot_o (ret_slot)
  );

  // Lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    vy_vnp_lane u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .squash_i   (squash[lane]),
      .gamma_ch_i (gamma_ch[lane]),
      .gamma_c2v_i(gamma_c2v[lane]),
      .rd_valid_i (rd_valid[lane]),
      .rd_use_ch_i(rd_use_ch[lane]),
      .rd_no_c2v_i(rd_no_c2v[lane]),
      .rd_slot_i  (rd_slot[lane]),
      .rd_post_i  (rd_post_i[lane]),
      .rd_ch_i    (rd_ch_i[lane]),
      .rd_c2v_i   (rd_c2v_i[lane]),
      .v2c_o      (v2c_o[lane]),
      .ret_valid_i(ret_valid[lane]),
      .ret_slot_i (ret_slot[lane]),
      .c2v_new_i  (c2v_new_i[lane]),
      .upd_post_o (upd_post_o[lane]),
      .upd_dec_o  (upd_dec_o[lane])
    );
  end

endmodule
