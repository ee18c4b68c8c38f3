// Cover points of the test plan, on the ports of vy_nbldpc and a few of its internal signals.
module vy_cover
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  // Check-node corner cases are taken inside every ECN
  bind vy_ecn vy_cover_ecn u_cover_ecn (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sum_valid   (valid_q[0]),
    .sum_q       (sum_q),
    .sym_q       (sym_q),
    .merged_valid(valid_q[1]),
    .merged_q    (merged_q),
    .present_q   (present_q)
  );

  // Output stream, status beats
  status_t status;
  logic    status_beat;
  logic    decode_status;

  assign status = status_t'(tb_top.u_dut.m_axis_tdata_o);
  assign status_beat = tb_top.u_dut.m_axis_tvalid_o && tb_top.u_dut.m_axis_tready_i &&
      tb_top.u_dut.m_axis_tlast_o && tb_top.u_dut.m_axis_tuser_o;
  assign decode_status = status_beat && status.iterations != '0;

  c_out_success :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_beat && status.outcome == OutSuccess);
  c_out_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_beat && status.outcome == OutFail);
  c_out_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_beat && status.outcome == OutAborted);
  c_out_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_beat && status.outcome == OutTimeout);
  c_out_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_beat && status.outcome == OutReadError);
  c_out_input_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_beat && status.outcome == OutInputError);
  c_out_bad_profile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  status_beat && status.outcome == OutBadProfile);

  // Codeword already valid on input
  c_valid_on_input :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  decode_status && status.outcome == OutSuccess && status.iterations == IterW'(1) &&
                  status.corrected == '0);

  // Success on the last iteration the step allows
  c_converge_last_iteration :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_sched.u_ctrl.success && tb_top.u_dut.u_sched.u_ctrl.at_limit);

  // A symbol whose four bits all read in an erasure region gets a list of zero LLRs
  function automatic logic erased_symbol(input list_t [Lanes-1:0] lists);
    logic found;
    found = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lists[lane].llr == '0) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  c_all_erasure_symbol :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.chw_valid && erased_symbol(tb_top.u_dut.chw_data));

  // Profiles and commits
  logic profile_write;

  assign profile_write = tb_top.u_dut.u_regs.u_file.wr_apply &&
      (tb_top.u_dut.u_regs.u_axil.aw_req_q.sel inside {
      vy_regs_pkg::RegProfRows, vy_regs_pkg::RegProfDeg,
      vy_regs_pkg::RegProfEntry, vy_regs_pkg::RegProfCommit});

  c_profile_change_jobs_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  profile_write && tb_top.u_dut.live_jobs != '0);

  c_profile_nonzero_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_sched.u_commit.row_we_o &&
                  tb_top.u_dut.u_sched.u_commit.row_wstall_o != '0);

  c_commit_bad_rows :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitBadRows);
  c_commit_bad_degree :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitBadDegree);
  c_commit_bad_column :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitBadColumn);
  c_commit_column_twice :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitColumnTwice);
  c_commit_column_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitColumnUnused);
  c_commit_zero_coef :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.commit_done && tb_top.u_dut.commit_err == CommitZeroCoef);

  // Job queue load
  c_abort_jobs_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.abort_valid && tb_top.u_dut.live_jobs > (TagW + 1)'(1));

  c_jobs_32_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tb_top.u_dut.live_jobs == (TagW + 1)'(NumTags));

  c_pages_busy_read_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_ingest.u_strobe.free_cnt_q == '0 && tb_top.u_dut.u_ingest.u_strobe.held_q &&
                  !tb_top.u_dut.u_ingest.u_strobe.conv_active_q);

  // The request register is held by back-pressure while another request waits behind it
  c_request_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.rd_req_valid_o && !tb_top.u_dut.rd_req_ready_i &&
                  tb_top.u_dut.u_rrc.req_fifo_valid);

  // Reset under traffic. The flags are sampled before reset and start from zero, so
  // that the reset at time zero does not count.
  logic out_open_q = 1'b0;
  logic page_open_q = 1'b0;
  logic packet_open_q = 1'b0;
  logic decode_open_q = 1'b0;
  logic out_accept;

  assign out_accept = tb_top.u_dut.m_axis_tvalid_o && tb_top.u_dut.m_axis_tready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
    end else if (out_accept) begin
      out_open_q <= !tb_top.u_dut.m_axis_tlast_o;
    end
    page_open_q   <= rst_ni && tb_top.u_dut.u_ingest.u_strobe.page_active_q;
    packet_open_q <= rst_ni && (out_open_q || tb_top.u_dut.m_axis_tvalid_o);
    decode_open_q <= rst_ni && tb_top.u_dut.sched_busy;
  end

  c_reset_in_page : cover property (@(posedge clk_i) !rst_ni && page_open_q);
  c_reset_in_packet : cover property (@(posedge clk_i) !rst_ni && packet_open_q);
  c_reset_in_decode : cover property (@(posedge clk_i) !rst_ni && decode_open_q);

  // A beat waits in the input register while the block is disabled, with the next beat
  // offered. Both states come from the ports: the register from the input handshakes,
  // and CTRL.enable from the register writes, taken as settled two cycles after the
  // write's acceptance.
  localparam logic [AxilAw-1:0] CtrlAddr = AxilAw'('h004);

  logic in_accept;
  logic in_held_q;
  logic aw_take;
  logic w_take;
  logic aw_open_q;
  logic w_open_q;
  logic aw_ctrl_q;
  logic w_enable_q;
  logic aw_ctrl;
  logic w_enable;
  logic ctrl_write;
  logic enable_q;
  logic enable_settled_q;
  logic enable_pending_q;

  assign in_accept = tb_top.u_dut.s_axis_tvalid_i && tb_top.u_dut.s_axis_tready_o;
  assign aw_take = tb_top.u_dut.s_axil_awvalid_i && tb_top.u_dut.s_axil_awready_o;
  assign w_take = tb_top.u_dut.s_axil_wvalid_i && tb_top.u_dut.s_axil_wready_o;
  assign aw_ctrl = aw_open_q ? aw_ctrl_q : tb_top.u_dut.s_axil_awaddr_i == CtrlAddr;
  assign w_enable = w_open_q ? w_enable_q : tb_top.u_dut.s_axil_wdata_i[0];
  assign ctrl_write = aw_ctrl && (aw_open_q || aw_take) && (w_open_q || w_take);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_held_q        <= 1'b0;
      aw_open_q        <= 1'b0;
      w_open_q         <= 1'b0;
      enable_q         <= 1'b0;
      enable_settled_q <= 1'b0;
      enable_pending_q <= 1'b0;
    end else begin
      in_held_q <= in_accept || (in_held_q && !tb_top.u_dut.s_axis_tready_o);

      // Writes, accepted with the later of the AW and W handshakes
      if (aw_take) begin
        aw_open_q <= 1'b1;
        aw_ctrl_q <= tb_top.u_dut.s_axil_awaddr_i == CtrlAddr;
      end
      if (w_take) begin
        w_open_q   <= 1'b1;
        w_enable_q <= tb_top.u_dut.s_axil_wdata_i[0];
      end
      if ((aw_open_q || aw_take) && (w_open_q || w_take)) begin
        aw_open_q <= 1'b0;
        w_open_q  <= 1'b0;
      end

      enable_pending_q <= ctrl_write;
      if (ctrl_write) begin
        enable_q <= w_enable;
      end
      if (enable_pending_q) begin
        enable_settled_q <= enable_q;
      end
    end
  end

  c_beat_held_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  in_held_q && !enable_q && !enable_settled_q && !enable_pending_q &&
                  tb_top.u_dut.s_axis_tvalid_i);

  // Simultaneous requests, each in its exact cycle
  logic same_register;

  assign same_register = tb_top.u_dut.u_regs.u_axil.aw_req_q.sel == tb_top.u_dut.u_regs.u_axil.ar_req_q.sel &&
      tb_top.u_dut.u_regs.u_axil.aw_req_q.prof == tb_top.u_dut.u_regs.u_axil.ar_req_q.prof &&
      tb_top.u_dut.u_regs.u_axil.aw_req_q.row == tb_top.u_dut.u_regs.u_axil.ar_req_q.row &&
      tb_top.u_dut.u_regs.u_axil.aw_req_q.edge_idx == tb_top.u_dut.u_regs.u_axil.ar_req_q.edge_idx;

  c_same_cycle_read_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_regs.u_axil.wr_exec &&
                  (tb_top.u_dut.u_regs.u_axil.rd_exec || tb_top.u_dut.u_regs.u_axil.rd_ram) && same_register);

  c_same_cycle_profile_write_create :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_regs.u_axil.wr_exec &&
                  (tb_top.u_dut.u_regs.u_axil.aw_req_q.sel inside {
                  vy_regs_pkg::RegProfRows, vy_regs_pkg::RegProfDeg,
                  vy_regs_pkg::RegProfEntry, vy_regs_pkg::RegProfCommit}) &&
                  tb_top.u_dut.ingest_ev.create &&
                  tb_top.u_dut.ingest_ev.profile == tb_top.u_dut.u_regs.u_axil.aw_req_q.prof);

  c_same_cycle_abort_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.abort_valid && tb_top.u_dut.dec_end_valid &&
                  (tb_top.u_dut.abort_all || tb_top.u_dut.abort_tag == tb_top.u_dut.dec_end.tag));

  c_same_cycle_expiry_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_rrc.rsp_close &&
                  tb_top.u_dut.u_rrc.expired[tb_top.u_dut.rd_rsp_i.tag]);

  c_same_cycle_status_decode :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  tb_top.u_dut.u_synd.u_out.dec_take &&
                  (tb_top.u_dut.u_synd.u_out.so_full_q || tb_top.u_dut.so_valid));

  // CNT_TIMEOUT is the one counter that can be due twice in a cycle
  c_same_cycle_counter_events :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(
                  tb_top.u_dut.u_rrc.expired
                  ) > 1);

endmodule
