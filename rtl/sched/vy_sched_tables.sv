// Derived profile tables of the scheduler, for all profile slots. The edge table
// is kept twice because the issue and retire sequencers each read one entry per
// cycle. A column table word holds the entry of every row, so a retire reads the
// whole column at once, and the commit engine writes one row's field of it under a
// write mask. The commit engine is the only writer.
module vy_sched_tables
  import vy_pkg::*;
#(
  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg,
  localparam int unsigned EntAw = $clog2(EntWords),
  localparam int unsigned ColWords = NumProfiles * NumCols,
  localparam int unsigned ColAw = $clog2(ColWords),
  localparam int unsigned StallW = 8
) (
  input logic clk_i,

  // Edge table write
  input logic                    ent_we_i,
  input logic        [EntAw-1:0] ent_waddr_i,
  input prof_entry_t             ent_wdata_i,
  input logic                    ent_wfirst_i,
  input logic                    ent_wlast_i,

  // Column table write, one enable per row bank
  input logic [MaxRows-1:0] col_we_i,
  input logic [  ColAw-1:0] col_waddr_i,
  input logic               col_wvalid_i,
  input logic [   IdxW-1:0] col_wshift_i,
  input gf_t                col_wcoef_i,

  // Row table write
  input logic                           row_we_i,
  input logic [  ProfW-1:0]             row_wprof_i,
  input logic [RowCntW-1:0]             row_wrows_i,
  input logic [MaxRows-1:0][ EdgeW-1:0] row_wdeg_i,
  input logic [MaxRows-1:0][StallW-1:0] row_wstall_i,

  // Issue read port
  input  logic                    iss_re_i,
  input  logic        [EntAw-1:0] iss_raddr_i,
  output prof_entry_t             iss_rdata_o,
  output logic                    iss_rfirst_o,
  output logic                    iss_rlast_o,

  // Retire read ports
  input  logic                    ret_re_i,
  input  logic        [EntAw-1:0] ret_raddr_i,
  output prof_entry_t             ret_rdata_o,
  output logic                    ret_rfirst_o,
  output logic                    ret_rlast_o,
  input  logic                    col_re_i,
  input  logic        [ColAw-1:0] col_raddr_i,
  output col_rows_t               col_rdata_o,

  // Row tables of every profile
  output logic [NumProfiles-1:0][RowCntW-1:0]             rows_o,
  output logic [NumProfiles-1:0][MaxRows-1:0][ EdgeW-1:0] deg_o,
  output logic [NumProfiles-1:0][MaxRows-1:0][StallW-1:0] stall_o
);

  `include "vy_assert.svh"

  localparam int unsigned EntW = $bits(prof_entry_t) + 2;
  localparam int unsigned ColEntW = 1 + IdxW + SymW;

  // Edge tables
  logic [EntW-1:0] ent_wword;
  logic [EntW-1:0] iss_rword;
  logic [EntW-1:0] ret_rword;

  assign ent_wword = {ent_wlast_i, ent_wfirst_i, ent_wdata_i};

  vy_ram_1r1w #(
    .Words(EntWords),
    .Width(EntW)
  ) u_iss_ram (
    .clk_i  (clk_i),
    .we_i   (ent_we_i),
    .waddr_i(ent_waddr_i),
    .wdata_i(ent_wword),
    .re_i   (iss_re_i),
    .raddr_i(iss_raddr_i),
    .rdata_o(iss_rword)
  );

  vy_ram_1r1w #(
    .Words(EntWords),
    .Width(EntW)
  ) u_ret_ram (
    .clk_i  (clk_i),
    .we_i   (ent_we_i),
    .waddr_i(ent_waddr_i),
    .wdata_i(ent_wword),
    .re_i   (ret_re_i),
    .raddr_i(ret_raddr_i),
    .rdata_o(ret_rword)
  );

  assign {iss_rlast_o, iss_rfirst_o, iss_rdata_o} = iss_rword;
  assign {ret_rlast_o, ret_rfirst_o, ret_rdata_o} = ret_rword;

  // Column table, one word per column with a field per row. A write stores the
  // fields of the rows whose enable is set and leaves the others.
  logic [ColEntW-1:0]              col_wword;
  logic [MaxRows-1:0][ColEntW-1:0] col_wdata;
  logic [MaxRows-1:0][ColEntW-1:0] col_wmask;
  logic [MaxRows-1:0][ColEntW-1:0] col_rword;

  assign col_wword = {col_wvalid_i, col_wshift_i, col_wcoef_i};
  assign col_wdata = {MaxRows{col_wword}};

  always_comb begin
    for (int unsigned r = 0; r < MaxRows; r++) begin
      col_wmask[r] = {ColEntW{col_we_i[r]}};
    end
  end

  vy_ram_1r1w #(
    .Words    (ColWords),
    .Width    (MaxRows * ColEntW),
    .WriteMask(1'b1)
  ) u_col_ram (
    .clk_i  (clk_i),
    .we_i   (|col_we_i),
    .waddr_i(col_waddr_i),
    .wdata_i(col_wdata),
    .wmask_i(col_wmask),
    .re_i   (col_re_i),
    .raddr_i(col_raddr_i),
    .rdata_o(col_rword)
  );

  for (genvar r = 0; r < MaxRows; r++) begin : g_col_row
    assign col_rdata_o[r].valid = col_rword[r][ColEntW-1];
    assign col_rdata_o[r].row   = RowW'(unsigned'(r));
    assign col_rdata_o[r].shift = col_rword[r][SymW+:IdxW];
    assign col_rdata_o[r].coef  = col_rword[r][SymW-1:0];
  end

  // Row tables, kept in flops because every profile is read at decode start
  logic [NumProfiles-1:0][RowCntW-1:0]             rows_q;
  logic [NumProfiles-1:0][MaxRows-1:0][ EdgeW-1:0] deg_q;
  logic [NumProfiles-1:0][MaxRows-1:0][StallW-1:0] stall_q;

  always_ff @(posedge clk_i) begin
    if (row_we_i) begin
      rows_q[row_wprof_i]  <= row_wrows_i;
      deg_q[row_wprof_i]   <= row_wdeg_i;
      stall_q[row_wprof_i] <= row_wstall_i;
    end
  end

  assign rows_o  = rows_q;
  assign deg_o   = deg_q;
  assign stall_o = stall_q;

  `VY_ASSERT(a_ent_waddr, ent_we_i |-> 32'(ent_waddr_i) < EntWords, clk_i, 1'b1)
  `VY_ASSERT(a_col_waddr, |col_we_i |-> 32'(col_waddr_i) < ColWords, clk_i, 1'b1)

endmodule
