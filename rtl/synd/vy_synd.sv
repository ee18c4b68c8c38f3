// Syndrome and output unit. It keeps the syndrome accumulators and corrected
// counts of both decision parities and three decision buffers, reports whether an
// iteration's syndrome is zero 11 cycles after its last retire event, and streams
// the final decisions and the status word of every job on m_axis.
module vy_synd
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // the submodules clear flops and disable assertions with rst_ni
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic                  rd_valid_i,
  input edge_t                 rd_edge_i,
  input list_t     [Lanes-1:0] rd_ch_i,
  input logic                  ret_valid_i,
  input edge_t                 ret_i,
  input col_rows_t             ret_rows_i,
  input logic                  upd_valid_i,
  input edge_t                 upd_edge_i,
  input gf_t       [Lanes-1:0] upd_dec_i,

  output logic syn_valid_o,
  output logic syn_zero_o,

  input  logic     dec_end_valid_i,
  input  dec_end_t dec_end_i,
  output logic     obuf_free_o,

  input  logic         so_valid_i,
  input  status_only_t so_i,
  output logic         so_ready_o,

  output logic             m_axis_tvalid_o,
  input  logic             m_axis_tready_i,
  output logic [AxisW-1:0] m_axis_tdata_o,
  output logic             m_axis_tlast_o,
  output logic             m_axis_tuser_o,

  output logic            pkt_done_o,
  output logic [TagW-1:0] pkt_done_tag_o
);

  `include "vy_assert.svh"

  // Columns 34 and 35 are parity in every profile, so no copy keeps them
  localparam int unsigned MinRows = 2;
  localparam int unsigned PayloadCols = NumCols - MinRows;

  logic              buf_re;
  logic [  ColW-1:0] buf_col;
  gf_t  [     Z-1:0] buf_word;
  logic [CountW-1:0] corrected;

  // Syndrome
  logic                          s2_valid;
  logic                          s2_last;
  logic                          s2_dpar;
  gf_t  [MaxRows-1:0][Lanes-1:0] s2_residue;
  logic [MaxRows-1:0][    Z-1:0] s2_mask;

  vy_synd_prod u_prod (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .squash_i    (squash_i),
    .ret_valid_i (ret_valid_i),
    .ret_i       (ret_i),
    .ret_rows_i  (ret_rows_i),
    .upd_valid_i (upd_valid_i),
    .upd_edge_i  (upd_edge_i),
    .upd_dec_i   (upd_dec_i),
    .s2_valid_o  (s2_valid),
    .s2_last_o   (s2_last),
    .s2_dpar_o   (s2_dpar),
    .s2_residue_o(s2_residue),
    .s2_mask_o   (s2_mask)
  );

  vy_synd_acc u_acc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .squash_i    (squash_i),
    .s2_valid_i  (s2_valid),
    .s2_last_i   (s2_last),
    .s2_dpar_i   (s2_dpar),
    .s2_residue_i(s2_residue),
    .s2_mask_i   (s2_mask),
    .syn_valid_o (syn_valid_o),
    .syn_zero_o  (syn_zero_o)
  );

  vy_synd_dec #(
    .PayloadCols(PayloadCols)
  ) u_dec (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .squash_i   (squash_i),
    .rd_valid_i (rd_valid_i),
    .rd_edge_i  (rd_edge_i),
    .rd_ch_i    (rd_ch_i),
    .upd_valid_i(upd_valid_i),
    .upd_edge_i (upd_edge_i),
    .upd_dec_i  (upd_dec_i),
    .end_valid_i(dec_end_valid_i),
    .end_emit_i (dec_end_i.emit),
    .end_dpar_i (dec_end_i.dpar),
    .buf_re_i   (buf_re),
    .buf_col_i  (buf_col),
    .buf_word_o (buf_word),
    .corrected_o(corrected)
  );

  vy_synd_out #(
    .PayloadCols(PayloadCols)
  ) u_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .dec_end_valid_i(dec_end_valid_i),
    .dec_end_i      (dec_end_i),
    .corrected_i    (corrected),
    .obuf_free_o    (obuf_free_o),
    .buf_re_o       (buf_re),
    .buf_col_o      (buf_col),
    .buf_word_i     (buf_word),
    .so_valid_i     (so_valid_i),
    .so_i           (so_i),
    .so_ready_o     (so_ready_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .pkt_done_o     (pkt_done_o),
    .pkt_done_tag_o (pkt_done_tag_o)
  );

endmodule
