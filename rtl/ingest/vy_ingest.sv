// Page intake and channel-list conversion. vy_ingest_strobe collects the strobe
// pages of a read into the strobe-count memory and runs the conversion of a
// complete read into a free channel page. vy_ingest_llr turns every count word into
// candidate costs, and sixteen selectors keep the best six of every symbol for the
// page, 16 symbols per cycle.
module vy_ingest
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input  logic                  s_axis_tvalid_i,
  output logic                  s_axis_tready_o,
  input  logic      [AxisW-1:0] s_axis_tdata_i,
  input  logic                  s_axis_tlast_i,
  input  page_hdr_t             s_axis_tuser_i,

  input logic [NumProfiles-1:0] prof_valid_i,

  input logic [NumTags-1:0]            job_live_i,
  input logic [NumTags-1:0]            job_expect_i,
  input logic [NumTags-1:0][StepW-1:0] job_step_i,
  input logic [NumTags-1:0]            job_abort_i,

  output ingest_ev_t            ev_o,
  output logic                  conv_release_o,
  output logic       [TagW-1:0] conv_release_tag_o,
  output logic                  in_stall_o,
  output logic                  in_busy_o,
  output logic       [TagW-1:0] in_tag_o,
  input  logic                  timeout_i,
  input  logic       [TagW-1:0] timeout_tag_i,

  output logic               chw_valid_o,
  output logic               chw_page_o,
  output logic  [PageAw-1:0] chw_addr_o,
  output list_t [ Lanes-1:0] chw_data_o,

  output logic   rdy_valid_o,
  output ready_t rdy_o,
  input  logic   page_release_i,
  input  logic   page_release_page_i
);
  `include "vy_assert.svh"

  localparam int unsigned CountWordW = AxisW * StrobeW;

  logic [CountWordW-1:0] counts;
  logic                  half;
  logic                  tbl_load;
  logic [     StepW-1:0] step;

  // Strobe collection and conversion control
  vy_ingest_strobe u_strobe (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .s_axis_tvalid_i    (s_axis_tvalid_i),
    .s_axis_tready_o    (s_axis_tready_o),
    .s_axis_tdata_i     (s_axis_tdata_i),
    .s_axis_tlast_i     (s_axis_tlast_i),
    .s_axis_tuser_i     (s_axis_tuser_i),
    .prof_valid_i       (prof_valid_i),
    .job_live_i         (job_live_i),
    .job_expect_i       (job_expect_i),
    .job_step_i         (job_step_i),
    .job_abort_i        (job_abort_i),
    .ev_o               (ev_o),
    .conv_release_o     (conv_release_o),
    .conv_release_tag_o (conv_release_tag_o),
    .in_stall_o         (in_stall_o),
    .in_busy_o          (in_busy_o),
    .in_tag_o           (in_tag_o),
    .timeout_i          (timeout_i),
    .timeout_tag_i      (timeout_tag_i),
    .counts_o           (counts),
    .half_o             (half),
    .tbl_load_o         (tbl_load),
    .step_o             (step),
    .chw_valid_o        (chw_valid_o),
    .chw_page_o         (chw_page_o),
    .chw_addr_o         (chw_addr_o),
    .rdy_valid_o        (rdy_valid_o),
    .rdy_o              (rdy_o),
    .page_release_i     (page_release_i),
    .page_release_page_i(page_release_page_i)
  );

  // Stages A and B: candidate costs
  logic [Lanes-1:0][GfSize-1:0][LlrW-1:0] cost;

  vy_ingest_llr u_llr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg_i     (cfg_i),
    .tbl_load_i(tbl_load),
    .step_i    (step),
    .counts_i  (counts),
    .half_i    (half),
    .cost_o    (cost)
  );

  // Stages C and D: best six of every symbol
  for (genvar b = 0; b < Lanes; b++) begin : g_lane
    gf_t  [Nm-1:0]           sel_sym;
    logic [Nm-1:0][LlrW-1:0] sel_val;

    vy_sel6of16 #(
        .W(LlrW)
    ) u_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .val_i  (cost[b]),
      .valid_i('1),
      .sym_o  (sel_sym),
      .val_o  (sel_val)
    );

    always_comb begin
      chw_data_o[b].sym = sel_sym;
      for (int unsigned k = 1; k < Nm; k++) begin
        chw_data_o[b].llr[k] = sel_val[k];
      end
    end

    // Entry 0 is the hard decision, whose cost is zero, so the list leaves it out
    `VY_ASSERT(a_best_costs_nothing, chw_valid_o |-> sel_val[0] == '0)
  end

endmodule
