// Scheduler of the decode core and the single source of its timing. It commits
// profiles into derived tables, starts decodes from the ready queue, emits the
// issue and retire streams and takes the end decision of every iteration.
module vy_sched
  import vy_pkg::*;
(
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // the assertion macros sample rst_ni in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input cfg_t cfg_i,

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

  input  logic   rdy_valid_i,
  input  ready_t rdy_i,
  output logic   page_release_o,
  output logic   page_release_page_o,

  output logic                   dec_start_o,
  output logic     [   TagW-1:0] dec_start_tag_o,
  output logic                   dec_end_valid_o,
  output dec_end_t               dec_end_o,
  output logic                   wait_release_o,
  output logic     [   TagW-1:0] wait_release_tag_o,
  input  logic     [NumTags-1:0] abort_mark_i,
  input  logic     [NumTags-1:0] abort_now_i,

  output logic      iss_valid_o,
  output edge_t     iss_o,
  output logic      ret_valid_o,
  output edge_t     ret_o,
  output col_rows_t ret_rows_o,
  output logic      squash_o,

  input  logic syn_valid_i,
  input  logic syn_zero_i,
  input  logic obuf_free_i,
  output logic busy_o,

  // Offsets of the running decode
  output llr_t gamma_ch_o,
  output llr_t gamma_c2v_o
);

  `include "vy_assert.svh"

  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg;
  localparam int unsigned EntAw = $clog2(EntWords);
  localparam int unsigned ColWords = NumProfiles * NumCols;
  localparam int unsigned ColAw = $clog2(ColWords);
  localparam int unsigned StallW = 8;

  // Derived table writes
  logic                                                   ent_we;
  logic        [      EntAw-1:0]                          ent_waddr;
  prof_entry_t                                            ent_wdata;
  logic                                                   ent_wfirst;
  logic                                                   ent_wlast;
  logic        [    MaxRows-1:0]                          col_we;
  logic        [      ColAw-1:0]                          col_waddr;
  logic                                                   col_wvalid;
  logic        [       IdxW-1:0]                          col_wshift;
  gf_t                                                    col_wcoef;
  logic                                                   row_we;
  logic        [      ProfW-1:0]                          row_wprof;
  logic        [    RowCntW-1:0]                          row_wrows;
  logic        [    MaxRows-1:0][  EdgeW-1:0]             row_wdeg;
  logic        [    MaxRows-1:0][ StallW-1:0]             row_wstall;

  // Derived table reads
  logic                                                   iss_re;
  logic        [      EntAw-1:0]                          iss_raddr;
  prof_entry_t                                            iss_rdata;
  logic                                                   iss_rfirst;
  logic                                                   iss_rlast;
  logic                                                   ret_re;
  logic        [      EntAw-1:0]                          ret_raddr;
  prof_entry_t                                            ret_rdata;
  logic                                                   ret_rfirst;
  logic                                                   ret_rlast;
  logic                                                   col_re;
  logic        [      ColAw-1:0]                          col_raddr;
  col_rows_t                                              col_rdata;
  logic        [NumProfiles-1:0][RowCntW-1:0]             tbl_rows;
  logic        [NumProfiles-1:0][MaxRows-1:0][ EdgeW-1:0] tbl_deg;
  logic        [NumProfiles-1:0][MaxRows-1:0][StallW-1:0] tbl_stall;

  // Decode context
  logic                                                   start;
  logic        [      ProfW-1:0]                          start_prof;
  logic                                                   start_dpar;
  logic                                                   kill;
  logic        [      ProfW-1:0]                          dec_prof;
  logic                                                   dec_cpage;

  // Layer handover
  logic                                                   tok_valid;
  logic        [       RowW-1:0]                          tok_layer;
  logic        [      EdgeW-1:0]                          tok_deg;
  logic                                                   tok_lpar;
  logic                                                   tok_dpar;
  logic                                                   tok_iter_first;
  logic                                                   tok_last_layer;
  logic        [      SlotW-1:0]                          tok_slot;
  logic                                                   layer_end;

  vy_sched_commit u_commit (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .prof_rows_i    (prof_rows_i),
    .prof_deg_i     (prof_deg_i),
    .prof_rd_en_o   (prof_rd_en_o),
    .prof_rd_prof_o (prof_rd_prof_o),
    .prof_rd_row_o  (prof_rd_row_o),
    .prof_rd_edge_o (prof_rd_edge_o),
    .prof_rd_data_i (prof_rd_data_i),
    .commit_req_i   (commit_req_i),
    .commit_prof_i  (commit_prof_i),
    .commit_done_o  (commit_done_o),
    .commit_err_o   (commit_err_o),
    .commit_timing_o(commit_timing_o),
    .ent_we_o       (ent_we),
    .ent_waddr_o    (ent_waddr),
    .ent_wdata_o    (ent_wdata),
    .ent_wfirst_o   (ent_wfirst),
    .ent_wlast_o    (ent_wlast),
    .col_we_o       (col_we),
    .col_waddr_o    (col_waddr),
    .col_wvalid_o   (col_wvalid),
    .col_wshift_o   (col_wshift),
    .col_wcoef_o    (col_wcoef),
    .row_we_o       (row_we),
    .row_wprof_o    (row_wprof),
    .row_wrows_o    (row_wrows),
    .row_wdeg_o     (row_wdeg),
    .row_wstall_o   (row_wstall)
  );

  vy_sched_tables u_tables (
    .clk_i       (clk_i),
    .ent_we_i    (ent_we),
    .ent_waddr_i (ent_waddr),
    .ent_wdata_i (ent_wdata),
    .ent_wfirst_i(ent_wfirst),
    .ent_wlast_i (ent_wlast),
    .col_we_i    (col_we),
    .col_waddr_i (col_waddr),
    .col_wvalid_i(col_wvalid),
    .col_wshift_i(col_wshift),
    .col_wcoef_i (col_wcoef),
    .row_we_i    (row_we),
    .row_wprof_i (row_wprof),
    .row_wrows_i (row_wrows),
    .row_wdeg_i  (row_wdeg),
    .row_wstall_i(row_wstall),
    .iss_re_i    (iss_re),
    .iss_raddr_i (iss_raddr),
    .iss_rdata_o (iss_rdata),
    .iss_rfirst_o(iss_rfirst),
    .iss_rlast_o (iss_rlast),
    .ret_re_i    (ret_re),
    .ret_raddr_i (ret_raddr),
    .ret_rdata_o (ret_rdata),
    .ret_rfirst_o(ret_rfirst),
    .ret_rlast_o (ret_rlast),
    .col_re_i    (col_re),
    .col_raddr_i (col_raddr),
    .col_rdata_o (col_rdata),
    .rows_o      (tbl_rows),
    .deg_o       (tbl_deg),
    .stall_o     (tbl_stall)
  );

  vy_sched_ctrl u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .rows_i             (tbl_rows),
    .rdy_valid_i        (rdy_valid_i),
    .rdy_i              (rdy_i),
    .page_release_o     (page_release_o),
    .page_release_page_o(page_release_page_o),
    .dec_start_o        (dec_start_o),
    .dec_start_tag_o    (dec_start_tag_o),
    .dec_end_valid_o    (dec_end_valid_o),
    .dec_end_o          (dec_end_o),
    .wait_release_o     (wait_release_o),
    .wait_release_tag_o (wait_release_tag_o),
    .abort_mark_i       (abort_mark_i),
    .abort_now_i        (abort_now_i),
    .syn_valid_i        (syn_valid_i),
    .syn_zero_i         (syn_zero_i),
    .obuf_free_i        (obuf_free_i),
    .busy_o             (busy_o),
    .start_o            (start),
    .start_prof_o       (start_prof),
    .start_dpar_o       (start_dpar),
    .kill_o             (kill),
    .prof_o             (dec_prof),
    .cpage_o            (dec_cpage),
    .gamma_ch_o         (gamma_ch_o),
    .gamma_c2v_o        (gamma_c2v_o)
  );

  vy_sched_issue u_issue (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (start),
    .start_prof_i    (start_prof),
    .start_dpar_i    (start_dpar),
    .kill_i          (kill),
    .cpage_i         (dec_cpage),
    .rows_i          (tbl_rows),
    .deg_i           (tbl_deg),
    .stall_i         (tbl_stall),
    .ent_re_o        (iss_re),
    .ent_raddr_o     (iss_raddr),
    .ent_rdata_i     (iss_rdata),
    .ent_rfirst_i    (iss_rfirst),
    .ent_rlast_i     (iss_rlast),
    .iss_valid_o     (iss_valid_o),
    .iss_o           (iss_o),
    .tok_valid_o     (tok_valid),
    .tok_layer_o     (tok_layer),
    .tok_deg_o       (tok_deg),
    .tok_lpar_o      (tok_lpar),
    .tok_dpar_o      (tok_dpar),
    .tok_iter_first_o(tok_iter_first),
    .tok_last_layer_o(tok_last_layer),
    .tok_slot_o      (tok_slot),
    .layer_end_o     (layer_end)
  );

  vy_sched_retire u_retire (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .kill_i          (kill),
    .prof_i          (dec_prof),
    .cpage_i         (dec_cpage),
    .tok_valid_i     (tok_valid),
    .tok_layer_i     (tok_layer),
    .tok_deg_i       (tok_deg),
    .tok_lpar_i      (tok_lpar),
    .tok_dpar_i      (tok_dpar),
    .tok_iter_first_i(tok_iter_first),
    .tok_last_layer_i(tok_last_layer),
    .tok_slot_i      (tok_slot),
    .layer_end_i     (layer_end),
    .ent_re_o        (ret_re),
    .ent_raddr_o     (ret_raddr),
    .ent_rdata_i     (ret_rdata),
    .ent_rfirst_i    (ret_rfirst),
    .ent_rlast_i     (ret_rlast),
    .col_re_o        (col_re),
    .col_raddr_o     (col_raddr),
    .col_rdata_i     (col_rdata),
    .ret_valid_o     (ret_valid_o),
    .ret_o           (ret_o),
    .ret_rows_o      (ret_rows_o)
  );

  // Squash ends both streams in the same cycle
  `VY_ASSERT(a_squash_quiet, squash_o |-> !iss_valid_o && !ret_valid_o)
  `VY_ASSERT(a_streams_busy, iss_valid_o || ret_valid_o |-> busy_o)

  assign squash_o = kill;

endmodule
