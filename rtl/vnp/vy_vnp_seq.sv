// Sequencer of the variable node, which carries the edge and valid of every
// operation past the sixteen lanes. We delay each read's edge by the seven cycles
// to its V2C lists and each retire's edge by the five cycles to its update, and
// drop both in a squash. Every shared lane input goes out with one copy per lane.
module vy_vnp_seq
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input llr_t gamma_ch_i,
  input llr_t gamma_c2v_i,
  input logic squash_i,

  input  logic  rd_valid_i,
  input  edge_t rd_edge_i,
  output logic  v2c_valid_o,
  output edge_t v2c_edge_o,

  input  logic  ret_valid_i,
  input  edge_t ret_i,
  output logic  upd_valid_o,
  output edge_t upd_edge_o,

  // Lane copies
  output logic [Lanes-1:0]            squash_o,
  output llr_t [Lanes-1:0]            gamma_ch_o,
  output llr_t [Lanes-1:0]            gamma_c2v_o,
  output logic [Lanes-1:0]            rd_valid_o,
  output logic [Lanes-1:0]            rd_use_ch_o,
  output logic [Lanes-1:0]            rd_no_c2v_o,
  output logic [Lanes-1:0][SlotW-1:0] rd_slot_o,
  output logic [Lanes-1:0]            ret_valid_o,
  output logic [Lanes-1:0][SlotW-1:0] ret_slot_o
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

  // Lane copies
  logic use_ch;

  assign use_ch = rd_edge_i.iter_first && rd_edge_i.first_touch;

  assign squash_o    = {Lanes{squash_i}};
  assign gamma_ch_o  = {Lanes{gamma_ch_i}};
  assign gamma_c2v_o = {Lanes{gamma_c2v_i}};
  assign rd_valid_o  = {Lanes{rd_valid_i}};
  assign rd_use_ch_o = {Lanes{use_ch}};
  assign rd_no_c2v_o = {Lanes{rd_edge_i.iter_first}};
  assign rd_slot_o   = {Lanes{rd_edge_i.slot}};
  assign ret_valid_o = {Lanes{ret_valid_i}};
  assign ret_slot_o  = {Lanes{ret_i.slot}};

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
