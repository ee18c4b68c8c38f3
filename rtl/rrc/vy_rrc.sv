// Job contexts of the decoder. Each tag follows a job from creation through its reads
// and decodes until its packet has left. The events that touch a job in one cycle are
// applied in a fixed order by vy_rrc_job, one per tag. The read timers of every job
// are kept in vy_rrc_timer, and read requests and status-only completions leave
// through the queues of vy_rrc_queue.
module vy_rrc
  import vy_pkg::*;
#(
  parameter int unsigned Tags = NumTags
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input  ingest_ev_t                       ingest_ev_i,
  input  logic                             conv_release_i,
  input  logic       [TagW-1:0]            conv_release_tag_i,
  input  logic                             in_stall_i,
  input  logic                             in_busy_i,
  input  logic       [TagW-1:0]            in_tag_i,
  output logic                             timeout_o,
  output logic       [TagW-1:0]            timeout_tag_o,
  output logic       [Tags-1:0]            job_live_o,
  output logic       [Tags-1:0]            job_expect_o,
  output logic       [Tags-1:0][StepW-1:0] job_step_o,
  output logic       [Tags-1:0]            job_abort_o,

  input  logic                dec_start_i,
  input  logic     [TagW-1:0] dec_start_tag_i,
  input  logic                dec_end_valid_i,
  input  dec_end_t            dec_end_i,
  input  logic                wait_release_i,
  input  logic     [TagW-1:0] wait_release_tag_i,
  output logic     [Tags-1:0] abort_mark_o,
  output logic     [Tags-1:0] abort_now_o,

  input logic            abort_valid_i,
  input logic            abort_all_i,
  input logic [TagW-1:0] abort_tag_i,

  output logic                 job_release_o,
  output logic [    ProfW-1:0] job_release_prof_o,
  output logic [NumEvents-1:0] event_o,
  output logic [       TagW:0] live_jobs_o,

  output logic    rd_req_valid_o,
  input  logic    rd_req_ready_i,
  output rd_req_t rd_req_o,
  input  logic    rd_rsp_valid_i,
  output logic    rd_rsp_ready_o,
  input  rd_rsp_t rd_rsp_i,

  output logic                    so_valid_o,
  input  logic                    so_ready_i,
  output status_only_t            so_o,
  input  logic                    pkt_done_i,
  input  logic         [TagW-1:0] pkt_done_tag_i
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also holds rd_rsp_ready_o low and disables assertions

  localparam int unsigned TimerW = 32;
  localparam int unsigned LiveW = TagW + 1;

  // Job contexts
  job_state_e [ Tags-1:0]             state_q;
  job_state_e [ Tags-1:0]             state_d;
  logic       [ Tags-1:0][ StepW-1:0] step_q;
  logic       [ Tags-1:0][ StepW-1:0] step_d;
  logic       [ Tags-1:0][ StepW-1:0] last_q;
  logic       [ Tags-1:0][ StepW-1:0] last_d;
  logic       [ Tags-1:0][ ProfW-1:0] prof_q;
  logic       [ Tags-1:0][ ProfW-1:0] prof_d;
  logic       [ Tags-1:0]             mark_q;
  logic       [ Tags-1:0]             mark_d;
  outcome_e   [ Tags-1:0]             outcome_q;
  outcome_e   [ Tags-1:0]             outcome_d;
  logic       [ Tags-1:0]             req_pend_q;
  logic       [ Tags-1:0]             req_pend_d;
  logic       [ Tags-1:0]             sent_q;
  logic       [ Tags-1:0]             sent_d;

  // Outstanding requests, kept past the end of their job
  logic       [ Tags-1:0]             out_q;
  logic       [ Tags-1:0]             out_d;
  logic       [ Tags-1:0][EpochW-1:0] out_epoch_q;
  logic       [ Tags-1:0][EpochW-1:0] out_epoch_d;
  logic       [ Tags-1:0]             out_cur_q;
  logic       [ Tags-1:0]             out_cur_d;
  logic       [ Tags-1:0]             out_done_q;
  logic       [ Tags-1:0]             out_done_d;

  // Request at the port still belongs to a live read of its job
  logic                               req_cur_q;
  logic                               req_cur_d;
  logic       [LiveW-1:0]             live_q;
  logic       [LiveW-1:0]             live_d;

  // Response classification
  logic                               rsp_match;
  logic                               rsp_close;
  logic                               rsp_err;

  assign rd_rsp_ready_o = rst_ni;
  assign rsp_match = out_q[rd_rsp_i.tag] && (rd_rsp_i.epoch == out_epoch_q[rd_rsp_i.tag]);
  assign rsp_close = rd_rsp_valid_i && rsp_match;
  assign rsp_err = rsp_close && rd_rsp_i.error;

  // Timers
  logic [Tags-1:0]             restart;
  logic [Tags-1:0]             reading;
  logic [Tags-1:0][TimerW-1:0] read_timer;
  logic [Tags-1:0][TimerW-1:0] wait_timer;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      reading[t] = (state_q[t] == JobWait) || (state_q[t] == JobLoad);
    end
  end

  vy_rrc_timer #(
    .Tags  (Tags),
    .TimerW(TimerW)
  ) u_timer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .restart_i   (restart),
    .reading_i   (reading),
    .in_stall_i  (in_stall_i),
    .in_busy_i   (in_busy_i),
    .in_tag_i    (in_tag_i),
    .read_timer_o(read_timer),
    .wait_timer_o(wait_timer)
  );

  // Timer expiry, one job per cycle and none while an error response needs the abandon port.
  // The limits are compared here rather than in vy_rrc_timer, so that synthesis can merge
  // the compare into the choice of the job, which is on the path from cfg_i to the outputs.
  logic [Tags-1:0] expired;
  logic [Tags-1:0] expire_first;
  logic [Tags-1:0] expire_hit;
  logic            expire_valid;
  logic [TagW-1:0] expire_tag;

  // A job with an abort mark only waits for the discard of its loading read, so it
  // takes no turn from the cycle after the mark and cannot hold back another job's expiry
  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      expired[t] = reading[t] && !mark_q[t] &&
          (((cfg_i.wait_limit != '0) && (wait_timer[t] >= cfg_i.wait_limit)) ||
           ((step_q[t] != '0) && (cfg_i.read_timeout != '0) &&
            (read_timer[t] >= cfg_i.read_timeout)));
    end
    expire_valid = 1'b0;
    expire_tag   = '0;
    expire_first = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (expired[t] && !expire_valid) begin
        expire_valid    = 1'b1;
        expire_tag      = TagW'(t);
        expire_first[t] = 1'b1;
      end
    end
    if (rsp_err) begin
      expire_valid = 1'b0;
    end
    expire_hit = expire_valid ? expire_first : '0;
  end

  // Request and status-only queues
  logic [ Tags-1:0] job_end;
  logic [StepW-1:0] req_step;
  logic             req_load;
  logic [ TagW-1:0] req_tag;

  vy_rrc_queue #(
    .Tags(Tags)
  ) u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .epoch_i       (cfg_i.epoch),
    .ofs_step1_i   (cfg_i.ofs_step1),
    .ofs_step2_i   (cfg_i.ofs_step2),
    .job_end_i     (job_end),
    .req_pend_i    (req_pend_d),
    .req_out_i     (out_d),
    .req_step_i    (req_step),
    .step_i        (step_q),
    .outcome_i     (outcome_q),
    .profile_i     (prof_q),
    .req_load_o    (req_load),
    .req_tag_o     (req_tag),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req_o),
    .so_valid_o    (so_valid_o),
    .so_ready_i    (so_ready_i),
    .so_o          (so_o)
  );

  // Events by tag. Each event tag is decoded once here, where synthesis can buffer it,
  // because a net into the kept job instances is not buffered and the end decision
  // alone would drive every instance's compare.
  logic [Tags-1:0] ingest_hit;
  logic [Tags-1:0] conv_release_hit;
  logic [Tags-1:0] wait_release_hit;
  logic [Tags-1:0] dec_start_hit;
  logic [Tags-1:0] abort_hit;
  logic [Tags-1:0] dec_end_hit;
  logic [Tags-1:0] rsp_err_hit;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      ingest_hit[t]       = (ingest_ev_i.tag == TagW'(t));
      conv_release_hit[t] = conv_release_i && (conv_release_tag_i == TagW'(t));
      wait_release_hit[t] = wait_release_i && (wait_release_tag_i == TagW'(t));
      dec_start_hit[t]    = dec_start_i && (dec_start_tag_i == TagW'(t));
      abort_hit[t]        = abort_valid_i && (abort_all_i || (abort_tag_i == TagW'(t)));
      dec_end_hit[t]      = dec_end_valid_i && (dec_end_i.tag == TagW'(t));
      rsp_err_hit[t]      = rsp_err && (rd_rsp_i.tag == TagW'(t));
    end
  end

  // Events of every job. Synthesis assumes that every input arrives at the clock edge,
  // and in flat logic it put the wait release and the end decision, which arrive at
  // 60 % of the period, behind the long paths from the timers and the FIFO heads. Each
  // instance keeps its hierarchy, so that a late input passes only its few levels.
  job_state_e [Tags-1:0] job_state;
  logic       [Tags-1:0] job_ended;
  outcome_e   [Tags-1:0] job_outcome;
  logic       [Tags-1:0] job_create;
  logic       [Tags-1:0] job_retry;
  logic       [Tags-1:0] job_mark;
  logic       [Tags-1:0] job_read_done;
  logic       [Tags-1:0] job_loading;
  logic       [Tags-1:0] job_timeout;

  for (genvar t = 0; t < Tags; t++) begin : g_job
    (* keep_hierarchy *)
    vy_rrc_job u_job (
      .state_i           (state_q[t]),
      .mark_i            (mark_q[t]),
      .out_i             (out_q[t]),
      .out_cur_i         (out_cur_q[t]),
      .out_done_i        (out_done_q[t]),
      .ingest_ev_i       (ingest_ev_i),
      .ingest_hit_i      (ingest_hit[t]),
      .conv_release_hit_i(conv_release_hit[t]),
      .wait_release_hit_i(wait_release_hit[t]),
      .dec_start_hit_i   (dec_start_hit[t]),
      .abort_hit_i       (abort_hit[t]),
      .dec_end_hit_i     (dec_end_hit[t]),
      .dec_end_emit_i    (dec_end_i.emit),
      .dec_end_aborted_i (dec_end_i.aborted),
      .rsp_err_hit_i     (rsp_err_hit[t]),
      .expire_i          (expire_hit[t]),
      .state_o           (job_state[t]),
      .ended_o           (job_ended[t]),
      .outcome_o         (job_outcome[t]),
      .create_o          (job_create[t]),
      .retry_o           (job_retry[t]),
      .mark_o            (job_mark[t]),
      .read_done_o       (job_read_done[t]),
      .loading_o         (job_loading[t]),
      .timeout_o         (job_timeout[t])
    );
  end

  // Job contexts after the events, then the request handshake and the packet done
  always_comb begin
    state_d     = state_q;
    step_d      = step_q;
    last_d      = last_q;
    prof_d      = prof_q;
    mark_d      = mark_q;
    outcome_d   = outcome_q;
    req_pend_d  = req_pend_q;
    job_end     = job_ended;
    sent_d      = sent_q;
    restart     = job_create | job_retry;
    out_d       = out_q;
    out_epoch_d = out_epoch_q;
    out_cur_d   = out_cur_q;
    out_done_d  = out_done_q;

    for (int unsigned t = 0; t < Tags; t++) begin
      state_d[t] = job_state[t];
      mark_d[t]  = job_mark[t];
      if (job_create[t]) begin
        step_d[t] = '0;
        last_d[t] = ingest_ev_i.last_step;
        prof_d[t] = ingest_ev_i.profile;
      end
      if (job_read_done[t]) begin
        out_done_d[t] = 1'b1;
      end
      if (job_retry[t]) begin
        step_d[t]     = step_q[t] + 1'b1;
        req_pend_d[t] = 1'b1;
        sent_d[t]     = 1'b0;
      end
      if (rsp_close && (rd_rsp_i.tag == TagW'(t))) begin
        out_d[t] = 1'b0;
      end
      if (job_ended[t]) begin
        outcome_d[t]  = job_outcome[t];
        req_pend_d[t] = 1'b0;
        sent_d[t]     = 1'b0;
        out_cur_d[t]  = 1'b0;
      end

      // Request accepted by the channel controller. A request stays current unless its
      // job ended in this cycle, and then its state is no longer JobWait.
      if (rd_req_valid_o && rd_req_ready_i && (rd_req_o.tag == TagW'(t))) begin
        out_d[t]       = 1'b1;
        out_epoch_d[t] = rd_req_o.epoch;
        out_cur_d[t]   = req_cur_q && (job_state[t] == JobWait);
        out_done_d[t]  = 1'b0;
        sent_d[t]      = req_cur_q && (job_state[t] == JobWait);
      end
      if (req_load && (req_tag == TagW'(t))) begin
        req_pend_d[t] = 1'b0;
      end

      // Packet left, the tag is free again. A packet ends only a job that ended in an
      // earlier cycle (a_pkt_done_end), so the registered state is tested and the
      // release port does not wait for the end decisions of this cycle
      if (pkt_done_i && (pkt_done_tag_i == TagW'(t)) && (state_q[t] == JobEnd)) begin
        state_d[t] = JobFree;
        mark_d[t]  = 1'b0;
      end
    end
  end

  // Released tag
  assign job_release_o      = pkt_done_i && (state_q[pkt_done_tag_i] == JobEnd);
  assign job_release_prof_o = job_release_o ? prof_q[pkt_done_tag_i] : '0;
  assign live_d             = live_q + LiveW'(ingest_ev_i.create) - LiveW'(job_release_o);

  // Single jobs on the abort chain and at the request port. Each of these outputs
  // depends on one job, so we evaluate the events once more for that tag rather than
  // select among the 32 jobs after the late inputs.

  // Expiring job without a wait release or an end decision, and with a retry. Its tag
  // comes late out of the timer compare, so these two stay in the flat logic and only
  // the choice between them takes the late inputs.
  job_state_e expire_state;
  logic       expire_mark;
  logic       expire_out;
  logic       expire_out_cur;
  logic       expire_out_done;

  // Context picked by the one-hot choice, which comes ahead of the encoded tag
  always_comb begin
    expire_state    = JobFree;
    expire_mark     = 1'b0;
    expire_out      = 1'b0;
    expire_out_cur  = 1'b0;
    expire_out_done = 1'b0;
    for (int unsigned t = 0; t < Tags; t++) begin
      expire_state    = job_state_e'(expire_state | ({3{expire_first[t]}} & state_q[t]));
      expire_mark     = expire_mark || (expire_first[t] && mark_q[t]);
      expire_out      = expire_out || (expire_first[t] && out_q[t]);
      expire_out_cur  = expire_out_cur || (expire_first[t] && out_cur_q[t]);
      expire_out_done = expire_out_done || (expire_first[t] && out_done_q[t]);
    end
  end

  // Events of that job, by the encoded tag. A pick with the one-hot choice would put
  // the page events, which arrive at half the period, behind a 32-way select.
  logic expire_ingest_hit;
  logic expire_conv_release_hit;
  logic expire_dec_start_hit;
  logic expire_abort_hit;
  logic expire_rsp_err_hit;

  always_comb begin
    expire_ingest_hit       = (ingest_ev_i.tag == expire_tag);
    expire_conv_release_hit = conv_release_i && (conv_release_tag_i == expire_tag);
    expire_dec_start_hit    = dec_start_i && (dec_start_tag_i == expire_tag);
    expire_abort_hit        = abort_valid_i && (abort_all_i || (abort_tag_i == expire_tag));
    expire_rsp_err_hit      = rsp_err && (rd_rsp_i.tag == expire_tag);
  end

  job_state_e plain_state;
  logic       plain_ended;
  outcome_e   plain_outcome;
  logic       plain_create;
  logic       plain_retry;
  logic       plain_mark;
  logic       plain_read_done;
  logic       plain_loading;
  logic       plain_timeout;
  job_state_e retry_state;
  logic       retry_ended;
  outcome_e   retry_outcome;
  logic       retry_create;
  logic       retry_retry;
  logic       retry_mark;
  logic       retry_read_done;
  logic       retry_loading;
  logic       retry_timeout;
  logic       timeout_event;

  vy_rrc_job u_expire_plain (
    .state_i           (expire_state),
    .mark_i            (expire_mark),
    .out_i             (expire_out),
    .out_cur_i         (expire_out_cur),
    .out_done_i        (expire_out_done),
    .ingest_ev_i       (ingest_ev_i),
    .ingest_hit_i      (expire_ingest_hit),
    .conv_release_hit_i(expire_conv_release_hit),
    .wait_release_hit_i(1'b0),
    .dec_start_hit_i   (expire_dec_start_hit),
    .abort_hit_i       (expire_abort_hit),
    .dec_end_hit_i     (1'b0),
    .dec_end_emit_i    (1'b0),
    .dec_end_aborted_i (1'b0),
    .rsp_err_hit_i     (expire_rsp_err_hit),
    .expire_i          (expire_valid),
    .state_o           (plain_state),
    .ended_o           (plain_ended),
    .outcome_o         (plain_outcome),
    .create_o          (plain_create),
    .retry_o           (plain_retry),
    .mark_o            (plain_mark),
    .read_done_o       (plain_read_done),
    .loading_o         (plain_loading),
    .timeout_o         (plain_timeout)
  );

  vy_rrc_job u_expire_retry (
    .state_i           (expire_state),
    .mark_i            (expire_mark),
    .out_i             (expire_out),
    .out_cur_i         (expire_out_cur),
    .out_done_i        (expire_out_done),
    .ingest_ev_i       (ingest_ev_i),
    .ingest_hit_i      (expire_ingest_hit),
    .conv_release_hit_i(expire_conv_release_hit),
    .wait_release_hit_i(1'b0),
    .dec_start_hit_i   (expire_dec_start_hit),
    .abort_hit_i       (expire_abort_hit),
    .dec_end_hit_i     (1'b1),
    .dec_end_emit_i    (1'b0),
    .dec_end_aborted_i (1'b0),
    .rsp_err_hit_i     (expire_rsp_err_hit),
    .expire_i          (expire_valid),
    .state_o           (retry_state),
    .ended_o           (retry_ended),
    .outcome_o         (retry_outcome),
    .create_o          (retry_create),
    .retry_o           (retry_retry),
    .mark_o            (retry_mark),
    .read_done_o       (retry_read_done),
    .loading_o         (retry_loading),
    .timeout_o         (retry_timeout)
  );

  (* keep_hierarchy *)
  vy_rrc_expire u_expire (
    .expire_tag_i      (expire_tag),
    .plain_i           (plain_timeout),
    .retry_i           (retry_timeout),
    .wait_release_i    (wait_release_i),
    .wait_release_tag_i(wait_release_tag_i),
    .dec_end_valid_i   (dec_end_valid_i),
    .dec_end_tag_i     (dec_end_i.tag),
    .dec_end_emit_i    (dec_end_i.emit),
    .dec_end_aborted_i (dec_end_i.aborted),
    .timeout_o         (timeout_event)
  );

  // Job of the read response. Only its loading, read-done and mark bits are used, and
  // none of them depends on the wait release, the decode start or the end decision, so
  // those are tied off. That keeps them structurally off the abandon port, where
  // synthesis sharing logic inside the kept instance had made a path to timeout_tag_o.
  job_state_e rsp_state;
  logic       rsp_ended;
  outcome_e   rsp_outcome;
  logic       rsp_create;
  logic       rsp_retry;
  logic       rsp_mark;
  logic       rsp_read_done;
  logic       rsp_loading;
  logic       rsp_timeout;

  (* keep_hierarchy *)
  vy_rrc_job u_rsp (
    .state_i           (state_q[rd_rsp_i.tag]),
    .mark_i            (mark_q[rd_rsp_i.tag]),
    .out_i             (out_q[rd_rsp_i.tag]),
    .out_cur_i         (out_cur_q[rd_rsp_i.tag]),
    .out_done_i        (out_done_q[rd_rsp_i.tag]),
    .ingest_ev_i       (ingest_ev_i),
    .ingest_hit_i      (ingest_ev_i.tag == rd_rsp_i.tag),
    .conv_release_hit_i(conv_release_i && (conv_release_tag_i == rd_rsp_i.tag)),
    .wait_release_hit_i(1'b0),
    .dec_start_hit_i   (1'b0),
    .abort_hit_i       (abort_valid_i && (abort_all_i || (abort_tag_i == rd_rsp_i.tag))),
    .dec_end_hit_i     (1'b0),
    .dec_end_emit_i    (1'b0),
    .dec_end_aborted_i (1'b0),
    .rsp_err_hit_i     (1'b0),
    .expire_i          (1'b0),
    .state_o           (rsp_state),
    .ended_o           (rsp_ended),
    .outcome_o         (rsp_outcome),
    .create_o          (rsp_create),
    .retry_o           (rsp_retry),
    .mark_o            (rsp_mark),
    .read_done_o       (rsp_read_done),
    .loading_o         (rsp_loading),
    .timeout_o         (rsp_timeout)
  );

  // Requests at the head of the FIFO and at the port
  job_state_e head_state;
  logic       head_ended;
  outcome_e   head_outcome;
  logic       head_create;
  logic       head_retry;
  logic       head_mark;
  logic       head_read_done;
  logic       head_loading;
  logic       head_timeout;
  job_state_e port_state;
  logic       port_ended;
  outcome_e   port_outcome;
  logic       port_create;
  logic       port_retry;
  logic       port_mark;
  logic       port_read_done;
  logic       port_loading;
  logic       port_timeout;

  // Events matched against the two request tags
  typedef struct packed {
    logic ingest;
    logic conv_release;
    logic wait_release;
    logic dec_start;
    logic abort_job;
    logic dec_end;
    logic rsp_err;
  } hit_t;

  hit_t head_hit;
  hit_t port_hit;

  always_comb begin
    head_hit.ingest       = (ingest_ev_i.tag == req_tag);
    head_hit.conv_release = conv_release_i && (conv_release_tag_i == req_tag);
    head_hit.wait_release = wait_release_i && (wait_release_tag_i == req_tag);
    head_hit.dec_start    = dec_start_i && (dec_start_tag_i == req_tag);
    head_hit.abort_job    = abort_valid_i && (abort_all_i || (abort_tag_i == req_tag));
    head_hit.dec_end      = dec_end_valid_i && (dec_end_i.tag == req_tag);
    head_hit.rsp_err      = rsp_err && (rd_rsp_i.tag == req_tag);

    port_hit.ingest       = (ingest_ev_i.tag == rd_req_o.tag);
    port_hit.conv_release = conv_release_i && (conv_release_tag_i == rd_req_o.tag);
    port_hit.wait_release = wait_release_i && (wait_release_tag_i == rd_req_o.tag);
    port_hit.dec_start    = dec_start_i && (dec_start_tag_i == rd_req_o.tag);
    port_hit.abort_job    = abort_valid_i && (abort_all_i || (abort_tag_i == rd_req_o.tag));
    port_hit.dec_end      = dec_end_valid_i && (dec_end_i.tag == rd_req_o.tag);
    port_hit.rsp_err      = rsp_err && (rd_rsp_i.tag == rd_req_o.tag);
  end

  (* keep_hierarchy *)
  vy_rrc_job u_head (
    .state_i           (state_q[req_tag]),
    .mark_i            (mark_q[req_tag]),
    .out_i             (out_q[req_tag]),
    .out_cur_i         (out_cur_q[req_tag]),
    .out_done_i        (out_done_q[req_tag]),
    .ingest_ev_i       (ingest_ev_i),
    .ingest_hit_i      (head_hit.ingest),
    .conv_release_hit_i(head_hit.conv_release),
    .wait_release_hit_i(head_hit.wait_release),
    .dec_start_hit_i   (head_hit.dec_start),
    .abort_hit_i       (head_hit.abort_job),
    .dec_end_hit_i     (head_hit.dec_end),
    .dec_end_emit_i    (dec_end_i.emit),
    .dec_end_aborted_i (dec_end_i.aborted),
    .rsp_err_hit_i     (head_hit.rsp_err),
    .expire_i          (expire_valid && expire_first[req_tag]),
    .state_o           (head_state),
    .ended_o           (head_ended),
    .outcome_o         (head_outcome),
    .create_o          (head_create),
    .retry_o           (head_retry),
    .mark_o            (head_mark),
    .read_done_o       (head_read_done),
    .loading_o         (head_loading),
    .timeout_o         (head_timeout)
  );

  (* keep_hierarchy *)
  vy_rrc_job u_port (
    .state_i           (state_q[rd_req_o.tag]),
    .mark_i            (mark_q[rd_req_o.tag]),
    .out_i             (out_q[rd_req_o.tag]),
    .out_cur_i         (out_cur_q[rd_req_o.tag]),
    .out_done_i        (out_done_q[rd_req_o.tag]),
    .ingest_ev_i       (ingest_ev_i),
    .ingest_hit_i      (port_hit.ingest),
    .conv_release_hit_i(port_hit.conv_release),
    .wait_release_hit_i(port_hit.wait_release),
    .dec_start_hit_i   (port_hit.dec_start),
    .abort_hit_i       (port_hit.abort_job),
    .dec_end_hit_i     (port_hit.dec_end),
    .dec_end_emit_i    (dec_end_i.emit),
    .dec_end_aborted_i (dec_end_i.aborted),
    .rsp_err_hit_i     (port_hit.rsp_err),
    .expire_i          (expire_valid && expire_first[rd_req_o.tag]),
    .state_o           (port_state),
    .ended_o           (port_ended),
    .outcome_o         (port_outcome),
    .create_o          (port_create),
    .retry_o           (port_retry),
    .mark_o            (port_mark),
    .read_done_o       (port_read_done),
    .loading_o         (port_loading),
    .timeout_o         (port_timeout)
  );

  always_comb begin
    req_step = head_create ? '0 : step_q[req_tag];
    if (head_retry) begin
      req_step = step_q[req_tag] + 1'b1;
    end
    if (req_load) begin
      req_cur_d = (head_state == JobWait);
    end else begin
      req_cur_d = req_cur_q && !(rd_req_valid_o && port_ended);
    end
  end

  // Abandon port and events. The timers are held while an error response needs the
  // abandon port, so at most one of the two jobs is abandoned.
  logic rsp_done;
  logic rsp_late;
  logic abandon_rsp;
  logic abandon_expire;

  // An error response counts as late when the outstanding request's own read is
  // complete, also once its job has ended. A loading read marked up to this cycle is
  // left to the discard that the mark starts, so neither its error response nor its
  // expiry abandons it.
  always_comb begin
    rsp_done       = out_done_q[rd_rsp_i.tag] || rsp_read_done;
    rsp_late       = rsp_err && rsp_done;
    abandon_rsp    = rsp_loading && rsp_err && out_cur_q[rd_rsp_i.tag] && !rsp_done && !rsp_mark;
    abandon_expire = plain_loading && expire_valid && !expire_abort_hit;
    timeout_o      = abandon_rsp || abandon_expire;
    timeout_tag_o  = timeout_o ? (rsp_err ? rd_rsp_i.tag : expire_tag) : '0;
  end

  // Only the job contexts use the outcome of every job, and each picked job gives only
  // what its output needs
  logic unused_job;
  assign unused_job = ^{
    job_loading,
    job_timeout,
    plain_state, plain_ended, plain_outcome, plain_create, plain_retry, plain_mark,
    plain_read_done,
    retry_state, retry_ended, retry_outcome, retry_create, retry_retry, retry_mark,
    retry_read_done, retry_loading,
    rsp_state, rsp_ended, rsp_outcome, rsp_create, rsp_retry, rsp_timeout,
    head_ended, head_outcome, head_mark, head_read_done, head_loading, head_timeout,
    port_state, port_outcome, port_create, port_retry, port_mark, port_read_done,
    port_loading, port_timeout
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {Tags{JobFree}};
      mark_q     <= '0;
      req_pend_q <= '0;
      sent_q     <= '0;
      out_q      <= '0;
      out_cur_q  <= '0;
      out_done_q <= '0;
      req_cur_q  <= 1'b0;
      live_q     <= '0;
    end else begin
      state_q    <= state_d;
      mark_q     <= mark_d;
      req_pend_q <= req_pend_d;
      sent_q     <= sent_d;
      out_q      <= out_d;
      out_cur_q  <= out_cur_d;
      out_done_q <= out_done_d;
      req_cur_q  <= req_cur_d;
      live_q     <= live_d;
    end
  end

  // Context payload, only meaningful while the state says so
  always_ff @(posedge clk_i) begin
    step_q      <= step_d;
    last_q      <= last_d;
    prof_q      <= prof_d;
    outcome_q   <= outcome_d;
    out_epoch_q <= out_epoch_d;
  end

  // Outputs
  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      job_live_o[t]   = (state_q[t] != JobFree);
      job_expect_o[t] = (state_q[t] == JobWait) && sent_q[t];
    end
  end

  assign job_step_o   = step_q;
  assign job_abort_o  = mark_q;
  assign abort_mark_o = mark_q;

  // Marks as the end decision sees them, with an abort that arrives in its cycle
  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      abort_now_o[t] = mark_q[t] || abort_hit[t];
    end
  end
  assign live_jobs_o = live_q;

  always_comb begin
    event_o               = '0;
    event_o[EvRspDrop]    = rd_rsp_valid_i && !rsp_match;
    event_o[EvRspLate]    = rsp_late;
    event_o[EvJobTimeout] = timeout_event;
  end

  // Only the timers, epoch and offsets of the configuration are used here
  logic unused_inputs;
  assign unused_inputs = ^{
    ingest_ev_i.drop,
    ingest_ev_i.proto_err,
    dec_end_i.step,
    dec_end_i.profile,
    dec_end_i.iterations,
    dec_end_i.rows,
    dec_end_i.dpar,
    dec_end_i.success,
    cfg_i
  };

  // Job protocol
  `VY_ASSERT(a_create_free, ingest_ev_i.create |-> state_q[ingest_ev_i.tag] == JobFree)
  `VY_ASSERT(a_read_start_wait,
             ingest_ev_i.read_start && !ingest_ev_i.create |-> state_q[ingest_ev_i.tag] == JobWait)
  `VY_ASSERT(a_read_done_load, ingest_ev_i.read_done |-> state_q[ingest_ev_i.tag] == JobLoad)
  `VY_ASSERT(a_dec_start_held, dec_start_i |-> state_q[dec_start_tag_i] == JobHeld)
  `VY_ASSERT(a_dec_end_decode, dec_end_valid_i |-> state_q[dec_end_i.tag] == JobDecode)
  `VY_ASSERT(a_pkt_done_end, pkt_done_i |-> state_q[pkt_done_tag_i] == JobEnd)
  job_state_e conv_release_state;
  assign conv_release_state = state_q[conv_release_tag_i];
  `VY_ASSERT(a_conv_release_held,
             conv_release_i |-> conv_release_state == JobLoad || conv_release_state == JobHeld)
  `VY_ASSERT(a_wait_release_held, wait_release_i |-> state_q[wait_release_tag_i] == JobHeld)
  `VY_ASSERT(
      a_retry_below_last,
      dec_end_valid_i && !dec_end_i.emit && !dec_end_i.aborted |-> step_q[dec_end_i.tag] < last_q[dec_end_i.tag])
  `VY_ASSERT(a_req_step, rd_req_valid_o |-> rd_req_o.step != '0)

  // Request at the port
  `VY_PROVE(a_req_port_tag, !rd_req_valid_o || ((32'(rd_req_o.tag) < Tags) && !out_q[rd_req_o.tag]))
  `VY_PROVE(
      a_req_port_cur,
      !(rd_req_valid_o && req_cur_q) || ((state_q[rd_req_o.tag] == JobWait) && !req_pend_q[rd_req_o.tag] && !sent_q[rd_req_o.tag] && (rd_req_o.step == step_q[rd_req_o.tag])))

`ifndef SYNTHESIS
  // The jobs picked for the abort chain and the request port agree with their contexts
  logic pick_ok;

  assign pick_ok = (timeout_event == (|job_timeout)) &&
      (!rsp_err || ((rsp_loading == job_loading[rd_rsp_i.tag]) &&
                    (rsp_read_done == job_read_done[rd_rsp_i.tag]))) &&
      (!req_load || ((head_state == job_state[req_tag]) && (req_step == step_d[req_tag]))) &&
      (!rd_req_valid_o || (port_ended == job_ended[rd_req_o.tag]));

  `VY_PROVE(a_pick, pick_ok)

  // Queue state
  logic [Tags-1:0] req_live_q;
  logic [Tags-1:0] req_join_q;
  logic [Tags-1:0] req_in_q;
  logic [Tags-1:0] so_join_q;
  logic [Tags-1:0] so_in_q;

  assign req_live_q = u_queue.req_live_q;
  assign req_join_q = u_queue.req_join_q;
  assign req_in_q   = u_queue.req_in_q;
  assign so_join_q  = u_queue.so_join_q;
  assign so_in_q    = u_queue.so_in_q;

  // The top-level cover points read the request FIFO here, so we keep its name
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_fifo_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign req_fifo_valid = u_queue.req_fifo_valid;

  // Request queue state of every tag
  logic [Tags-1:0] req_waiting;
  logic [Tags-1:0] req_queue_ok;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      req_waiting[t] = req_pend_q[t] && !out_q[t] && !(rd_req_valid_o && (rd_req_o.tag == TagW'(t)));
      req_queue_ok[t] = (!req_live_q[t] || (req_waiting[t] && (req_join_q[t] != req_in_q[t]))) &&
          (!req_pend_q[t] || ((state_q[t] == JobWait) && !sent_q[t])) &&
          (!req_waiting[t] || req_in_q[t] || req_live_q[t]) &&
          (!req_join_q[t] || req_live_q[t] || !req_pend_q[t]);
    end
  end

  // A live request can be sent, a request that can be sent is queued unless a
  // cancelled one of its tag is still in the FIFO
  `VY_PROVE(a_req_queue, req_queue_ok == '1)

  // Outstanding requests as seen at the ports
  logic [Tags-1:0]             port_out_q;
  logic [Tags-1:0][EpochW-1:0] port_epoch_q;
  logic [Tags-1:0]             port_out_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_out_q <= '0;
    end else begin
      if (rd_rsp_valid_i && port_out_q[rd_rsp_i.tag] &&
          (rd_rsp_i.epoch == port_epoch_q[rd_rsp_i.tag])) begin
        port_out_q[rd_rsp_i.tag] <= 1'b0;
      end
      if (rd_req_valid_o && rd_req_ready_i) begin
        port_out_q[rd_req_o.tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_valid_o && rd_req_ready_i) begin
      port_epoch_q[rd_req_o.tag] <= rd_req_o.epoch;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      port_out_ok[t] = (port_out_q[t] == out_q[t]) &&
          (!port_out_q[t] || (port_epoch_q[t] == out_epoch_q[t]));
    end
  end

  // At most one outstanding request per tag
  `VY_PROVE(a_one_outstanding, !rd_req_valid_o || !port_out_q[rd_req_o.tag])
  `VY_PROVE(a_out_ports, port_out_ok == '1)

  // Job lifecycle as seen at the ports: a tag is live from its creation until its
  // status beat is accepted, and its job ends exactly once in between, either with a
  // decode packet or with one status-only completion
  typedef enum logic [2:0] {
    HolderNone,
    HolderInput,
    HolderReady,
    HolderCore,
    HolderOutput
  } holder_e;

  logic    [Tags-1:0] port_live_q;
  logic    [Tags-1:0] port_emit_q;
  logic    [Tags-1:0] port_status_q;
  logic    [Tags-1:0] port_so_q;
  holder_e [Tags-1:0] holder_q;
  holder_e [Tags-1:0] holder_d;
  holder_e [Tags-1:0] holder_input;
  logic    [Tags-1:0] end_ok;
  logic    [Tags-1:0] status_ok;
  logic    [Tags-1:0] holder_ok;

  // Holder of the data of every job, from the events at the ports
  always_comb begin
    holder_d = holder_q;
    for (int unsigned t = 0; t < Tags; t++) begin
      if (ingest_ev_i.tag == TagW'(t)) begin
        if (ingest_ev_i.create) begin
          holder_d[t] = (ingest_ev_i.bad_profile || ingest_ev_i.input_error) ? HolderNone :
              HolderInput;
        end else if (ingest_ev_i.input_error) begin
          holder_d[t] = HolderNone;
        end else begin
          if (ingest_ev_i.read_start) begin
            holder_d[t] = HolderInput;
          end
          if (ingest_ev_i.read_done) begin
            holder_d[t] = HolderReady;
          end
        end
      end
      holder_input[t] = holder_d[t];
      if ((conv_release_i && (conv_release_tag_i == TagW'(t))) ||
          (wait_release_i && (wait_release_tag_i == TagW'(t))) ||
          (timeout_o && (timeout_tag_o == TagW'(t)))) begin
        holder_d[t] = HolderNone;
      end
      if (dec_start_i && (dec_start_tag_i == TagW'(t))) begin
        holder_d[t] = HolderCore;
      end
      if (dec_end_valid_i && (dec_end_i.tag == TagW'(t))) begin
        holder_d[t] = dec_end_i.emit ? HolderOutput : HolderNone;
      end
      if (pkt_done_i && (pkt_done_tag_i == TagW'(t))) begin
        holder_d[t] = HolderNone;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_live_q   <= '0;
      port_emit_q   <= '0;
      port_status_q <= '0;
      port_so_q     <= '0;
      holder_q      <= {Tags{HolderNone}};
    end else begin
      holder_q <= holder_d;
      for (int unsigned t = 0; t < Tags; t++) begin
        if (ingest_ev_i.create && (ingest_ev_i.tag == TagW'(t))) begin
          port_live_q[t] <= 1'b1;
        end
        if (job_end[t]) begin
          port_status_q[t] <= 1'b1;
        end
        if (dec_end_valid_i && dec_end_i.emit && (dec_end_i.tag == TagW'(t))) begin
          port_emit_q[t] <= 1'b1;
        end
        if (so_valid_o && so_ready_i && (so_o.tag == TagW'(t))) begin
          port_so_q[t] <= 1'b1;
        end
        if (pkt_done_i && (pkt_done_tag_i == TagW'(t))) begin
          port_live_q[t]   <= 1'b0;
          port_emit_q[t]   <= 1'b0;
          port_status_q[t] <= 1'b0;
          port_so_q[t]     <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      logic    creating;
      logic    ended;
      int      stages;
      holder_e expected;

      creating = ingest_ev_i.create && (ingest_ev_i.tag == TagW'(t));
      ended = port_emit_q[t] || port_status_q[t];
      stages   = int'(so_join_q[t]) + int'(so_in_q[t]) + int'(so_valid_o && (so_o.tag == TagW'(t))) +
          int'(port_so_q[t]);
      unique case (state_q[t])
        JobLoad:   expected = HolderInput;
        JobHeld:   expected = HolderReady;
        JobDecode: expected = HolderCore;
        JobEnd:    expected = port_emit_q[t] ? HolderOutput : HolderNone;
        default:   expected = HolderNone;
      endcase

      end_ok[t] = ((state_q[t] == JobEnd) == ended) && !(port_emit_q[t] && port_status_q[t]) &&
          (!job_end[t] || ((port_live_q[t] || creating) && !ended));
      status_ok[t] = (stages == int'(port_status_q[t]));
      holder_ok[t] = (holder_q[t] == expected) && (!job_end[t] || (holder_d[t] == HolderNone)) &&
          (!(timeout_o && (timeout_tag_o == TagW'(t))) || (holder_input[t] == HolderInput));
    end
  end

  // A tag is free exactly once its status beat has been accepted, a job ends once
  // and has one status-only completion or one decode packet, and its data has one
  // holder until then. A job never ends with its data still held.
  `VY_PROVE(a_tag_free, job_live_o == port_live_q)
  `VY_PROVE(a_end_once, end_ok == '1)
  `VY_PROVE(a_status_once, status_ok == '1)
  `VY_PROVE(a_one_holder, holder_ok == '1)
`endif

endmodule
