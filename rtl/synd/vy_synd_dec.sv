// Channel hard decisions, the two decision copies and the corrected counts. The
// channel decisions are captured from the first-touch reads of iteration 1. Every
// last-touch write stores its payload decisions in the copy of its parity and
// counts the symbols that differ from the channel, and the count of an iteration
// is kept once its last write is in.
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

  input  logic                          sel_i,
  output gf_t  [PayloadCols-1:0][Z-1:0] copy_o,
  output logic [     CountW-1:0]        corrected_o
);

  `include "vy_assert.svh"

  localparam int unsigned NumPar = 2;
  localparam int unsigned LaneCntW = $clog2(Lanes + 1);

  typedef gf_t [Z-1:0] column_t;

  // Channel capture
  logic             ch_take;
  logic             c1_valid_q;
  logic [ ColW-1:0] c1_col_q;
  logic [ IdxW-1:0] c1_win_q;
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
      for (int k = 0; k < Lanes; k++) begin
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
      c2_residue_q <= ch_residue;
      c2_mask_q    <= ch_mask;
    end
  end

  // One register per column, so no tool sees a memory with many write ports
  column_t [NumCols-1:0] ch_q;
  logic    [NumCols-1:0] ch_write;

  always_comb begin
    for (int c = 0; c < NumCols; c++) begin
      ch_write[c] = c2_valid_q && c2_col_q == ColW'(c);
    end
  end

  for (genvar c = 0; c < NumCols; c++) begin : g_ch_col
    column_t column_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < Z; i++) begin
        if (ch_write[c] && c2_mask_q[i]) begin
          column_q[i] <= c2_residue_q[i%Lanes];
        end
      end
    end

    assign ch_q[c] = column_q;
  end

  // Last-touch decisions
  logic             dec_take;
  logic             s1_valid_q;
  logic             s1_last_q;
  logic             s1_dpar_q;
  logic [ ColW-1:0] s1_col_q;
  logic [ IdxW-1:0] s1_win_q;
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
      s1_dec_q  <= upd_dec_i;
    end
  end

  // Decisions placed on the column, channel column read
  gf_t  [Lanes-1:0] dec_residue;
  logic [    Z-1:0] dec_mask;

  vy_synd_window u_dec_window (
    .start_i  (s1_win_q),
    .lane_i   (s1_dec_q),
    .residue_o(dec_residue),
    .mask_o   (dec_mask)
  );

  column_t ch_column;

  always_comb begin
    ch_column = '0;
    for (int c = 0; c < NumCols; c++) begin
      if (s1_col_q == ColW'(c)) begin
        ch_column = ch_q[c];
      end
    end
  end

  logic                s2_valid_q;
  logic                s2_last_q;
  logic                s2_dpar_q;
  logic    [ ColW-1:0] s2_col_q;
  gf_t     [Lanes-1:0] s2_residue_q;
  logic    [    Z-1:0] s2_mask_q;
  column_t             s2_ch_q;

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
      s2_residue_q <= dec_residue;
      s2_mask_q    <= dec_mask;
      s2_ch_q      <= ch_column;
    end
  end

  // Decision copies hold the payload columns only
  column_t [NumPar-1:0][PayloadCols-1:0] dec_q;
  logic    [NumPar-1:0][PayloadCols-1:0] col_write;

  always_comb begin
    for (int p = 0; p < NumPar; p++) begin
      for (int c = 0; c < PayloadCols; c++) begin
        col_write[p][c] = s2_valid_q && !squash_i && s2_dpar_q == 1'(p) && s2_col_q == ColW'(c);
      end
    end
  end

  for (genvar p = 0; p < NumPar; p++) begin : g_copy
    for (genvar c = 0; c < PayloadCols; c++) begin : g_col
      column_t column_q;

      always_ff @(posedge clk_i) begin
        for (int i = 0; i < Z; i++) begin
          if (col_write[p][c] && s2_mask_q[i]) begin
            column_q[i] <= s2_residue_q[i%Lanes];
          end
        end
      end

      assign dec_q[p][c] = column_q;
    end
  end

  assign copy_o = sel_i ? dec_q[1] : dec_q[0];

  // Symbols that differ from the channel. Each residue is inside the
  // window in exactly one of the four blocks, so the blocks fold into 16 lanes.
  logic [Lanes-1:0] differ;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      differ[j] = 1'b0;
      for (int b = 0; b < Groups; b++) begin
        differ[j] |= s2_mask_q[b*Lanes+j] && s2_residue_q[j] != s2_ch_q[b*Lanes+j];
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
    for (int j = 0; j < Lanes; j++) begin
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
      for (int p = 0; p < NumPar; p++) begin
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

  assign corrected_o = result_q[sel_i];

  // Edge fields and list entries not needed here
  logic unused_inputs;
  assign unused_inputs = ^{rd_edge_i, rd_ch_i, upd_edge_i};

  `VY_ASSERT(a_result_idle, s4_last_q |-> !(s3_valid_q && s3_dpar_q == s4_dpar_q))
  `VY_ASSERT(a_count_range, s3_valid_q |-> 32'(count_q[s3_dpar_q]) + 32'(differ_count) <= NumSyms)

endmodule
