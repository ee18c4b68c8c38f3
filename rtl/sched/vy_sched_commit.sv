// Profile commit engine. It walks the raw table of the committed profile twice:
// the first walk checks the entries and fills a row-by-column position table, the
// second writes the derived edge and column tables with the first and last touch
// flags. The stall pattern is then computed by the fixed-point loop of the
// specification, one (row, k) step per cycle, and the row table is written last.
module vy_sched_commit
  import vy_pkg::*;
#(
  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg,
  localparam int unsigned EntAw = $clog2(EntWords),
  localparam int unsigned ColWords = NumProfiles * NumCols,
  localparam int unsigned ColAw = $clog2(ColWords),
  localparam int unsigned StallW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic         [NumProfiles-1:0][RowCntW-1:0]            prof_rows_i,
  input  logic         [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg_i,
  output logic                                                   prof_rd_en_o,
  output logic         [      ProfW-1:0]                         prof_rd_prof_o,
  output logic         [       RowW-1:0]                         prof_rd_row_o,
  output logic         [      EdgeW-1:0]                         prof_rd_edge_o,
  input  prof_entry_t                                            prof_rd_data_i,
  input  logic                                                   commit_req_i,
  input  logic         [      ProfW-1:0]                         commit_prof_i,
  output logic                                                   commit_done_o,
  output commit_err_e                                            commit_err_o,
  output prof_timing_t                                           commit_timing_o,

  output logic                    ent_we_o,
  output logic        [EntAw-1:0] ent_waddr_o,
  output prof_entry_t             ent_wdata_o,
  output logic                    ent_wfirst_o,
  output logic                    ent_wlast_o,

  output logic [MaxRows-1:0] col_we_o,
  output logic [  ColAw-1:0] col_waddr_o,
  output logic               col_wvalid_o,
  output logic [   IdxW-1:0] col_wshift_o,
  output gf_t                col_wcoef_o,

  output logic                           row_we_o,
  output logic [  ProfW-1:0]             row_wprof_o,
  output logic [RowCntW-1:0]             row_wrows_o,
  output logic [MaxRows-1:0][ EdgeW-1:0] row_wdeg_o,
  output logic [MaxRows-1:0][StallW-1:0] row_wstall_o
);

  `include "vy_assert.svh"

  localparam int unsigned MinRows = 2;
  localparam int unsigned SumW = 6;
  localparam logic [SumW-1:0] SumNone = '1;
  localparam int unsigned CalcW = 12;
  localparam int unsigned TimeW = 16;
  localparam int unsigned KW = RowCntW;
  localparam int signed RetireDelay = RetireD;

  typedef enum logic [3:0] {
    CmIdle,
    CmCheck,
    CmScan,
    CmVerdict,
    CmClear,
    CmWrite,
    CmStall,
    CmSum,
    CmDone
  } cm_state_e;

  cm_state_e                          state_d;
  cm_state_e                          state_q;

  // Latched profile shape
  logic      [  ProfW-1:0]            prof_q;
  logic      [RowCntW-1:0]            rows_q;
  logic      [MaxRows-1:0][EdgeW-1:0] deg_q;
  logic      [   RowW-1:0]            last_row;

  assign last_row = RowW'(rows_q - 1'b1);

  always_ff @(posedge clk_i) begin
    if (commit_req_i && state_q == CmIdle) begin
      prof_q <= commit_prof_i;
      rows_q <= prof_rows_i[commit_prof_i];
      deg_q  <= prof_deg_i[commit_prof_i];
    end
  end

  // Shape checks
  logic rows_bad;
  logic deg_bad;

  always_comb begin
    rows_bad = rows_q < RowCntW'(MinRows) || rows_q > RowCntW'(MaxRows);
    deg_bad  = 1'b0;
    for (int unsigned r = 0; r < MaxRows; r++) begin
      if (RowCntW'(r) < rows_q && (deg_q[r] < EdgeW'(MinDeg) || deg_q[r] > EdgeW'(MaxDeg))) begin
        deg_bad = 1'b1;
      end
    end
  end

  // Walk over every entry of rows 0 to m-1
  logic             walk_start;
  logic             walk_q;
  logic [ RowW-1:0] walk_row_q;
  logic [EdgeW-1:0] walk_edge_q;
  logic             walk_row_end;
  logic             walk_last;

  assign walk_row_end = walk_edge_q == deg_q[walk_row_q] - 1'b1;
  assign walk_last    = walk_row_end && walk_row_q == last_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
    end else if (walk_start) begin
      walk_q <= 1'b1;
    end else if (walk_q && walk_last) begin
      walk_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      walk_row_q  <= '0;
      walk_edge_q <= '0;
    end else if (walk_q) begin
      if (walk_row_end) begin
        walk_row_q  <= walk_row_q + 1'b1;
        walk_edge_q <= '0;
      end else begin
        walk_edge_q <= walk_edge_q + 1'b1;
      end
    end
  end

  assign prof_rd_en_o   = walk_q;
  assign prof_rd_prof_o = prof_q;
  assign prof_rd_row_o  = walk_row_q;
  assign prof_rd_edge_o = walk_edge_q;

  // Read data arrives one cycle after the address and is registered once more
  logic                    rd_valid_q;
  logic        [ RowW-1:0] rd_row_q;
  logic        [EdgeW-1:0] rd_edge_q;
  logic                    ent_valid_q;
  logic        [ RowW-1:0] ent_row_q;
  logic        [EdgeW-1:0] ent_edge_q;
  prof_entry_t             ent_q;
  logic                    walk_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      ent_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= walk_q;
      ent_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_row_q   <= walk_row_q;
    rd_edge_q  <= walk_edge_q;
    ent_row_q  <= rd_row_q;
    ent_edge_q <= rd_edge_q;
    ent_q      <= prof_rd_data_i;
  end

  assign walk_busy = walk_q || rd_valid_q || ent_valid_q;

  // Position table, pos_edge_q[r][c] is the position of column c in row r
  logic [MaxRows-1:0][NumCols-1:0]            pos_valid_q;
  logic [MaxRows-1:0][NumCols-1:0][EdgeW-1:0] pos_edge_q;
  logic [MaxRows-1:0][MaxRows-1:0][ SumW-1:0] min_sum_q;
  logic                                       bad_col_q;
  logic                                       twice_q;
  logic                                       zero_q;
  logic                                       col_ok;
  logic [MaxRows-1:0]                         col_rows;
  logic                                       scan_en;
  logic                                       scan_clear;

  assign col_ok = ent_q.col < ColW'(NumCols);

  always_comb begin
    for (int unsigned r = 0; r < MaxRows; r++) begin
      col_rows[r] = col_ok && pos_valid_q[r][ent_q.col];
    end
  end

  assign scan_en    = state_q == CmScan && ent_valid_q;
  assign scan_clear = commit_req_i && state_q == CmIdle;

  always_ff @(posedge clk_i) begin
    if (scan_clear) begin
      pos_valid_q <= '0;
      min_sum_q   <= '1;
      bad_col_q   <= 1'b0;
      twice_q     <= 1'b0;
      zero_q      <= 1'b0;
    end else if (scan_en) begin
      if (!col_ok) begin
        bad_col_q <= 1'b1;
      end else if (col_rows[ent_row_q]) begin
        twice_q <= 1'b1;
      end else begin
        pos_valid_q[ent_row_q][ent_q.col] <= 1'b1;
        pos_edge_q[ent_row_q][ent_q.col]  <= ent_edge_q;
      end

      // Smallest e_q + e_r over the columns shared with every earlier row
      for (int unsigned q = 0; q < MaxRows; q++) begin
        if (RowW'(q) < ent_row_q && col_rows[q]) begin
          if (SumW'(pos_edge_q[q][ent_q.col]) + SumW'(ent_edge_q) < min_sum_q[q][ent_row_q]) begin
            min_sum_q[q][ent_row_q] <= SumW'(pos_edge_q[q][ent_q.col]) + SumW'(ent_edge_q);
          end
        end
      end

      if (ent_q.coef == '0) begin
        zero_q <= 1'b1;
      end
    end
  end

  logic col_unused;

  always_comb begin
    col_unused = 1'b0;
    for (int unsigned c = 0; c < NumCols; c++) begin
      logic used;
      used = 1'b0;
      for (int unsigned r = 0; r < MaxRows; r++) begin
        used = used | pos_valid_q[r][c];
      end
      if (!used) begin
        col_unused = 1'b1;
      end
    end
  end

  // Column table clear
  logic [ColW-1:0] clear_col_q;

  always_ff @(posedge clk_i) begin
    if (state_q != CmClear) begin
      clear_col_q <= '0;
    end else begin
      clear_col_q <= clear_col_q + 1'b1;
    end
  end

  // Derived table writes
  logic write_en;
  logic first_touch;
  logic last_touch;

  assign write_en = state_q == CmWrite && ent_valid_q;

  always_comb begin
    first_touch = 1'b1;
    last_touch  = 1'b1;
    for (int unsigned q = 0; q < MaxRows; q++) begin
      if (col_rows[q] && RowW'(q) < ent_row_q) begin
        first_touch = 1'b0;
      end
      if (col_rows[q] && RowW'(q) > ent_row_q) begin
        last_touch = 1'b0;
      end
    end
  end

  assign ent_we_o = write_en;
  assign ent_waddr_o  = EntAw'(prof_q) * EntAw'(MaxRows * MaxDeg)
                      + EntAw'(ent_row_q) * EntAw'(MaxDeg) + EntAw'(ent_edge_q);
  assign ent_wdata_o = ent_q;
  assign ent_wfirst_o = first_touch;
  assign ent_wlast_o = last_touch;

  always_comb begin
    col_we_o     = '0;
    col_waddr_o  = ColAw'(prof_q) * ColAw'(NumCols) + ColAw'(ent_q.col);
    col_wvalid_o = 1'b1;
    col_wshift_o = ent_q.shift;
    col_wcoef_o  = ent_q.coef;
    if (state_q == CmClear) begin
      col_we_o     = '1;
      col_waddr_o  = ColAw'(prof_q) * ColAw'(NumCols) + ColAw'(clear_col_q);
      col_wvalid_o = 1'b0;
    end else if (write_en) begin
      col_we_o[ent_row_q] = 1'b1;
    end
  end

  // Stall loop, step counter: row r, k and q = r - k mod m
  logic            loop_start;
  logic            loop_q;
  logic [RowW-1:0] loop_row_q;
  logic [  KW-1:0] loop_k_q;
  logic [RowW-1:0] loop_pair_q;
  logic            loop_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_q <= 1'b0;
    end else if (loop_start) begin
      loop_q <= 1'b1;
    end else if (loop_done || state_q != CmStall) begin
      loop_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_start) begin
      loop_row_q  <= '0;
      loop_k_q    <= KW'(1);
      loop_pair_q <= last_row;
    end else if (loop_q) begin
      if (loop_k_q == rows_q) begin
        loop_k_q    <= KW'(1);
        loop_row_q  <= (loop_row_q == last_row) ? '0 : loop_row_q + 1'b1;
        loop_pair_q <= loop_row_q;
      end else begin
        loop_k_q    <= loop_k_q + 1'b1;
        loop_pair_q <= (loop_pair_q == '0) ? last_row : loop_pair_q - 1'b1;
      end
    end
  end

  // Stall loop, stage 1: operands of the pair
  logic             op_valid_q;
  logic [ RowW-1:0] op_row_q;
  logic [ RowW-1:0] op_prev_q;
  logic             op_same_q;
  logic             op_k1_q;
  logic             op_sweep_end_q;
  logic [ SumW-1:0] op_sum_q;
  logic [EdgeW-1:0] op_deg_q_q;
  logic [EdgeW-1:0] op_deg_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= loop_q && !loop_done;
    end
  end

  always_ff @(posedge clk_i) begin
    op_row_q       <= loop_row_q;
    op_prev_q      <= (loop_pair_q == last_row) ? '0 : loop_pair_q + 1'b1;
    op_same_q      <= loop_k_q == rows_q;
    op_k1_q        <= loop_k_q == KW'(1);
    op_sweep_end_q <= loop_row_q == last_row && loop_k_q == rows_q;
    op_deg_q_q     <= deg_q[loop_pair_q];
    op_deg_r_q     <= deg_q[loop_row_q];
    if (loop_pair_q < loop_row_q) begin
      op_sum_q <= min_sum_q[loop_pair_q][loop_row_q];
    end else begin
      op_sum_q <= min_sum_q[loop_row_q][loop_pair_q];
    end
  end

  // Stall loop, stage 2: req(q, r) as the largest bound that applies
  logic                    rule1_on;
  logic signed [CalcW-1:0] rule1;
  logic signed [CalcW-1:0] rule2;
  logic signed [CalcW-1:0] rule3;
  logic signed [CalcW-1:0] deg_q4;
  logic signed [CalcW-1:0] deg_r4;
  logic                    req_on;
  logic signed [CalcW-1:0] req;

  assign deg_q4 = CalcW'(op_deg_q_q) << 2;
  assign deg_r4 = CalcW'(op_deg_r_q) << 2;

  // Rows q = r share every column, the best pair being e_q = e_r = 0
  always_comb begin
    rule1_on = op_same_q || op_sum_q != SumNone;
    rule1 = (deg_q4 <<< 1) + CalcW'(RetireDelay - 4) - (op_same_q ? '0 : (CalcW'(op_sum_q) << 2));
    rule2 = (deg_r4 <<< 1) + CalcW'(RetireDelay - 7);
    rule3 = (deg_q4 <<< 1) - deg_r4;

    req_on = rule1_on;
    req = rule1;
    if (op_same_q && (!req_on || rule2 > req)) begin
      req_on = 1'b1;
      req    = rule2;
    end
    if (op_k1_q && (!req_on || rule3 > req)) begin
      req_on = 1'b1;
      req    = rule3;
    end
  end

  logic                    req_valid_q;
  logic        [ RowW-1:0] req_row_q;
  logic        [ RowW-1:0] req_prev_q;
  logic                    req_k1_q;
  logic                    req_sweep_end_q;
  logic                    req_on_q;
  logic signed [CalcW-1:0] req_q;
  logic signed [CalcW-1:0] req_deg4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= op_valid_q && !loop_done;
    end
  end

  always_ff @(posedge clk_i) begin
    req_row_q       <= op_row_q;
    req_prev_q      <= op_prev_q;
    req_k1_q        <= op_k1_q;
    req_sweep_end_q <= op_sweep_end_q;
    req_on_q        <= req_on;
    req_q           <= req;
    req_deg4_q      <= deg_q4;
  end

  // Stall loop, stage 3: running base and the margin req - base. S of the rows
  // between q and r cannot change while row r is processed, so base may read S
  // one step ahead of the update.
  logic                                  gap_valid_q;
  logic        [   RowW-1:0]             gap_row_q;
  logic                                  gap_sweep_end_q;
  logic                                  gap_on_q;
  logic signed [  CalcW-1:0]             gap_q;
  logic signed [  CalcW-1:0]             base_q;
  logic signed [  CalcW-1:0]             base;
  logic        [MaxRows-1:0][StallW-1:0] stall_q;

  assign base = req_k1_q ? req_deg4_q : base_q + req_deg4_q + $signed(CalcW'(stall_q[req_prev_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_valid_q <= 1'b0;
    end else begin
      gap_valid_q <= req_valid_q && !loop_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      base_q <= base;
    end
    gap_row_q       <= req_row_q;
    gap_sweep_end_q <= req_sweep_end_q;
    gap_on_q        <= req_on_q;
    gap_q           <= req_q - base;
  end

  // Stall loop, stage 4: raise S[r], end after a sweep without a change
  logic raise;
  logic changed_q;

  assign raise     = gap_valid_q && gap_on_q && gap_q > $signed(CalcW'(stall_q[gap_row_q]));
  assign loop_done = gap_valid_q && gap_sweep_end_q && !changed_q && !raise;

  always_ff @(posedge clk_i) begin
    if (loop_start) begin
      stall_q   <= '0;
      changed_q <= 1'b0;
    end else if (gap_valid_q) begin
      if (raise) begin
        stall_q[gap_row_q] <= StallW'(gap_q);
      end
      changed_q <= gap_sweep_end_q ? 1'b0 : (changed_q || raise);
    end
  end

  // T_iter, complete when the count reaches m
  logic [RowCntW-1:0] sum_row_q;
  logic [  TimeW-1:0] t_iter_q;

  always_ff @(posedge clk_i) begin
    if (state_q != CmSum) begin
      sum_row_q <= '0;
      t_iter_q  <= '0;
    end else begin
      sum_row_q <= sum_row_q + 1'b1;
      t_iter_q  <= t_iter_q + (TimeW'(deg_q[RowW'(sum_row_q)]) << 2)
                 + TimeW'(stall_q[RowW'(sum_row_q)]);
    end
  end

  // Sequence
  commit_err_e err_d;
  commit_err_e err_q;

  always_comb begin
    state_d    = state_q;
    err_d      = err_q;
    walk_start = 1'b0;
    loop_start = 1'b0;
    unique case (state_q)
      CmIdle: begin
        if (commit_req_i) begin
          state_d = CmCheck;
        end
      end
      CmCheck: begin
        if (rows_bad) begin
          err_d   = CommitBadRows;
          state_d = CmDone;
        end else if (deg_bad) begin
          err_d   = CommitBadDegree;
          state_d = CmDone;
        end else begin
          err_d      = CommitOk;
          walk_start = 1'b1;
          state_d    = CmScan;
        end
      end
      CmScan: begin
        if (!walk_busy) begin
          state_d = CmVerdict;
        end
      end
      CmVerdict: begin
        state_d = CmDone;
        if (bad_col_q) begin
          err_d = CommitBadColumn;
        end else if (twice_q) begin
          err_d = CommitColumnTwice;
        end else if (col_unused) begin
          err_d = CommitColumnUnused;
        end else if (zero_q) begin
          err_d = CommitZeroCoef;
        end else begin
          state_d = CmClear;
        end
      end
      CmClear: begin
        if (clear_col_q == ColW'(NumCols - 1)) begin
          walk_start = 1'b1;
          state_d    = CmWrite;
        end
      end
      CmWrite: begin
        if (!walk_busy) begin
          loop_start = 1'b1;
          state_d    = CmStall;
        end
      end
      CmStall: begin
        if (loop_done) begin
          state_d = CmSum;
        end
      end
      CmSum: begin
        if (sum_row_q == rows_q) begin
          state_d = CmDone;
        end
      end
      CmDone: begin
        state_d = CmIdle;
      end
      default: begin
        state_d = CmIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmIdle;
      err_q   <= CommitOk;
    end else begin
      state_q <= state_d;
      err_q   <= err_d;
    end
  end

  // Result, held until the next commit ends
  prof_timing_t timing_q;
  logic         done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      timing_q <= '0;
    end else begin
      done_q <= state_d == CmDone;
      if (state_d == CmDone) begin
        timing_q <= '0;
        if (err_d == CommitOk) begin
          timing_q.t_iter <= t_iter_q;
          timing_q.t_fixed <= TimeW'(TIn + TConv + THead + TTailBase) +
              (TimeW'(deg_q[last_row]) << 2);
        end
      end
    end
  end

  assign commit_done_o   = done_q;
  assign commit_err_o    = err_q;
  assign commit_timing_o = timing_q;

  assign row_we_o        = state_q == CmDone && err_q == CommitOk;
  assign row_wprof_o     = prof_q;
  assign row_wrows_o     = rows_q;
  assign row_wdeg_o      = deg_q;
  assign row_wstall_o    = stall_q;

  `VY_ASSERT(a_req_idle, commit_req_i |-> state_q == CmIdle)
  `VY_ASSERT(a_stall_fits, raise |-> gap_q < $signed(CalcW'(1 << StallW)))
  `VY_ASSERT(a_base_fits, req_valid_q |-> base > 0)

endmodule
