// Proof harness of the channel pages: vy_ingest hands pages out, vy_sched_ctrl
// queues, decodes and releases them. Every other input is left free.
module vy_pages_harness
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input logic                  s_axis_tvalid_i,
  input logic      [AxisW-1:0] s_axis_tdata_i,
  input logic                  s_axis_tlast_i,
  input page_hdr_t             s_axis_tuser_i,

  input logic [NumProfiles-1:0]              prof_valid_i,
  input logic [NumProfiles-1:0][RowCntW-1:0] rows_i,

  input logic [NumTags-1:0]            job_live_i,
  input logic [NumTags-1:0]            job_expect_i,
  input logic [NumTags-1:0][StepW-1:0] job_step_i,
  input logic [NumTags-1:0]            job_abort_i,
  input logic [NumTags-1:0]            abort_mark_i,
  input logic                          timeout_i,
  input logic [   TagW-1:0]            timeout_tag_i,

  input logic syn_valid_i,
  input logic syn_zero_i,
  input logic obuf_free_i
);

  localparam int unsigned NumPages = 2;

  logic   rdy_valid;
  ready_t rdy;
  logic   page_release;
  logic   page_release_page;

  /* verilator lint_off PINCONNECTEMPTY */
  vy_ingest u_ingest (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .s_axis_tvalid_i    (s_axis_tvalid_i),
    .s_axis_tready_o    (),
    .s_axis_tdata_i     (s_axis_tdata_i),
    .s_axis_tlast_i     (s_axis_tlast_i),
    .s_axis_tuser_i     (s_axis_tuser_i),
    .prof_valid_i       (prof_valid_i),
    .job_live_i         (job_live_i),
    .job_expect_i       (job_expect_i),
    .job_step_i         (job_step_i),
    .job_abort_i        (job_abort_i),
    .ev_o               (),
    .conv_release_o     (),
    .conv_release_tag_o (),
    .in_stall_o         (),
    .in_busy_o          (),
    .in_tag_o           (),
    .timeout_i          (timeout_i),
    .timeout_tag_i      (timeout_tag_i),
    .chw_valid_o        (),
    .chw_page_o         (),
    .chw_addr_o         (),
    .chw_data_o         (),
    .rdy_valid_o        (rdy_valid),
    .rdy_o              (rdy),
    .page_release_i     (page_release),
    .page_release_page_i(page_release_page)
  );

  vy_sched_ctrl u_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cfg_i              (cfg_i),
    .rows_i             (rows_i),
    .rdy_valid_i        (rdy_valid),
    .rdy_i              (rdy),
    .page_release_o     (page_release),
    .page_release_page_o(page_release_page),
    .dec_start_o        (),
    .dec_start_tag_o    (),
    .dec_end_valid_o    (),
    .dec_end_o          (),
    .wait_release_o     (),
    .wait_release_tag_o (),
    .abort_mark_i       (abort_mark_i),
    .abort_now_i        (abort_mark_i),
    .syn_valid_i        (syn_valid_i),
    .syn_zero_i         (syn_zero_i),
    .obuf_free_i        (obuf_free_i),
    .busy_o             (),
    .start_o            (),
    .start_prof_o       (),
    .start_dpar_o       (),
    .kill_o             (),
    .prof_o             (),
    .cpage_o            (),
    .gamma_ch_o         (),
    .gamma_c2v_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Environment: reset first
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Owner of every page, as seen from both units
  logic [NumPages-1:0] free;
  logic [NumPages-1:0] converting;
  logic [NumPages-1:0] queued;
  logic [NumPages-1:0] decoding;
  logic [         2:0] owners_0;
  logic [         2:0] owners_1;
  logic [         2:0] held;

  always_comb begin
    held = '0;
    for (int p = 0; p < NumPages; p++) begin
      free[p] = (u_ingest.u_strobe.free_cnt_q == 2'd2) ||
          (u_ingest.u_strobe.free_cnt_q == 2'd1 && u_ingest.u_strobe.free_head_q == 1'(p));
      converting[p] = u_ingest.u_strobe.conv_active_q && u_ingest.u_strobe.conv_page_q == 1'(p);
      queued[p] = 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (u_ctrl.queue_valid_q[i] && u_ctrl.queue_q[i].page == 1'(p)) begin
          queued[p] = 1'b1;
        end
      end
      decoding[p] = u_ctrl.busy_q && u_ctrl.cpage_q == 1'(p);
      held = held + 3'(converting[p]) + 3'(queued[p]) + 3'(decoding[p]);
    end
    owners_0 = 3'(free[0]) + 3'(converting[0]) + 3'(queued[0]) + 3'(decoding[0]);
    owners_1 = 3'(free[1]) + 3'(converting[1]) + 3'(queued[1]) + 3'(decoding[1]);
  end

  // Pages released in this cycle
  logic [NumPages-1:0] released;

  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      released[p] = (page_release && page_release_page == 1'(p)) ||
          (u_ingest.u_strobe.conv_discard && converting[p]);
    end
  end

  // Pages in the order they became ready, a drop removes its page
  logic [NumPages-1:0] order_q;
  logic [         1:0] order_cnt_q;
  logic                start_page;
  logic                drop_any;
  logic                drop_page;

  assign start_page = u_ctrl.queue_q[0].page;
  assign drop_any   = |u_ctrl.drop;
  assign drop_page  = u_ctrl.drop[0] ? u_ctrl.queue_q[0].page : u_ctrl.queue_q[1].page;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      order_cnt_q <= '0;
    end else begin
      logic [NumPages-1:0] order;
      logic [         1:0] count;
      order = order_q;
      count = order_cnt_q;
      if (u_ctrl.start) begin
        order[0] = order[1];
        count    = count - 1'b1;
      end
      if (drop_any) begin
        if (count == 2'd2 && order[0] == drop_page) begin
          order[0] = order[1];
        end
        count = count - 1'b1;
      end
      if (rdy_valid) begin
        order[count[0]] = rdy.page;
        count           = count + 1'b1;
      end
      order_q     <= order;
      order_cnt_q <= count;
    end
  end

  // Each page has exactly one owner, and the free count matches
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_one_owner_0 : assert (owners_0 == 3'd1);
      a_one_owner_1 : assert (owners_1 == 3'd1);
      a_pages_counted : assert (3'(u_ingest.u_strobe.free_cnt_q) + held == 3'(NumPages));
      if (u_ingest.u_strobe.conv_start) begin
        a_take_free : assert (free[u_ingest.u_strobe.take_page] || released[u_ingest.u_strobe.take_page]);
      end
      if (u_ctrl.start) begin
        a_start_order : assert (order_cnt_q != '0 && start_page == order_q[0]);
      end
    end
  end

endmodule
