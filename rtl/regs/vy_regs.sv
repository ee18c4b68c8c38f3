// AXI4-Lite registers, profile tables, event counters and the interrupt of the
// block. vy_regs_axil takes the AXI4-Lite accesses, keeps the responses in order and
// executes one write and one read at a time against vy_regs_file, which holds every
// register and the profile entry table shared with the commit engine.
module vy_regs
  import vy_pkg::*;
  import vy_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic              s_axil_awvalid_i,
  output logic              s_axil_awready_o,
  input  logic [AxilAw-1:0] s_axil_awaddr_i,
  input  logic              s_axil_wvalid_i,
  output logic              s_axil_wready_o,
  input  logic [AxilDw-1:0] s_axil_wdata_i,
  input  logic [       3:0] s_axil_wstrb_i,
  output logic              s_axil_bvalid_o,
  input  logic              s_axil_bready_i,
  output logic [       1:0] s_axil_bresp_o,
  input  logic              s_axil_arvalid_i,
  output logic              s_axil_arready_o,
  input  logic [AxilAw-1:0] s_axil_araddr_i,
  output logic              s_axil_rvalid_o,
  input  logic              s_axil_rready_i,
  output logic [AxilDw-1:0] s_axil_rdata_o,
  output logic [       1:0] s_axil_rresp_o,

  output cfg_t cfg_o,

  output logic         [NumProfiles-1:0]                         prof_valid_o,
  output logic         [NumProfiles-1:0][RowCntW-1:0]            prof_rows_o,
  output logic         [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg_o,
  input  logic                                                   prof_rd_en_i,
  input  logic         [      ProfW-1:0]                         prof_rd_prof_i,
  input  logic         [       RowW-1:0]                         prof_rd_row_i,
  input  logic         [      EdgeW-1:0]                         prof_rd_edge_i,
  output prof_entry_t                                            prof_rd_data_o,
  output logic                                                   commit_req_o,
  output logic         [      ProfW-1:0]                         commit_prof_o,
  input  logic                                                   commit_done_i,
  input  commit_err_e                                            commit_err_i,
  input  prof_timing_t                                           commit_timing_i,

  input logic             job_create_i,
  input logic [ProfW-1:0] job_create_prof_i,
  input logic             job_release_i,
  input logic [ProfW-1:0] job_release_prof_i,

  output logic            abort_valid_o,
  output logic            abort_all_o,
  output logic [TagW-1:0] abort_tag_o,

  input logic [NumEvents-1:0] event_i,
  input logic                 busy_i,
  input logic [       TagW:0] live_jobs_i,

  output logic irq_o
);

  `include "vy_assert.svh"

  logic                  wr_valid;
  reg_req_t              wr_req;
  logic     [AxilDw-1:0] wr_data;
  logic     [       1:0] wr_resp;
  logic                  rd_valid;
  reg_req_t              rd_req;
  logic     [AxilDw-1:0] rd_data;
  logic     [       1:0] rd_resp;
  logic                  table_free;
  logic     [AxilDw-1:0] table_rdata;

  vy_regs_axil u_axil (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .wr_valid_o      (wr_valid),
    .wr_req_o        (wr_req),
    .wr_data_o       (wr_data),
    .wr_resp_i       (wr_resp),
    .rd_valid_o      (rd_valid),
    .rd_req_o        (rd_req),
    .rd_data_i       (rd_data),
    .rd_resp_i       (rd_resp),
    .table_free_i    (table_free),
    .table_rdata_i   (table_rdata)
  );

  vy_regs_file u_file (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .wr_valid_i        (wr_valid),
    .wr_req_i          (wr_req),
    .wr_data_i         (wr_data),
    .wr_resp_o         (wr_resp),
    .rd_valid_i        (rd_valid),
    .rd_req_i          (rd_req),
    .rd_data_o         (rd_data),
    .rd_resp_o         (rd_resp),
    .table_free_o      (table_free),
    .table_rdata_o     (table_rdata),
    .cfg_o             (cfg_o),
    .prof_valid_o      (prof_valid_o),
    .prof_rows_o       (prof_rows_o),
    .prof_deg_o        (prof_deg_o),
    .prof_rd_en_i      (prof_rd_en_i),
    .prof_rd_prof_i    (prof_rd_prof_i),
    .prof_rd_row_i     (prof_rd_row_i),
    .prof_rd_edge_i    (prof_rd_edge_i),
    .prof_rd_data_o    (prof_rd_data_o),
    .commit_req_o      (commit_req_o),
    .commit_prof_o     (commit_prof_o),
    .commit_done_i     (commit_done_i),
    .commit_err_i      (commit_err_i),
    .commit_timing_i   (commit_timing_i),
    .job_create_i      (job_create_i),
    .job_create_prof_i (job_create_prof_i),
    .job_release_i     (job_release_i),
    .job_release_prof_i(job_release_prof_i),
    .abort_valid_o     (abort_valid_o),
    .abort_all_o       (abort_all_o),
    .abort_tag_o       (abort_tag_o),
    .event_i           (event_i),
    .busy_i            (busy_i),
    .live_jobs_i       (live_jobs_i),
    .irq_o             (irq_o)
  );

  // Table reads of the slave only while the commit engine leaves the port free
  `VY_PROVE(a_table_free, !(rd_valid && (rd_req.sel == RegProfEntry)) || !prof_rd_en_i)

endmodule
