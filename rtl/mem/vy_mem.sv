// Posterior, C2V and channel-list memories of the decode core. An issue event
// reads its window from sixteen banks and the rotator turns bank order into lane
// order, so the lane-order words leave four cycles later. Posterior updates are
// rotated back into bank order and written together with the C2V word seven
// cycles after the retire event. Bank b holds symbol v of column c at word
// 4c + floor(v / 16) where v mod 16 = b, and its memories sit in vy_mem_bank.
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
  localparam int unsigned QuarterW = IdxW - ShiftW;
  localparam int unsigned WriteDelay = LatUpd + LatWrite;
  localparam int unsigned UpdStage = LatUpd - 1;
  localparam int unsigned LaneWordW = PostVecW + ListW;

  typedef logic [PageAw-1:0] word_t;
  typedef word_t [Lanes-1:0] bank_words_t;

  // Word of every bank for a window. Banks below the window start wrap into the
  // next quarter of the column.
  function automatic bank_words_t window_words(logic [ColW-1:0] col, logic [IdxW-1:0] win);
    bank_words_t words;
    logic [QuarterW-1:0] quarter;
    for (int unsigned b = 0; b < Lanes; b++) begin
      quarter  = win[IdxW-1:ShiftW] + QuarterW'(ShiftW'(b) < win[ShiftW-1:0]);
      words[b] = {col, quarter};
    end
    return words;
  endfunction

  // Read pipeline, bit k holds the issue event k + 1 cycles later
  logic        [LatRead-1:0] read_valid_q;
  edge_t       [LatRead-1:0] read_edge_q;
  bank_words_t               read_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else if (squash_i) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[LatRead-2:0], iss_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (iss_valid_i) begin
      read_edge_q[0] <= iss_i;
      read_words_q   <= window_words(iss_i.col, iss_i.win);
    end
    for (int unsigned i = 1; i < LatRead; i++) begin
      if (read_valid_q[i-1]) begin
        read_edge_q[i] <= read_edge_q[i-1];
      end
    end
  end

  // C2V write pipeline from the retire event to W
  logic  [WriteDelay-1:0]            c2v_valid_q;
  logic  [WriteDelay-1:0][C2vAw-1:0] c2v_addr_q;
  list_t [WriteDelay-1:0][Lanes-1:0] c2v_data_q;
  logic                              c2v_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2v_valid_q <= '0;
    end else if (squash_i) begin
      c2v_valid_q <= '0;
    end else begin
      c2v_valid_q <= {c2v_valid_q[WriteDelay-2:0], ret_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_i) begin
      c2v_addr_q[0] <= ret_i.c2v_addr;
      c2v_data_q[0] <= c2v_new_i;
    end
    for (int unsigned i = 1; i < WriteDelay; i++) begin
      if (c2v_valid_q[i-1]) begin
        c2v_addr_q[i] <= c2v_addr_q[i-1];
        c2v_data_q[i] <= c2v_data_q[i-1];
      end
    end
  end

  assign c2v_we = c2v_valid_q[WriteDelay-1] && !squash_i;

  // Posterior write pipeline: rotate back to bank order, then write
  logic                       post_valid_d;
  logic        [LatWrite-1:0] post_valid_q;
  logic        [    ColW-1:0] post_col_q;
  logic        [    IdxW-1:0] post_win_q;
  bank_words_t                post_words_q;
  postvec_t    [   Lanes-1:0] post_wdata;
  logic                       post_we;

  assign post_valid_d = upd_valid_i && !squash_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q <= '0;
    end else if (squash_i) begin
      post_valid_q <= '0;
    end else begin
      post_valid_q <= {post_valid_q[LatWrite-2:0], post_valid_d};
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_valid_d) begin
      post_col_q <= upd_edge_i.col;
      post_win_q <= upd_edge_i.win;
    end
    if (post_valid_q[0]) begin
      post_words_q <= window_words(post_col_q, post_win_q);
    end
  end

  vy_rotate #(
    .Width  (PostVecW),
    .Reverse(1'b1)
  ) u_rotate_write (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (post_valid_d),
    .shift_i(upd_edge_i.win[ShiftW-1:0]),
    .data_i (upd_post_i),
    .data_o (post_wdata)
  );

  assign post_we = post_valid_q[LatWrite-1] && !squash_i;

  // Banks, each with the C2V words of its own lane
  postvec_t [Lanes-1:0] post_rdata;
  list_t    [Lanes-1:0] ch_rdata;
  list_t    [Lanes-1:0] c2v_rdata;
  list_t    [Lanes-1:0] c2v_rdata_q;

  for (genvar b = 0; b < Lanes; b++) begin : g_bank
    vy_mem_bank u_bank (
      .clk_i       (clk_i),
      .read_i      (read_valid_q[0]),
      .read_page_i (read_edge_q[0].cpage),
      .read_word_i (read_words_q[b]),
      .c2v_raddr_i (read_edge_q[0].c2v_addr),
      .post_we_i   (post_we),
      .post_waddr_i(post_words_q[b]),
      .post_wdata_i(post_wdata[b]),
      .chw_valid_i (chw_valid_i),
      .chw_page_i  (chw_page_i),
      .chw_addr_i  (chw_addr_i),
      .chw_data_i  (chw_data_i[b]),
      .c2v_we_i    (c2v_we),
      .c2v_waddr_i (c2v_addr_q[WriteDelay-1]),
      .c2v_wdata_i (c2v_data_q[WriteDelay-1][b]),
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
    .en_i   (read_valid_q[1]),
    .shift_i(read_edge_q[1].win[ShiftW-1:0]),
    .data_i (bank_word),
    .data_o (lane_word)
  );

  always_ff @(posedge clk_i) begin
    if (read_valid_q[1]) begin
      c2v_rdata_q <= c2v_rdata;
    end
    if (read_valid_q[2]) begin
      rd_c2v_o <= c2v_rdata_q;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rd_post_o[lane] = lane_word[lane][LaneWordW-1:ListW];
      rd_ch_o[lane]   = lane_word[lane][ListW-1:0];
    end
  end

  assign rd_valid_o = read_valid_q[LatRead-1] && !squash_i;
  assign rd_edge_o  = read_edge_q[LatRead-1];

  // Only the addressing fields of the write-side edges are used
  logic unused_edges;

  assign unused_edges = ^{ret_i, upd_edge_i};

  // Checks
  `VY_ASSERT_INIT(a_word_bits, ColW + QuarterW == PageAw)
  `VY_ASSERT(a_squash_idle, squash_i |-> !iss_valid_i && !ret_valid_i)
  `VY_ASSERT(a_iss_col, iss_valid_i |-> 32'(iss_i.col) < NumCols)
  `VY_ASSERT(a_upd_col, upd_valid_i |-> 32'(upd_edge_i.col) < NumCols)
  `VY_ASSERT(a_upd_aligned,
             upd_valid_i |-> c2v_valid_q[UpdStage] && c2v_addr_q[UpdStage] == upd_edge_i.c2v_addr)
  `VY_ASSERT(a_ch_port_free,
             !(read_valid_q[0] && chw_valid_i && read_edge_q[0].cpage == chw_page_i))

  // A read whose data is used must not meet the write of its own word in the
  // same cycle, because the RAM would return the old word
`ifndef SYNTHESIS
  logic read_post_used;
  logic read_c2v_used;

  assign read_post_used = read_valid_q[0] &&
                          !(read_edge_q[0].iter_first && read_edge_q[0].first_touch);
  assign read_c2v_used = read_valid_q[0] && !read_edge_q[0].iter_first;

  for (genvar b = 0; b < Lanes; b++) begin : g_post_check
    `VY_ASSERT(a_post_raw, !(read_post_used && post_we && read_words_q[b] == post_words_q[b]))
  end

  `VY_ASSERT(a_c2v_raw,
             !(read_c2v_used && c2v_we && read_edge_q[0].c2v_addr == c2v_addr_q[WriteDelay-1]))
`endif

endmodule
