// Posterior, C2V and channel-list memories of the decode core. An issue event
// reads its window from sixteen banks and the rotator turns bank order into lane
// order, so the lane-order words leave four cycles later. Posterior updates are
// rotated back into bank order and written together with the C2V word seven
// cycles after the retire event. Bank b holds symbol v of column c at word
// 4c + floor(v / 16) where v mod 16 = b. The memories sit in vy_mem_bank, and the
// addressing and the delay lines around them in vy_mem_pipe.
module vy_mem
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input logic  iss_valid_i,
  input edge_t iss_i,
  input logic  ret_valid_i,
  input edge_t ret_i,
  input logic  squash_i,

  input logic               chw_valid_i,
  input logic               chw_page_i,
  input logic  [PageAw-1:0] chw_addr_i,
  input list_t [ Lanes-1:0] chw_data_i,

  output logic                 rd_valid_o,
  output edge_t                rd_edge_o,
  output postvec_t [Lanes-1:0] rd_post_o,
  output list_t    [Lanes-1:0] rd_ch_o,
  output list_t    [Lanes-1:0] rd_c2v_o,

  input logic                 upd_valid_i,
  input edge_t                upd_edge_i,
  input postvec_t [Lanes-1:0] upd_post_i,
  input list_t    [Lanes-1:0] c2v_new_i
);

  `include "vy_assert.svh"

  localparam int unsigned ShiftW = $clog2(Lanes);
  localparam int unsigned LaneWordW = PostVecW + ListW;

  // Addressing and pipelines
  logic                           read;
  logic                           read_page;
  logic  [ Lanes-1:0][PageAw-1:0] read_words;
  logic  [ C2vAw-1:0]             c2v_raddr;
  logic                           post_we;
  logic  [ Lanes-1:0][PageAw-1:0] post_words;
  logic                           c2v_we;
  logic  [ C2vAw-1:0]             c2v_waddr;
  list_t [ Lanes-1:0]             c2v_wdata;
  list_t [ Lanes-1:0]             c2v_rdata;
  logic                           rotate_read_en;
  logic  [ShiftW-1:0]             rotate_read_shift;
  logic                           rotate_write_en;

  vy_mem_pipe u_pipe (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .iss_valid_i        (iss_valid_i),
    .iss_i              (iss_i),
    .ret_valid_i        (ret_valid_i),
    .ret_i              (ret_i),
    .squash_i           (squash_i),
    .upd_valid_i        (upd_valid_i),
    .upd_edge_i         (upd_edge_i),
    .c2v_new_i          (c2v_new_i),
    .read_o             (read),
    .read_page_o        (read_page),
    .read_words_o       (read_words),
    .c2v_raddr_o        (c2v_raddr),
    .post_we_o          (post_we),
    .post_words_o       (post_words),
    .c2v_we_o           (c2v_we),
    .c2v_waddr_o        (c2v_waddr),
    .c2v_wdata_o        (c2v_wdata),
    .c2v_rdata_i        (c2v_rdata),
    .rotate_read_en_o   (rotate_read_en),
    .rotate_read_shift_o(rotate_read_shift),
    .rotate_write_en_o  (rotate_write_en),
    .rd_valid_o         (rd_valid_o),
    .rd_edge_o          (rd_edge_o),
    .rd_c2v_o           (rd_c2v_o)
  );

  // Posterior updates back to bank order
  postvec_t [Lanes-1:0] post_wdata;

  vy_rotate #(
    .Width  (PostVecW),
    .Reverse(1'b1)
  ) u_rotate_write (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (rotate_write_en),
    .shift_i(upd_edge_i.win[ShiftW-1:0]),
    .data_i (upd_post_i),
    .data_o (post_wdata)
  );

  // Banks, each with the C2V words of its own lane
  postvec_t [Lanes-1:0] post_rdata;
  list_t    [Lanes-1:0] ch_rdata;

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    vy_mem_bank u_bank (
      .clk_i       (clk_i),
      .read_i      (read),
      .read_page_i (read_page),
      .read_word_i (read_words[b]),
      .c2v_raddr_i (c2v_raddr),
      .post_we_i   (post_we),
      .post_waddr_i(post_words[b]),
      .post_wdata_i(post_wdata[b]),
      .chw_valid_i (chw_valid_i),
      .chw_page_i  (chw_page_i),
      .chw_addr_i  (chw_addr_i),
      .chw_data_i  (chw_data_i[b]),
      .c2v_we_i    (c2v_we),
      .c2v_waddr_i (c2v_waddr),
      .c2v_wdata_i (c2v_wdata[b]),
      .post_rdata_o(post_rdata[b]),
      .ch_rdata_o  (ch_rdata[b]),
      .c2v_rdata_o (c2v_rdata[b])
    );
  end

  // Bank order to lane order
  logic [Lanes-1:0][LaneWordW-1:0] bank_word;
  logic [Lanes-1:0][LaneWordW-1:0] lane_word;

  always_comb begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      bank_word[b] = {post_rdata[b], ch_rdata[b]};
    end
  end

  vy_rotate #(
    .Width  (LaneWordW),
    .Reverse(1'b0)
  ) u_rotate_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (rotate_read_en),
    .shift_i(rotate_read_shift),
    .data_i (bank_word),
    .data_o (lane_word)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rd_post_o[lane] = lane_word[lane][LaneWordW-1:ListW];
      rd_ch_o[lane]   = lane_word[lane][ListW-1:0];
    end
  end

  // Checks
  `VY_ASSERT(a_squash_idle, squash_i |-> !iss_valid_i && !ret_valid_i)
  `VY_ASSERT(a_iss_col, iss_valid_i |-> 32'(iss_i.col) < NumCols)
  `VY_ASSERT(a_upd_col, upd_valid_i |-> 32'(upd_edge_i.col) < NumCols)
  `VY_ASSERT(a_ch_port_free, !(read && chw_valid_i && read_page == chw_page_i))

endmodule
