// Memories of one bank of vy_mem: the posterior words of bank b, both channel
// pages of bank b and the C2V words of lane b. A channel page is read or written
// through its single port, and the channel word returned is that of the page read
// last. Every read data output appears one cycle after read_i and holds until
// the next read.
module vy_mem_bank
  import vy_pkg::*;
(
  input logic clk_i,

  input logic              read_i,
  input logic              read_page_i,
  input logic [PageAw-1:0] read_word_i,
  input logic [ C2vAw-1:0] c2v_raddr_i,

  input logic                  post_we_i,
  input logic     [PageAw-1:0] post_waddr_i,
  input postvec_t              post_wdata_i,

  input logic               chw_valid_i,
  input logic               chw_page_i,
  input logic  [PageAw-1:0] chw_addr_i,
  input list_t              chw_data_i,

  input logic              c2v_we_i,
  input logic  [C2vAw-1:0] c2v_waddr_i,
  input list_t             c2v_wdata_i,

  output postvec_t post_rdata_o,
  output list_t    ch_rdata_o,
  output list_t    c2v_rdata_o
);

  `include "vy_assert.svh"

  localparam int unsigned Pages = 2;

  // Posterior
  vy_ram_1r1w #(
    .Words(PageWords),
    .Width(PostVecW)
  ) u_post_ram (
    .clk_i  (clk_i),
    .we_i   (post_we_i),
    .waddr_i(post_waddr_i),
    .wdata_i(post_wdata_i),
    .re_i   (read_i),
    .raddr_i(read_word_i),
    .rdata_o(post_rdata_o)
  );

  // Channel pages
  logic  [Pages-1:0] ch_read;
  logic  [Pages-1:0] ch_write;
  list_t [Pages-1:0] ch_rdata;
  logic              rdata_page_q;

  for (genvar p = 0; p < Pages; p++) begin : g_page
    assign ch_read[p]  = read_i && (read_page_i == 1'(unsigned'(p)));
    assign ch_write[p] = chw_valid_i && (chw_page_i == 1'(unsigned'(p)));

    vy_ram_1p #(
      .Words(PageWords),
      .Width(ListW)
    ) u_ch_ram (
      .clk_i  (clk_i),
      .en_i   (ch_read[p] || ch_write[p]),
      .we_i   (ch_write[p]),
      .addr_i (ch_write[p] ? chw_addr_i : read_word_i),
      .wdata_i(chw_data_i),
      .rdata_o(ch_rdata[p])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      rdata_page_q <= read_page_i;
    end
  end

  assign ch_rdata_o = ch_rdata[rdata_page_q];

  // C2V
  vy_ram_1r1w #(
    .Words(C2vWords),
    .Width(ListW)
  ) u_c2v_ram (
    .clk_i  (clk_i),
    .we_i   (c2v_we_i),
    .waddr_i(c2v_waddr_i),
    .wdata_i(c2v_wdata_i),
    .re_i   (read_i),
    .raddr_i(c2v_raddr_i),
    .rdata_o(c2v_rdata_o)
  );

  // Checks
  `VY_ASSERT_INIT(a_page_aw, $clog2(PageWords) == PageAw)
  `VY_ASSERT_INIT(a_c2v_aw, $clog2(C2vWords) == C2vAw)

endmodule
