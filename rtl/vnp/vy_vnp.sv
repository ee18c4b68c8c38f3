// Variable-node processor: sixteen lanes in lockstep. The read side turns the
// lane-order posterior, channel and C2V words into V2C lists for the check node
// seven cycles later. The retire side combines each edge's held V2C vector with
// its new C2V list into the posterior and hard decision five cycles later.
module vy_vnp
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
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

  `include "vy_assert.svh"

  // Edge and valid of the read side
  logic  [LatV2c-1:0] v2c_valid_q;
  edge_t [LatV2c-1:0] v2c_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2c_valid_q <= '0;
    end else if (squash_i) begin
      v2c_valid_q <= '0;
    end else begin
      v2c_valid_q <= {v2c_valid_q[LatV2c-2:0], rd_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      v2c_edge_q[0] <= rd_edge_i;
    end
    for (int unsigned i = 1; i < LatV2c; i++) begin
      if (v2c_valid_q[i-1]) begin
        v2c_edge_q[i] <= v2c_edge_q[i-1];
      end
    end
  end

  // Work in flight is dropped in the squash cycle as well
  assign v2c_valid_o = v2c_valid_q[LatV2c-1] && !squash_i;
  assign v2c_edge_o  = v2c_edge_q[LatV2c-1];

  // Edge and valid of the retire side
  logic  [LatUpd-1:0] upd_valid_q;
  edge_t [LatUpd-1:0] upd_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= '0;
    end else if (squash_i) begin
      upd_valid_q <= '0;
    end else begin
      upd_valid_q <= {upd_valid_q[LatUpd-2:0], ret_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_i) begin
      upd_edge_q[0] <= ret_i;
    end
    for (int unsigned i = 1; i < LatUpd; i++) begin
      if (upd_valid_q[i-1]) begin
        upd_edge_q[i] <= upd_edge_q[i-1];
      end
    end
  end

  assign upd_valid_o = upd_valid_q[LatUpd-1] && !squash_i;
  assign upd_edge_o  = upd_edge_q[LatUpd-1];

  // Lanes
  logic use_ch;

  assign use_ch = rd_edge_i.iter_first && rd_edge_i.first_touch;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    vy_vnp_lane u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .squash_i   (squash_i),
      .gamma_ch_i (gamma_ch_i),
      .gamma_c2v_i(gamma_c2v_i),
      .rd_valid_i (rd_valid_i),
      .rd_use_ch_i(use_ch),
      .rd_no_c2v_i(rd_edge_i.iter_first),
      .rd_slot_i  (rd_edge_i.slot),
      .rd_post_i  (rd_post_i[lane]),
      .rd_ch_i    (rd_ch_i[lane]),
      .rd_c2v_i   (rd_c2v_i[lane]),
      .v2c_o      (v2c_o[lane]),
      .ret_valid_i(ret_valid_i),
      .ret_slot_i (ret_i.slot),
      .c2v_new_i  (c2v_new_i[lane]),
      .upd_post_o (upd_post_o[lane]),
      .upd_dec_o  (upd_dec_o[lane])
    );
  end

  `VY_ASSERT(a_squash_idle, squash_i |-> !rd_valid_i && !ret_valid_i)

  // The offsets change only at a decode start, which comes after the squash of the
  // decode before, so every read and retire of one decode must see the same pair
`ifndef SYNTHESIS
  logic gamma_use;
  logic gamma_used_q;
  llr_t gamma_ch_seen_q;
  llr_t gamma_c2v_seen_q;

  assign gamma_use = rd_valid_i || ret_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gamma_used_q <= 1'b0;
    end else if (squash_i) begin
      gamma_used_q <= 1'b0;
    end else if (gamma_use) begin
      gamma_used_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gamma_use) begin
      gamma_ch_seen_q  <= gamma_ch_i;
      gamma_c2v_seen_q <= gamma_c2v_i;
    end
  end

  `VY_ASSERT(
      a_gamma_steady,
      gamma_use && gamma_used_q |-> gamma_ch_i == gamma_ch_seen_q && gamma_c2v_i == gamma_c2v_seen_q)
`endif

endmodule
