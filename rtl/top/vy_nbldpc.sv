// Veery-NBLDPC top. Strobe pages come in on s_axis, are converted into channel
// lists and decoded by layered EMS; the corrected payload and a status beat leave
// on m_axis. vy_sched times the whole core, every other core unit is a fixed
// pipeline keyed to its issue and retire streams.
module vy_nbldpc
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic             s_axis_tvalid_i,
  output logic             s_axis_tready_o,
  input  logic [AxisW-1:0] s_axis_tdata_i,
  input  logic             s_axis_tlast_i,
  input  page_hdr_t        s_axis_tuser_i,

  output logic             m_axis_tvalid_o,
  input  logic             m_axis_tready_i,
  output logic [AxisW-1:0] m_axis_tdata_o,
  output logic             m_axis_tlast_o,
  output logic             m_axis_tuser_o,

  output logic    rd_req_valid_o,
  input  logic    rd_req_ready_i,
  output rd_req_t rd_req_o,
  input  logic    rd_rsp_valid_i,
  output logic    rd_rsp_ready_o,
  input  rd_rsp_t rd_rsp_i,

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

  output logic irq_o
);

  `include "vy_assert.svh"

  // Configuration and profiles
  cfg_t                                           cfg;
  logic         [NumProfiles-1:0]                 prof_valid;
  logic         [NumProfiles-1:0][RowCntW-1:0]    prof_rows;
  logic         [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg;
  logic                                           prof_rd_en;
  logic         [ProfW-1:0]                       prof_rd_prof;
  logic         [RowW-1:0]                        prof_rd_row;
  logic         [EdgeW-1:0]                       prof_rd_edge;
  prof_entry_t                                    prof_rd_data;
  logic                                           commit_req;
  logic         [ProfW-1:0]                       commit_prof;
  logic                                           commit_done;
  commit_err_e                                    commit_err;
  prof_timing_t                                   commit_timing;

  // Job flow
  ingest_ev_t                          ingest_ev;
  logic                                conv_release;
  logic       [TagW-1:0]               conv_release_tag;
  logic                                in_stall;
  logic                                in_busy;
  logic       [TagW-1:0]               in_tag;
  logic                                timeout;
  logic       [TagW-1:0]               timeout_tag;
  logic       [NumTags-1:0]            job_live;
  logic       [NumTags-1:0]            job_expect;
  logic       [NumTags-1:0][StepW-1:0] job_step;
  logic       [NumTags-1:0]            job_abort;
  logic       [NumTags-1:0]            abort_mark;
  logic       [NumTags-1:0]            abort_now;
  logic                                abort_valid;
  logic                                abort_all;
  logic       [TagW-1:0]               abort_tag;
  logic                                job_release;
  logic       [ProfW-1:0]              job_release_prof;
  logic       [NumEvents-1:0]          rrc_events;
  logic       [NumEvents-1:0]          all_events;
  logic       [TagW:0]                 live_jobs;
  logic                                sched_busy;

  logic         rdy_valid;
  ready_t       rdy;
  logic         page_release;
  logic         page_release_page;
  logic         dec_start;
  logic [TagW-1:0] dec_start_tag;
  logic         dec_end_valid;
  dec_end_t     dec_end;
  logic         wait_release;
  logic [TagW-1:0] wait_release_tag;
  logic         so_valid;
  logic         so_ready;
  status_only_t so;
  logic         pkt_done;
  logic [TagW-1:0] pkt_done_tag;

  // Decode core
  logic                        chw_valid;
  logic                        chw_page;
  logic     [PageAw-1:0]       chw_addr;
  list_t    [Lanes-1:0]        chw_data;
  logic                        iss_valid;
  edge_t                       iss;
  logic                        ret_valid;
  edge_t                       ret;
  col_rows_t                   ret_rows;
  logic                        squash;
  llr_t                        dec_gamma_ch;
  llr_t                        dec_gamma_c2v;
  logic                        rd_valid;
  edge_t                       rd_edge;
  postvec_t [Lanes-1:0]        rd_post;
  list_t    [Lanes-1:0]        rd_ch;
  list_t    [Lanes-1:0]        rd_c2v;
  logic                        v2c_valid;
  edge_t                       v2c_edge;
  list_t    [Lanes-1:0]        v2c;
  logic                        c2v_valid;
  list_t    [Lanes-1:0]        c2v;
  logic                        upd_valid;
  edge_t                       upd_edge;
  postvec_t [Lanes-1:0]        upd_post;
  gf_t      [Lanes-1:0]        upd_dec;
  logic                        syn_valid;
  logic                        syn_zero;
  logic                        obuf_free;

  vy_regs u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .s_axil_awvalid_i  (s_axil_awvalid_i),
    .s_axil_awready_o  (s_axil_awready_o),
    .s_axil_awaddr_i   (s_axil_awaddr_i),
    .s_axil_wvalid_i   (s_axil_wvalid_i),
    .s_axil_wready_o   (s_axil_wready_o),
    .s_axil_wdata_i    (s_axil_wdata_i),
    .s_axil_wstrb_i    (s_axil_wstrb_i),
    .s_axil_bvalid_o   (s_axil_bvalid_o),
    .s_axil_bready_i   (s_axil_bready_i),
    .s_axil_bresp_o    (s_axil_bresp_o),
    .s_axil_arvalid_i  (s_axil_arvalid_i),
    .s_axil_arready_o  (s_axil_arready_o),
    .s_axil_araddr_i   (s_axil_araddr_i),
    .s_axil_rvalid_o   (s_axil_rvalid_o),
    .s_axil_rready_i   (s_axil_rready_i),
    .s_axil_rdata_o    (s_axil_rdata_o),
    .s_axil_rresp_o    (s_axil_rresp_o),
    .cfg_o             (cfg),
    .prof_valid_o      (prof_valid),
    .prof_rows_o       (prof_rows),
    .prof_deg_o        (prof_deg),
    .prof_rd_en_i      (prof_rd_en),
    .prof_rd_prof_i    (prof_rd_prof),
    .prof_rd_row_i     (prof_rd_row),
    .prof_rd_edge_i    (prof_rd_edge),
    .prof_rd_data_o    (prof_rd_data),
    .commit_req_o      (commit_req),
    .commit_prof_o     (commit_prof),
    .commit_done_i     (commit_done),
    .commit_err_i      (commit_err),
    .commit_timing_i   (commit_timing),
    .job_create_i      (ingest_ev.create),
    .job_create_prof_i (ingest_ev.profile),
    .job_release_i     (job_release),
    .job_release_prof_i(job_release_prof),
    .abort_valid_o     (abort_valid),
    .abort_all_o       (abort_all),
    .abort_tag_o       (abort_tag),
    .event_i           (all_events),
    .busy_i            (sched_busy),
    .live_jobs_i       (live_jobs),
    .irq_o             (irq_o)
  );

  vy_ingest u_ingest (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg),
    .s_axis_tvalid_i    (s_axis_tvalid_i),
    .s_axis_tready_o    (s_axis_tready_o),
    .s_axis_tdata_i     (s_axis_tdata_i),
    .s_axis_tlast_i     (s_axis_tlast_i),
    .s_axis_tuser_i     (s_axis_tuser_i),
    .prof_valid_i       (prof_valid),
    .job_live_i         (job_live),
    .job_expect_i       (job_expect),
    .job_step_i         (job_step),
    .job_abort_i        (job_abort),
    .ev_o               (ingest_ev),
    .conv_release_o     (conv_release),
    .conv_release_tag_o (conv_release_tag),
    .in_stall_o         (in_stall),
    .in_busy_o          (in_busy),
    .in_tag_o           (in_tag),
    .timeout_i          (timeout),
    .timeout_tag_i      (timeout_tag),
    .chw_valid_o        (chw_valid),
    .chw_page_o         (chw_page),
    .chw_addr_o         (chw_addr),
    .chw_data_o         (chw_data),
    .rdy_valid_o        (rdy_valid),
    .rdy_o              (rdy),
    .page_release_i     (page_release),
    .page_release_page_i(page_release_page)
  );

  vy_rrc u_rrc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg),
    .ingest_ev_i       (ingest_ev),
    .conv_release_i    (conv_release),
    .conv_release_tag_i(conv_release_tag),
    .in_stall_i        (in_stall),
    .in_busy_i         (in_busy),
    .in_tag_i          (in_tag),
    .timeout_o         (timeout),
    .timeout_tag_o     (timeout_tag),
    .job_live_o        (job_live),
    .job_expect_o      (job_expect),
    .job_step_o        (job_step),
    .job_abort_o       (job_abort),
    .dec_start_i       (dec_start),
    .dec_start_tag_i   (dec_start_tag),
    .dec_end_valid_i   (dec_end_valid),
    .dec_end_i         (dec_end),
    .wait_release_i    (wait_release),
    .wait_release_tag_i(wait_release_tag),
    .abort_mark_o      (abort_mark),
    .abort_now_o       (abort_now),
    .abort_valid_i     (abort_valid),
    .abort_all_i       (abort_all),
    .abort_tag_i       (abort_tag),
    .job_release_o     (job_release),
    .job_release_prof_o(job_release_prof),
    .event_o           (rrc_events),
    .live_jobs_o       (live_jobs),
    .rd_req_valid_o    (rd_req_valid_o),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_o          (rd_req_o),
    .rd_rsp_valid_i    (rd_rsp_valid_i),
    .rd_rsp_ready_o    (rd_rsp_ready_o),
    .rd_rsp_i          (rd_rsp_i),
    .so_valid_o        (so_valid),
    .so_ready_i        (so_ready),
    .so_o              (so),
    .pkt_done_i        (pkt_done),
    .pkt_done_tag_i    (pkt_done_tag)
  );

  // Decode counter comes from the core, the others from vy_rrc
  always_comb begin
    all_events = rrc_events;
    all_events[EvDecode] = dec_start;
    all_events[EvPacket] = pkt_done;
    all_events[EvProtoErr] = ingest_ev.proto_err;
    all_events[EvPageDrop] = ingest_ev.drop;
  end

  vy_sched u_sched (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg),
    .prof_rows_i        (prof_rows),
    .prof_deg_i         (prof_deg),
    .prof_rd_en_o       (prof_rd_en),
    .prof_rd_prof_o     (prof_rd_prof),
    .prof_rd_row_o      (prof_rd_row),
    .prof_rd_edge_o     (prof_rd_edge),
    .prof_rd_data_i     (prof_rd_data),
    .commit_req_i       (commit_req),
    .commit_prof_i      (commit_prof),
    .commit_done_o      (commit_done),
    .commit_err_o       (commit_err),
    .commit_timing_o    (commit_timing),
    .rdy_valid_i        (rdy_valid),
    .rdy_i              (rdy),
    .page_release_o     (page_release),
    .page_release_page_o(page_release_page),
    .dec_start_o        (dec_start),
    .dec_start_tag_o    (dec_start_tag),
    .dec_end_valid_o    (dec_end_valid),
    .dec_end_o          (dec_end),
    .wait_release_o     (wait_release),
    .wait_release_tag_o (wait_release_tag),
    .abort_mark_i       (abort_mark),
    .abort_now_i        (abort_now),
    .iss_valid_o        (iss_valid),
    .iss_o              (iss),
    .ret_valid_o        (ret_valid),
    .ret_o              (ret),
    .ret_rows_o         (ret_rows),
    .squash_o           (squash),
    .syn_valid_i        (syn_valid),
    .syn_zero_i         (syn_zero),
    .obuf_free_i        (obuf_free),
    .busy_o             (sched_busy),
    .gamma_ch_o         (dec_gamma_ch),
    .gamma_c2v_o        (dec_gamma_c2v)
  );

  vy_mem u_mem (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .iss_valid_i(iss_valid),
    .iss_i      (iss),
    .ret_valid_i(ret_valid),
    .ret_i      (ret),
    .squash_i   (squash),
    .chw_valid_i(chw_valid),
    .chw_page_i (chw_page),
    .chw_addr_i (chw_addr),
    .chw_data_i (chw_data),
    .rd_valid_o (rd_valid),
    .rd_edge_o  (rd_edge),
    .rd_post_o  (rd_post),
    .rd_ch_o    (rd_ch),
    .rd_c2v_o   (rd_c2v),
    .upd_valid_i(upd_valid),
    .upd_edge_i (upd_edge),
    .upd_post_i (upd_post),
    .c2v_new_i  (c2v)
  );

  vy_vnp u_vnp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gamma_ch_i (dec_gamma_ch),
    .gamma_c2v_i(dec_gamma_c2v),
    .squash_i   (squash),
    .rd_valid_i (rd_valid),
    .rd_edge_i  (rd_edge),
    .rd_post_i  (rd_post),
    .rd_ch_i    (rd_ch),
    .rd_c2v_i   (rd_c2v),
    .v2c_valid_o(v2c_valid),
    .v2c_edge_o (v2c_edge),
    .v2c_o      (v2c),
    .ret_valid_i(ret_valid),
    .ret_i      (ret),
    .c2v_new_i  (c2v),
    .upd_valid_o(upd_valid),
    .upd_edge_o (upd_edge),
    .upd_post_o (upd_post),
    .upd_dec_o  (upd_dec)
  );

  vy_cnp u_cnp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .squash_i   (squash),
    .v2c_valid_i(v2c_valid),
    .v2c_edge_i (v2c_edge),
    .v2c_i      (v2c),
    .ret_valid_i(ret_valid),
    .ret_i      (ret),
    .c2v_valid_o(c2v_valid),
    .c2v_o      (c2v)
  );

  vy_synd u_synd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .squash_i       (squash),
    .rd_valid_i     (rd_valid),
    .rd_edge_i      (rd_edge),
    .rd_ch_i        (rd_ch),
    .ret_valid_i    (ret_valid),
    .ret_i          (ret),
    .ret_rows_i     (ret_rows),
    .upd_valid_i    (upd_valid),
    .upd_edge_i     (upd_edge),
    .upd_dec_i      (upd_dec),
    .syn_valid_o    (syn_valid),
    .syn_zero_o     (syn_zero),
    .dec_end_valid_i(dec_end_valid),
    .dec_end_i      (dec_end),
    .obuf_free_o    (obuf_free),
    .so_valid_i     (so_valid),
    .so_i           (so),
    .so_ready_o     (so_ready),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .pkt_done_o     (pkt_done),
    .pkt_done_tag_o (pkt_done_tag)
  );

  `VY_ASSERT(a_c2v_on_retire, c2v_valid == ret_valid)

