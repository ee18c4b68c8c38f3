// Channel hard decisions, the decision buffers and the corrected counts. A column
// arrives as four windows in consecutive cycles (groups 0 to 3), so we gather it in
// a stage register and write the whole column to RAM with its last group. The
// channel decisions come from the first-touch reads of iteration 1. Three decision
// buffers rotate: one for each decision parity and one that the output packet reads,
// and an emitting end decision hands the buffer of its parity to the output.
module vy_synd_dec
  import vy_pkg::*;
#(
  parameter int unsigned PayloadCols = NumCols - 2
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic              rd_valid_i,
  input edge_t             rd_edge_i,
  input list_t [Lanes-1:0] rd_ch_i,
  input logic              upd_valid_i,
  input edge_t             upd_edge_i,
  input gf_t   [Lanes-1:0] upd_dec_i,

  input  logic              end_valid_i,
  input  logic              end_emit_i,
  input  logic              end_dpar_i,
  input  logic              buf_re_i,
  input  logic [  ColW-1:0] buf_col_i,
  output gf_t  [     Z-1:0] buf_word_o,
  output logic [CountW-1:0] corrected_o
);

  `include "vy_assert.svh"

  localparam int unsigned NumPar = 2;
  localparam int unsigned NumBufs = NumPar + 1;
  localparam int unsigned BufW = $clog2(NumBufs);
  localparam int unsigned BufWords = NumBufs * PayloadCols;
  localparam int unsigned BufAw = $clog2(BufWords);
  localparam int unsigned LaneCntW = $clog2(Lanes + 1);
  localparam int unsigned LastGrp = Groups - 1;

  logic end_take;

  assign end_take = end_valid_i && end_emit_i;

  typedef gf_t [Z-1:0] column_t;

  function automatic logic [BufAw-1:0] buf_addr(logic [BufW-1:0] index, logic [ColW-1:0] col);
    return BufAw'(index) * BufAw'(PayloadCols) + BufAw'(col);
  endfunction

  // Channel capture
  logic             ch_take;
  logic             c1_valid_q;
  logic [ ColW-1:0] c1_col_q;
  logic [ IdxW-1:0] c1_win_q;
  logic [ GrpW-1:0] c1_grp_q;
  gf_t  [Lanes-1:0] c1_sym_q;

  assign ch_take = rd_valid_i && rd_edge_i.iter_first && rd_edge_i.first_touch && !squash_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= ch_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ch_take) begin
      c1_col_q <= rd_edge_i.col;
      c1_win_q <= rd_edge_i.win;
      c1_grp_q <= rd_edge_i.grp;
      for (int unsigned k = 0; k < Lanes; k++) begin
        c1_sym_q[k] <= rd_ch_i[k].sym[0];
      end
    end
  end

  gf_t  [Lanes-1:0] ch_residue;
  logic [    Z-1:0] ch_mask;

  vy_synd_window u_ch_window (
    .start_i  (c1_win_q),
    .lane_i   (c1_sym_q),
    .residue_o(ch_residue),
    .mask_o   (ch_mask)
  );

  logic             c2_valid_q;
  logic [ ColW-1:0] c2_col_q;
  logic [ GrpW-1:0] c2_grp_q;
  gf_t  [Lanes-1:0] c2_residue_q;
  logic [    Z-1:0] c2_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else if (squash_i) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_col_q     <= c1_col_q;
      c2_grp_q     <= c1_grp_q;
      c2_residue_q <= ch_residue;
      c2_mask_q    <= ch_mask;
    end
  end

  // Channel column gather and RAM
  column_t ch_stage_q;
  column_t ch_wdata;
  logic    ch_we;

  always_comb begin
    for (int unsigned i = 0; i < Z; i++) begin
      ch_wdata[i] = c2_mask_q[i] ? c2_residue_q[i%Lanes] : ch_stage_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      ch_stage_q <= ch_wdata;
    end
  end

  assign ch_we = c2_valid_q && c2_grp_q == GrpW'(LastGrp);

  // Last-touch decisions
  logic             dec_take;
  logic             s1_valid_q;
  logic             s1_last_q;
  logic             s1_dpar_q;
  logic [ ColW-1:0] s1_col_q;
  logic [ IdxW-1:0] s1_win_q;
  logic [ GrpW-1:0] s1_grp_q;
  gf_t  [Lanes-1:0] s1_dec_q;

  assign dec_take = upd_valid_i && upd_edge_i.last_touch && !squash_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= dec_take;
      s1_last_q  <= dec_take && upd_edge_i.iter_last_edge;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_take) begin
      s1_dpar_q <= upd_edge_i.dpar;
      s1_col_q  <= upd_edge_i.col;
      s1_win_q  <= upd_edge_i.win;
      s1_grp_q  <= upd_edge_i.grp;
      s1_dec_q  <= upd_dec_i;
    end
  end

  // The channel column is read here and arrives with the decisions in stage 2
  column_t ch_column;

  vy_ram_1r1w #(
    .Words(NumCols),
    .Width($bits(column_t))
  ) u_ch_ram (
    .clk_i  (clk_i),
    .we_i   (ch_we),
    .waddr_i(c2_col_q),
    .wdata_i(ch_wdata),
    .re_i   (s1_valid_q),
    .raddr_i(s1_col_q),
    .rdata_o(ch_column)
  );

  gf_t  [Lanes-1:0] dec_residue;
  logic [    Z-1:0] dec_mask;

  vy_synd_window u_dec_window (
    .start_i  (s1_win_q),
    .lane_i   (s1_dec_q),
    .residue_o(dec_residue),
    .mask_o   (dec_mask)
  );

  logic             s2_valid_q;
  logic             s2_last_q;
  logic             s2_dpar_q;
  logic [ ColW-1:0] s2_col_q;
  logic [ GrpW-1:0] s2_grp_q;
  gf_t  [Lanes-1:0] s2_residue_q;
  logic [    Z-1:0] s2_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else if (squash_i) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_dpar_q    <= s1_dpar_q;
      s2_col_q     <= s1_col_q;
      s2_grp_q     <= s1_grp_q;
      s2_residue_q <= dec_residue;
      s2_mask_q    <= dec_mask;
    end
  end

  // Buffer rotation
  logic [NumPar-1:0][BufW-1:0] par_buf_q;
  logic [  BufW-1:0]           out_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPar; p++) begin
        par_buf_q[p] <= BufW'(p);
      end
      out_buf_q <= BufW'(NumPar);
    end else if (end_take) begin
      par_buf_q[end_dpar_i] <= out_buf_q;
      out_buf_q             <= par_buf_q[end_dpar_i];
    end
  end

  // Decision column gather and buffer write. The parity columns are not kept.
  column_t             dec_stage_q;
  column_t             dec_wdata;
  logic                dec_we;
  logic    [BufAw-1:0] dec_waddr;

  always_comb begin
    for (int unsigned i = 0; i < Z; i++) begin
      dec_wdata[i] = s2_mask_q[i] ? s2_residue_q[i%Lanes] : dec_stage_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      dec_stage_q <= dec_wdata;
    end
  end

  assign dec_we = s2_valid_q && !squash_i && s2_grp_q == GrpW'(LastGrp) &&
      32'(s2_col_q) < PayloadCols;
  assign dec_waddr = buf_addr(par_buf_q[s2_dpar_q], s2_col_q);

  // The first read of a packet comes with its end decision, before the rotation
  logic [ BufW-1:0] read_buf;
  logic [BufAw-1:0] buf_raddr;

  assign read_buf  = end_take ? par_buf_q[end_dpar_i] : out_buf_q;
  assign buf_raddr = buf_addr(read_buf, buf_col_i);

  vy_ram_1r1w #(
    .Words(BufWords),
    .Width($bits(column_t))
  ) u_buf_ram (
    .clk_i  (clk_i),
    .we_i   (dec_we),
    .waddr_i(dec_waddr),
    .wdata_i(dec_wdata),
    .re_i   (buf_re_i),
    .raddr_i(buf_raddr),
    .rdata_o(buf_word_o)
  );

  // Symbols that differ from the channel. Each residue is inside the
  // window in exactly one of the four blocks, so the blocks fold into 16 lanes.
  logic [Lanes-1:0] differ;

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      differ[j] = 1'b0;
      for (int unsigned b = 0; b < Groups; b++) begin
        differ[j] |= s2_mask_q[b*Lanes+j] && s2_residue_q[j] != ch_column[b*Lanes+j];
      end
    end
  end

  logic             s3_valid_q;
  logic             s3_last_q;
  logic             s3_dpar_q;
  logic [Lanes-1:0] s3_differ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else if (squash_i) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_last_q  <= s2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_dpar_q   <= s2_dpar_q;
      s3_differ_q <= differ;
    end
  end

  // Running counts per parity, kept as the result after the iteration's last write
  logic [LaneCntW-1:0] differ_count;

  always_comb begin
    differ_count = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      differ_count += LaneCntW'(s3_differ_q[j]);
    end
  end

  logic                          s4_last_q;
  logic                          s4_dpar_q;
  logic [NumPar-1:0][CountW-1:0] count_q;
  logic [NumPar-1:0][CountW-1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_last_q <= 1'b0;
      s4_dpar_q <= 1'b0;
      count_q   <= '0;
      result_q  <= '0;
    end else begin
      s4_last_q <= s3_last_q && !squash_i;
      s4_dpar_q <= s3_dpar_q;
      for (int unsigned p = 0; p < NumPar; p++) begin
        if (squash_i || (s4_last_q && s4_dpar_q == 1'(p))) begin
          count_q[p] <= '0;
        end else if (s3_valid_q && s3_dpar_q == 1'(p)) begin
          count_q[p] <= count_q[p] + CountW'(differ_count);
        end
        if (s4_last_q && s4_dpar_q == 1'(p) && !squash_i) begin
          result_q[p] <= count_q[p];
        end
      end
    end
  end

  assign corrected_o = result_q[end_dpar_i];

  // Edge fields and list entries not needed here
  logic unused_inputs;
  assign unused_inputs = ^{rd_edge_i, rd_ch_i, upd_edge_i};

  // A column's four groups come in consecutive cycles, in group order
  logic         c3_valid_q;
  logic [Z-1:0] ch_cover_q;
  logic [Z-1:0] dec_cover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q && !squash_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      ch_cover_q <= (c2_grp_q == '0) ? c2_mask_q : ch_cover_q | c2_mask_q;
    end
    if (s2_valid_q) begin
      dec_cover_q <= (s2_grp_q == '0) ? s2_mask_q : dec_cover_q | s2_mask_q;
    end
  end

  `VY_ASSERT(a_ch_group_order, c2_valid_q && c2_grp_q != '0 |-> c3_valid_q && $past(c2_col_q)
                               == c2_col_q && $past(c2_grp_q) + 1'b1 == c2_grp_q)
  `VY_ASSERT(a_dec_group_order, s2_valid_q && s2_grp_q != '0 |-> s3_valid_q && $past(s2_col_q)
                                == s2_col_q && $past(s2_grp_q) + 1'b1 == s2_grp_q && $past
                                (s2_dpar_q) == s2_dpar_q)
  `VY_ASSERT(a_ch_column_whole, ch_we |-> (ch_cover_q | c2_mask_q) == '1)
  `VY_ASSERT(a_dec_column_whole, dec_we |-> (dec_cover_q | s2_mask_q) == '1)

  // The three buffers stay distinct, and none is written while it changes hands
  `VY_PROVE(
      a_bufs_distinct,
      par_buf_q[0] != par_buf_q[1] && par_buf_q[0] != out_buf_q && par_buf_q[1] != out_buf_q && 32'(out_buf_q) < NumBufs && 32'(par_buf_q[0]) < NumBufs && 32'(par_buf_q[1]) < NumBufs)
  `VY_ASSERT(a_swap_quiet, end_take |-> !dec_we)
  `VY_ASSERT(a_buf_read_after_write, dec_we && buf_re_i |-> dec_waddr != buf_raddr)
  `VY_ASSERT(a_buf_read_range, buf_re_i |-> 32'(buf_col_i) < PayloadCols)
  `VY_ASSERT(a_ch_read_after_write, ch_we && s1_valid_q |-> c2_col_q != s1_col_q)
  `VY_ASSERT(a_result_idle, s4_last_q |-> !(s3_valid_q && s3_dpar_q == s4_dpar_q))
  `VY_ASSERT(a_count_range, s3_valid_q |-> 32'(count_q[s3_dpar_q]) + 32'(differ_count) <= NumSyms)

endmodule
