// Addressing and pipelines of vy_mem around its banks and rotators. We register
// the issue event into the bank words of its window and carry the edge to the
// read output, delay the retire event's C2V lists to the write cycle, and form the
// posterior write words from the update edge. The C2V words read from the banks
// are lane-local, so they only wait for the rotated posterior and channel words.
module vy_mem_pipe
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

  input logic              upd_valid_i,
  input edge_t             upd_edge_i,
  input list_t [Lanes-1:0] c2v_new_i,

  output logic                          read_o,
  output logic                          read_page_o,
  output logic  [Lanes-1:0][PageAw-1:0] read_words_o,
  output logic  [C2vAw-1:0]             c2v_raddr_o,
  output logic                          post_we_o,
  output logic  [Lanes-1:0][PageAw-1:0] post_words_o,
  output logic                          c2v_we_o,
  output logic  [C2vAw-1:0]             c2v_waddr_o,
  output list_t [Lanes-1:0]             c2v_wdata_o,
  input  list_t [Lanes-1:0]             c2v_rdata_i,

  output logic                     rotate_read_en_o,
  output logic [$clog2(Lanes)-1:0] rotate_read_shift_o,
  output logic                     rotate_write_en_o,

  output logic              rd_valid_o,
  output edge_t             rd_edge_o,
  output list_t [Lanes-1:0] rd_c2v_o
);

  `include "vy_assert.svh"

  localparam int unsigned ShiftW = $clog2(Lanes);
  localparam int unsigned QuarterW = IdxW - ShiftW;
  localparam int unsigned WriteDelay = LatUpd + LatWrite;
  localparam int unsigned UpdStage = LatUpd - 1;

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

  assign read_o              = read_valid_q[0];
  assign read_page_o         = read_edge_q[0].cpage;
  assign read_words_o        = read_words_q;
  assign c2v_raddr_o         = read_edge_q[0].c2v_addr;
  assign rotate_read_en_o    = read_valid_q[1];
  assign rotate_read_shift_o = read_edge_q[1].win[ShiftW-1:0];

  // C2V write pipeline from the retire event to W
  logic  [WriteDelay-1:0]            c2v_valid_q;
  logic  [WriteDelay-1:0][C2vAw-1:0] c2v_addr_q;
  list_t [WriteDelay-1:0][Lanes-1:0] c2v_data_q;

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

  assign c2v_we_o    = c2v_valid_q[WriteDelay-1] && !squash_i;
  assign c2v_waddr_o = c2v_addr_q[WriteDelay-1];
  assign c2v_wdata_o = c2v_data_q[WriteDelay-1];

  // Posterior write addresses, in step with the write rotator
  logic                       post_valid_d;
  logic        [LatWrite-1:0] post_valid_q;
  logic        [    ColW-1:0] post_col_q;
  logic        [    IdxW-1:0] post_win_q;
  bank_words_t                post_words_q;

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

  assign rotate_write_en_o = post_valid_d;
  assign post_we_o         = post_valid_q[LatWrite-1] && !squash_i;
  assign post_words_o      = post_words_q;

  // C2V read registers
  list_t [Lanes-1:0] c2v_rdata_q;

  always_ff @(posedge clk_i) begin
    if (read_valid_q[1]) begin
      c2v_rdata_q <= c2v_rdata_i;
    end
    if (read_valid_q[2]) begin
      rd_c2v_o <= c2v_rdata_q;
    end
  end

  assign rd_valid_o = read_valid_q[LatRead-1] && !squash_i;
  assign rd_edge_o  = read_edge_q[LatRead-1];

  // Only the addressing fields of the write-side edges are used
  logic unused_edges;

  assign unused_edges = ^{ret_i, upd_edge_i};

  // Checks
  `VY_ASSERT_INIT(a_word_bits, ColW + QuarterW == PageAw)
  `VY_ASSERT(a_upd_aligned,
             upd_valid_i |-> c2v_valid_q[UpdStage] && c2v_addr_q[UpdStage] == upd_edge_i.c2v_addr)

  // A read whose data is used must not meet the write of its own word in the
  // same cycle, because the RAM would return the old word
`ifndef SYNTHESIS
  logic read_post_used;
  logic read_c2v_used;

  assign read_post_used = read_valid_q[0] &&
                          !(read_edge_q[0].iter_first && read_edge_q[0].first_touch);
  assign read_c2v_used = read_valid_q[0] && !read_edge_q[0].iter_first;

  for (genvar b = 0; b < Lanes; b++) begin : g_post_check
    `VY_ASSERT(a_post_raw, !(read_post_used && post_we_o && read_words_q[b] == post_words_q[b]))
  end

  `VY_ASSERT(a_c2v_raw,
             !(read_c2v_used && c2v_we_o && read_edge_q[0].c2v_addr == c2v_addr_q[WriteDelay-1]))
`endif

endmodule