`ifndef SYNTHESIS
  // Status-only packets on time: a job that ends in cycle E has its status beat
  // loaded in the first cycle from E + 4 on in which the output register is free
  // and no decode packet is pending, so the beat is presented one cycle later.
  // Beats of jobs ending together go one per cycle. A beat is queued from E + 4
  // until it is loaded. In the run after a decode packet's status handshake H, the
  // cycles from H + 1 on in each of which a beat is queued and fewer than 32 were
  // loaded before in the run (so_run), no emitting end decision is taken, and a held
  // one is taken in the first cycle after the run.
  localparam int unsigned SoLead = 4;
  localparam int unsigned SoCountW = TagW + 1;
  localparam int unsigned SoRunLoads = 32;
  localparam int unsigned SoRunW = $clog2(SoRunLoads + 1);

  logic    [  SoLead-1:0][SoCountW-1:0] so_ended_q;
  logic    [SoCountW-1:0]               so_owed_q;
  logic    [SoCountW-1:0]               so_due;
  logic                                 dec_pending_q;
  logic                                 dec_emit;
  logic                                 dec_done;
  logic                                 out_free;
  logic                                 out_free_q;
  logic                                 so_free;
  logic                                 so_expect_q;
  logic                                 so_seen;
  logic                                 so_load;
  logic                                 so_run_q;
  logic                                 so_run;
  logic    [  SoRunW-1:0]               so_run_loads_q;
  logic                                 out_decode;
  /* verilator lint_off UNUSEDSIGNAL */  // the check reads only the outcome of the status beat
  status_t                              out_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_status = status_t'(m_axis_tdata_o);
  assign out_decode = (out_status.outcome == OutSuccess) || (out_status.outcome == OutFail);
  assign out_free = !m_axis_tvalid_o || m_axis_tready_i;
  assign dec_emit = dec_end_valid && dec_end.emit;
  assign dec_done = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o && out_decode;
  assign so_due = so_owed_q + so_ended_q[SoLead-1];
  assign so_free = out_free && !dec_emit && !dec_pending_q;
  assign so_load = (so_due != '0) && so_free;
  assign so_run = so_run_q && (so_due != '0) && (32'(so_run_loads_q) < SoRunLoads);
  assign so_seen = m_axis_tvalid_o && out_free_q && m_axis_tlast_o && !out_decode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      so_ended_q     <= '0;
      so_owed_q      <= '0;
      dec_pending_q  <= 1'b0;
      out_free_q     <= 1'b1;
      so_expect_q    <= 1'b0;
      so_run_q       <= 1'b0;
      so_run_loads_q <= '0;
    end else begin
      so_ended_q[0] <= SoCountW'($countones(u_rrc.job_end));
      for (int unsigned k = 1; k < SoLead; k++) begin
        so_ended_q[k] <= so_ended_q[k-1];
      end
      so_owed_q   <= so_due - SoCountW'(so_load);
      so_expect_q <= so_load;
      out_free_q  <= out_free;
      so_run_q    <= dec_done || so_run;
      if (dec_done) begin
        so_run_loads_q <= '0;
      end else if (so_run && so_load) begin
        so_run_loads_q <= so_run_loads_q + 1'b1;
      end
      if (dec_done) begin
        dec_pending_q <= 1'b0;
      end
      if (dec_emit) begin
        dec_pending_q <= 1'b1;
      end
    end
  end

  `VY_ASSERT(a_status_only_cycle, so_seen == so_expect_q)
  `VY_ASSERT(a_status_only_first, !(so_run && dec_emit))
  `VY_ASSERT(a_held_end_taken, u_sched.u_ctrl.hold_q && !dec_pending_q && !so_run |-> dec_emit)
`endif

endmodule
