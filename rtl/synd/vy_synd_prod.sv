// Products of the new decisions placed on the checks. At every last-touch write the
// sixteen decisions are multiplied by the coefficient of each row holding the
// column and moved to that row's check positions, two cycles after the write.
module vy_synd_prod
  import vy_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic                  ret_valid_i,
  input edge_t                 ret_i,
  input col_rows_t             ret_rows_i,
  input logic                  upd_valid_i,
  input edge_t                 upd_edge_i,
  input gf_t       [Lanes-1:0] upd_dec_i,

  output logic                          s2_valid_o,
  output logic                          s2_last_o,
  output logic                          s2_dpar_o,
  output gf_t  [MaxRows-1:0][Lanes-1:0] s2_residue_o,
  output logic [MaxRows-1:0][    Z-1:0] s2_mask_o
);

  `include "vy_assert.svh"


  typedef struct packed {
    logic valid;
    gf_t coef;
    logic [IdxW-1:0] offset;
  } row_term_t;

  typedef struct packed {
    logic [ColW-1:0] col;
    logic [IdxW-1:0] win;
    row_term_t [MaxRows-1:0] rows;
  } ret_hold_t;

  // Rows of the retired column in row order, offset = win - shift
  ret_hold_t ret_hold;
  logic      ret_take;

  always_comb begin
    ret_hold = '0;
    ret_hold.col = ret_i.col;
    ret_hold.win = ret_i.win;
    for (int unsigned r = 0; r < MaxRows; r++) begin
      for (int unsigned j = 0; j < MaxRows; j++) begin
        if (ret_rows_i[j].valid && ret_rows_i[j].row == RowW'(r)) begin
          ret_hold.rows[r].valid  = 1'b1;
          ret_hold.rows[r].coef   = ret_rows_i[j].coef;
          ret_hold.rows[r].offset = ret_i.win - ret_rows_i[j].shift;
        end
      end
    end
  end

  assign ret_take = ret_valid_i && ret_i.last_touch && !squash_i;

  // Hold the rows from the retire event until its decisions arrive
  logic      [LatUpd-1:0] hold_valid_q;
  ret_hold_t [LatUpd-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else if (squash_i) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= {hold_valid_q[LatUpd-2:0], ret_take};
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= {hold_q[LatUpd-2:0], ret_hold};
  end

  ret_hold_t upd_hold;
  logic      upd_take;

  assign upd_hold = hold_q[LatUpd-1];
  assign upd_take = upd_valid_i && upd_edge_i.last_touch && !squash_i;

  // Products
  logic                          s1_valid_q;
  logic                          s1_last_q;
  logic                          s1_dpar_q;
  logic [MaxRows-1:0]            s1_row_valid_q;
  logic [MaxRows-1:0][ IdxW-1:0] s1_offset_q;
  gf_t  [MaxRows-1:0][Lanes-1:0] s1_prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= upd_take;
      s1_last_q  <= upd_take && upd_edge_i.iter_last_edge;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_take) begin
      s1_dpar_q <= upd_edge_i.dpar;
      for (int unsigned r = 0; r < MaxRows; r++) begin
        s1_row_valid_q[r] <= upd_hold.rows[r].valid;
        s1_offset_q[r]    <= upd_hold.rows[r].offset;
        for (int unsigned k = 0; k < Lanes; k++) begin
          s1_prod_q[r][k] <= vy_gf_pkg::gf_mul(upd_hold.rows[r].coef, upd_dec_i[k]);
        end
      end
    end
  end

  // Products placed on the checks of each row
  gf_t  [MaxRows-1:0][Lanes-1:0] row_residue;
  logic [MaxRows-1:0][    Z-1:0] row_mask;

  for (genvar r = 0; r < MaxRows; r++) begin : g_row_window
    vy_synd_window u_window (
      .start_i  (s1_offset_q[r]),
      .lane_i   (s1_prod_q[r]),
      .residue_o(row_residue[r]),
      .mask_o   (row_mask[r])
    );
  end

  logic                          s2_valid_q;
  logic                          s2_last_q;
  logic                          s2_dpar_q;
  gf_t  [MaxRows-1:0][Lanes-1:0] s2_residue_q;
  logic [MaxRows-1:0][    Z-1:0] s2_mask_q;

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
      s2_residue_q <= row_residue;
      for (int unsigned r = 0; r < MaxRows; r++) begin
        s2_mask_q[r] <= s1_row_valid_q[r] ? row_mask[r] : '0;
      end
    end
  end

  assign s2_valid_o   = s2_valid_q;
  assign s2_last_o    = s2_last_q;
  assign s2_dpar_o    = s2_dpar_q;
  assign s2_residue_o = s2_residue_q;
  assign s2_mask_o    = s2_mask_q;


  // The retire stream fields not needed here
  logic unused_edge;
  assign unused_edge = ^{ret_i, upd_edge_i};

  // Invariants
  logic [MaxRows-1:0] own_row_hit;
  logic [MaxRows-1:0][MaxRows-1:0] row_hit;

  always_comb begin
    for (int unsigned j = 0; j < MaxRows; j++) begin
      own_row_hit[j] = ret_rows_i[j].valid && ret_rows_i[j].row == ret_i.layer &&
          ret_i.win == IdxW'(Lanes) * IdxW'(ret_i.grp) + ret_rows_i[j].shift &&
          ret_rows_i[j].coef == ret_i.coef;
      for (int unsigned r = 0; r < MaxRows; r++) begin
        row_hit[r][j] = ret_rows_i[j].valid && ret_rows_i[j].row == RowW'(r);
      end
    end
  end

  `VY_ASSERT(a_rows_own, ret_take |-> $onehot(own_row_hit))
  for (genvar r = 0; r < MaxRows; r++) begin : g_row_unique
    `VY_ASSERT(a_rows_unique, ret_take |-> $onehot0(row_hit[r]))
  end
  `VY_ASSERT(a_hold_align, upd_take == (hold_valid_q[LatUpd-1] && !squash_i))
  `VY_ASSERT(a_hold_edge,
             upd_take |-> upd_hold.col == upd_edge_i.col && upd_hold.win == upd_edge_i.win)
  `VY_ASSERT(a_last_is_last_touch,
             upd_valid_i && upd_edge_i.iter_last_edge |-> upd_edge_i.last_touch)

endmodule
