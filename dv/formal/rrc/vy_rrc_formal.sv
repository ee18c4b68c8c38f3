// Proof harness of vy_rrc at four tags, with its neighbours reduced to their contract.
module vy_rrc_formal
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input ingest_ev_t            ingest_ev_i,
  input logic                  conv_release_i,
  input logic       [TagW-1:0] conv_release_tag_i,
  input logic                  in_stall_i,
  input logic                  in_busy_i,
  input logic       [TagW-1:0] in_tag_i,

  input logic                dec_start_i,
  input logic     [TagW-1:0] dec_start_tag_i,
  input logic                dec_end_valid_i,
  input dec_end_t            dec_end_i,
  input logic                wait_release_i,
  input logic     [TagW-1:0] wait_release_tag_i,

  input logic            abort_valid_i,
  input logic            abort_all_i,
  input logic [TagW-1:0] abort_tag_i,

  input logic    rd_req_ready_i,
  input logic    rd_rsp_valid_i,
  input rd_rsp_t rd_rsp_i,

  input logic            so_ready_i,
  input logic            pkt_done_i,
  input logic [TagW-1:0] pkt_done_tag_i
);

  localparam int unsigned Tags = 4;

  // Encoding of the data holders that the job checks of vy_rrc follow
  localparam logic [2:0] HolderInput = 3'd1;
  localparam logic [2:0] HolderReady = 3'd2;
  localparam logic [2:0] HolderCore = 3'd3;

  logic                                    timeout;
  logic         [     TagW-1:0]            timeout_tag;
  logic         [     Tags-1:0]            job_live;
  logic         [     Tags-1:0]            job_expect;
  logic         [     Tags-1:0][StepW-1:0] job_step;
  logic         [     Tags-1:0]            job_abort;
  logic         [     Tags-1:0]            abort_mark;
  logic                                    job_release;
  logic         [    ProfW-1:0]            job_release_prof;
  logic         [NumEvents-1:0]            events;
  logic         [       TagW:0]            live_jobs;
  logic                                    rd_req_valid;
  rd_req_t                                 rd_req;
  logic                                    rd_rsp_ready;
  logic                                    so_valid;
  status_only_t                            so;

  vy_rrc #(
    .Tags(Tags)
  ) u_rrc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .ingest_ev_i       (ingest_ev_i),
    .conv_release_i    (conv_release_i),
    .conv_release_tag_i(conv_release_tag_i),
    .in_stall_i        (in_stall_i),
    .in_busy_i         (in_busy_i),
    .in_tag_i          (in_tag_i),
    .timeout_o         (timeout),
    .timeout_tag_o     (timeout_tag),
    .job_live_o        (job_live),
    .job_expect_o      (job_expect),
    .job_step_o        (job_step),
    .job_abort_o       (job_abort),
    .dec_start_i       (dec_start_i),
    .dec_start_tag_i   (dec_start_tag_i),
    .dec_end_valid_i   (dec_end_valid_i),
    .dec_end_i         (dec_end_i),
    .wait_release_i    (wait_release_i),
    .wait_release_tag_i(wait_release_tag_i),
    .abort_mark_o      (abort_mark),
    .abort_valid_i     (abort_valid_i),
    .abort_all_i       (abort_all_i),
    .abort_tag_i       (abort_tag_i),
    .job_release_o     (job_release),
    .job_release_prof_o(job_release_prof),
    .event_o           (events),
    .live_jobs_o       (live_jobs),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_o          (rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid_i),
    .rd_rsp_ready_o    (rd_rsp_ready),
    .rd_rsp_i          (rd_rsp_i),
    .so_valid_o        (so_valid),
    .so_ready_i        (so_ready_i),
    .so_o              (so),
    .pkt_done_i        (pkt_done_i),
    .pkt_done_tag_i    (pkt_done_tag_i)
  );

  // Start in reset, which may come again at any time
  logic started = 1'b0;

  always @(posedge clk_i) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Every tag on an input names one of the four
  always @(*) begin
    assume (32'(ingest_ev_i.tag) < Tags);
    assume (32'(conv_release_tag_i) < Tags);
    assume (32'(in_tag_i) < Tags);
    assume (32'(dec_start_tag_i) < Tags);
    assume (32'(dec_end_i.tag) < Tags);
    assume (32'(wait_release_tag_i) < Tags);
    assume (32'(abort_tag_i) < Tags);
    assume (32'(rd_rsp_i.tag) < Tags);
    assume (32'(pkt_done_tag_i) < Tags);
  end

  // The neighbours act only on jobs in the state their events need: a page starts a
  // read only of a free tag or of a sent request, the data moves from the input to
  // the ready queue, the core and the output buffer, and a packet leaves only once
  // the output has it
  always @(*) begin
    if (rst_ni) begin
      assume (!ingest_ev_i.create || !job_live[ingest_ev_i.tag]);
      assume (!ingest_ev_i.bad_profile || ingest_ev_i.create);
      assume (!ingest_ev_i.read_start || ingest_ev_i.create || job_expect[ingest_ev_i.tag]);
      assume (!ingest_ev_i.read_done || ingest_ev_i.create ||
              (u_rrc.holder_q[ingest_ev_i.tag] == HolderInput));
      assume (!(ingest_ev_i.read_done && ingest_ev_i.create));
      assume (!(ingest_ev_i.input_error && (ingest_ev_i.read_start || ingest_ev_i.read_done)));
      assume (!ingest_ev_i.input_error || ingest_ev_i.create || job_expect[ingest_ev_i.tag] ||
              (u_rrc.holder_q[ingest_ev_i.tag] == HolderInput));
      assume (!conv_release_i || (u_rrc.holder_q[conv_release_tag_i] == HolderInput) ||
              (u_rrc.holder_q[conv_release_tag_i] == HolderReady));
      assume (!wait_release_i || (u_rrc.holder_q[wait_release_tag_i] == HolderReady));
      assume (!dec_start_i || (u_rrc.holder_q[dec_start_tag_i] == HolderReady));
      assume (!(conv_release_i && wait_release_i && (conv_release_tag_i == wait_release_tag_i)));
      assume (!(conv_release_i && dec_start_i && (conv_release_tag_i == dec_start_tag_i)));
      assume (!(wait_release_i && dec_start_i && (wait_release_tag_i == dec_start_tag_i)));
      assume (!dec_end_valid_i || (u_rrc.holder_q[dec_end_i.tag] == HolderCore));
      assume (!dec_end_valid_i || dec_end_i.emit || dec_end_i.aborted ||
              (u_rrc.step_q[dec_end_i.tag] < u_rrc.last_q[dec_end_i.tag]));
      assume (!pkt_done_i || u_rrc.port_so_q[pkt_done_tag_i] || u_rrc.port_emit_q[pkt_done_tag_i]);
    end
  end

  // Response events from the ports alone. The read of a step-1 or step-2 request
  // starts without a job creation, and it is complete from the cycle in which the
  // block takes its last beat until the tag's next request is accepted, also after
  // its job has ended.
  logic [Tags-1:0]             rsp_out_q;
  logic [Tags-1:0][EpochW-1:0] rsp_epoch_q;
  logic [Tags-1:0]             step0_q;
  logic [Tags-1:0]             req_read_done_q;
  logic                        rsp_matched;
  logic                        req_read_done;
  logic                        late_expected;

  always_comb begin
    rsp_matched = rsp_out_q[rd_rsp_i.tag] && (rd_rsp_i.epoch == rsp_epoch_q[rd_rsp_i.tag]);
    req_read_done = ingest_ev_i.read_done && !ingest_ev_i.create &&
        (!step0_q[ingest_ev_i.tag] || ingest_ev_i.read_start);
    late_expected = rd_rsp_valid_i && rsp_matched && rd_rsp_i.error &&
        (req_read_done_q[rd_rsp_i.tag] || (req_read_done && (ingest_ev_i.tag == rd_rsp_i.tag)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_out_q       <= '0;
      step0_q         <= '0;
      req_read_done_q <= '0;
    end else begin
      if (ingest_ev_i.create) begin
        step0_q[ingest_ev_i.tag] <= 1'b1;
      end else if (ingest_ev_i.read_start) begin
        step0_q[ingest_ev_i.tag] <= 1'b0;
      end
      if (req_read_done && rsp_out_q[ingest_ev_i.tag]) begin
        req_read_done_q[ingest_ev_i.tag] <= 1'b1;
      end
      if (rd_rsp_valid_i && rsp_matched) begin
        rsp_out_q[rd_rsp_i.tag] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready_i) begin
        rsp_out_q[rd_req.tag]       <= 1'b1;
        req_read_done_q[rd_req.tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_valid && rd_req_ready_i) begin
      rsp_epoch_q[rd_req.tag] <= rd_req.epoch;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_rsp_drop : assert (events[EvRspDrop] == (rd_rsp_valid_i && !rsp_matched));
      a_rsp_late : assert (events[EvRspLate] == late_expected);
    end
  end

  // Lemmas for the induction, which tie the reference to the job contexts
  logic [Tags-1:0] ref_out_ok;
  logic [Tags-1:0] ref_step_ok;
  logic [Tags-1:0] ref_done_ok;
  logic [Tags-1:0] ref_sent_ok;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      logic load;
      logic first;
      logic incomplete;

      load       = (u_rrc.state_q[t] == JobLoad);
      first      = (u_rrc.step_q[t] == '0);
      incomplete = u_rrc.out_q[t] && !u_rrc.out_done_q[t];
      ref_out_ok[t] = (rsp_out_q[t] == u_rrc.out_q[t]) &&
          (!rsp_out_q[t] || ((rsp_epoch_q[t] == u_rrc.out_epoch_q[t]) &&
                             (req_read_done_q[t] == u_rrc.out_done_q[t])));
      ref_step_ok[t] = (!load || (step0_q[t] == first)) &&
          ((u_rrc.state_q[t] != JobWait) || !first);
      ref_done_ok[t] = !(incomplete && u_rrc.out_cur_q[t]) ||
          ((load || (u_rrc.state_q[t] == JobWait)) && !first);
      ref_sent_ok[t] = !(u_rrc.out_q[t] && ((load && !first) ||
                                            ((u_rrc.state_q[t] == JobWait) && u_rrc.sent_q[t]))) ||
          u_rrc.out_cur_q[t];
    end
  end

  // A presented request leaves the live job of its tag without a request of its own
  job_state_e port_state;
  logic       port_ok;

  assign port_state = u_rrc.state_q[rd_req.tag];
  assign port_ok = !rd_req_valid || (u_rrc.step_q[rd_req.tag] == '0) ||
      ((port_state == JobWait) && !u_rrc.sent_q[rd_req.tag]) || (port_state == JobEnd) ||
      (port_state == JobFree);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_ref_port : assert (port_ok);
      a_ref_out : assert (ref_out_ok == '1);
      a_ref_step : assert (ref_step_ok == '1);
      a_ref_done : assert (ref_done_ok == '1);
      a_ref_sent : assert (ref_sent_ok == '1);
    end
  end

  // Reachability of the cases the proof is about
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_req_sent : cover (rd_req_valid && rd_req_ready_i);
      c_req_pair : cover ($countones(u_rrc.u_queue.req_join_q) == 2);
      c_req_drop : cover (u_rrc.u_queue.req_drop && u_rrc.req_pend_q[u_rrc.req_tag]);
      c_req_three : cover (u_rrc.u_queue.u_req_fifo.fill_q == 3'(Tags - 1));
      c_req_wait :
      cover (u_rrc.u_queue.req_live_q[0] && (u_rrc.u_queue.req_wait_q[0] == 4'(Tags - 2)));
      c_so_sent : cover (so_valid && so_ready_i);
      c_so_all : cover (u_rrc.u_queue.so_join_q == '1);
      c_so_full : cover (u_rrc.u_queue.u_so_fifo.fill_q == 3'(Tags));
      c_tag_reuse : cover (ingest_ev_i.create && (u_rrc.port_out_q[ingest_ev_i.tag]));
      c_late_ended : cover (events[EvRspLate] && (u_rrc.state_q[rd_rsp_i.tag] == JobEnd));
      c_late_reuse :
      cover (events[EvRspLate] && job_live[rd_rsp_i.tag] && !u_rrc.out_cur_q[rd_rsp_i.tag] &&
             (u_rrc.state_q[rd_rsp_i.tag] != JobEnd));
    end
  end

endmodule
