// Miter of vy_rrc against an earlier revision of it, renamed to vy_rrc_old by run.sh.
module vy_rrc_equiv
  import vy_pkg::*;
#(
  parameter int unsigned Tags = NumTags
) (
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

  // Outputs of both copies, in port order
  typedef struct packed {
    logic                            timeout;
    logic [TagW-1:0]                 timeout_tag;
    logic [Tags-1:0]                 job_live;
    logic [Tags-1:0]                 job_expect;
    logic [Tags-1:0][StepW-1:0]      job_step;
    logic [Tags-1:0]                 job_abort;
    logic [Tags-1:0]                 abort_mark;
    logic [Tags-1:0]                 abort_now;
    logic                            job_release;
    logic [ProfW-1:0]                job_release_prof;
    logic [NumEvents-1:0]            events;
    logic [TagW:0]                   live_jobs;
    logic                            rd_req_valid;
    logic [$bits(rd_req_t)-1:0]      rd_req;
    logic                            rd_rsp_ready;
    logic                            so_valid;
    logic [$bits(status_only_t)-1:0] so;
  } ports_t;

  ports_t new_ports;
  ports_t old_ports;

  vy_rrc #(
    .Tags(Tags)
  ) u_new (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .ingest_ev_i       (ingest_ev_i),
    .conv_release_i    (conv_release_i),
    .conv_release_tag_i(conv_release_tag_i),
    .in_stall_i        (in_stall_i),
    .in_busy_i         (in_busy_i),
    .in_tag_i          (in_tag_i),
    .timeout_o         (new_ports.timeout),
    .timeout_tag_o     (new_ports.timeout_tag),
    .job_live_o        (new_ports.job_live),
    .job_expect_o      (new_ports.job_expect),
    .job_step_o        (new_ports.job_step),
    .job_abort_o       (new_ports.job_abort),
    .dec_start_i       (dec_start_i),
    .dec_start_tag_i   (dec_start_tag_i),
    .dec_end_valid_i   (dec_end_valid_i),
    .dec_end_i         (dec_end_i),
    .wait_release_i    (wait_release_i),
    .wait_release_tag_i(wait_release_tag_i),
    .abort_mark_o      (new_ports.abort_mark),
    .abort_now_o       (new_ports.abort_now),
    .abort_valid_i     (abort_valid_i),
    .abort_all_i       (abort_all_i),
    .abort_tag_i       (abort_tag_i),
    .job_release_o     (new_ports.job_release),
    .job_release_prof_o(new_ports.job_release_prof),
    .event_o           (new_ports.events),
    .live_jobs_o       (new_ports.live_jobs),
    .rd_req_valid_o    (new_ports.rd_req_valid),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_o          (new_ports.rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid_i),
    .rd_rsp_ready_o    (new_ports.rd_rsp_ready),
    .rd_rsp_i          (rd_rsp_i),
    .so_valid_o        (new_ports.so_valid),
    .so_ready_i        (so_ready_i),
    .so_o              (new_ports.so),
    .pkt_done_i        (pkt_done_i),
    .pkt_done_tag_i    (pkt_done_tag_i)
  );

  vy_rrc_old #(
    .Tags(Tags)
  ) u_old (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_i             (cfg_i),
    .ingest_ev_i       (ingest_ev_i),
    .conv_release_i    (conv_release_i),
    .conv_release_tag_i(conv_release_tag_i),
    .in_stall_i        (in_stall_i),
    .in_busy_i         (in_busy_i),
    .in_tag_i          (in_tag_i),
    .timeout_o         (old_ports.timeout),
    .timeout_tag_o     (old_ports.timeout_tag),
    .job_live_o        (old_ports.job_live),
    .job_expect_o      (old_ports.job_expect),
    .job_step_o        (old_ports.job_step),
    .job_abort_o       (old_ports.job_abort),
    .dec_start_i       (dec_start_i),
    .dec_start_tag_i   (dec_start_tag_i),
    .dec_end_valid_i   (dec_end_valid_i),
    .dec_end_i         (dec_end_i),
    .wait_release_i    (wait_release_i),
    .wait_release_tag_i(wait_release_tag_i),
    .abort_mark_o      (old_ports.abort_mark),
    .abort_now_o       (old_ports.abort_now),
    .abort_valid_i     (abort_valid_i),
    .abort_all_i       (abort_all_i),
    .abort_tag_i       (abort_tag_i),
    .job_release_o     (old_ports.job_release),
    .job_release_prof_o(old_ports.job_release_prof),
    .event_o           (old_ports.events),
    .live_jobs_o       (old_ports.live_jobs),
    .rd_req_valid_o    (old_ports.rd_req_valid),
    .rd_req_ready_i    (rd_req_ready_i),
    .rd_req_o          (old_ports.rd_req),
    .rd_rsp_valid_i    (rd_rsp_valid_i),
    .rd_rsp_ready_o    (old_ports.rd_rsp_ready),
    .rd_rsp_i          (rd_rsp_i),
    .so_valid_o        (old_ports.so_valid),
    .so_ready_i        (so_ready_i),
    .so_o              (old_ports.so),
    .pkt_done_i        (pkt_done_i),
    .pkt_done_tag_i    (pkt_done_tag_i)
  );

  // share_state.py makes both copies run on the new copy's registers and asserts that
  // their next states agree from the second cycle on
  (* keep *) logic first_q = 1'b1;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always @* begin
    a_ports : assert (new_ports == old_ports);
  end

endmodule
