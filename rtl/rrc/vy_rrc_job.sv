// Events of one job in one cycle, applied in a fixed order: creation, input side,
// release by the holders, wait release, decode start, abort, end decision, read
// response and timer. vy_rrc keeps one per tag for the job contexts, and more for the
// single tags behind its abort-chain outputs and its request port. vy_rrc matches the
// event tags against the job's tag, so each event arrives here as a hit bit.
module vy_rrc_job
  import vy_pkg::*;
(
  input job_state_e state_i,
  input logic       mark_i,
  input logic       out_i,
  input logic       out_cur_i,
  input logic       out_done_i,

  input ingest_ev_t ingest_ev_i,
  input logic       ingest_hit_i,
  input logic       conv_release_hit_i,
  input logic       wait_release_hit_i,
  input logic       dec_start_hit_i,
  input logic       abort_hit_i,
  input logic       dec_end_hit_i,
  input logic       dec_end_emit_i,
  input logic       dec_end_aborted_i,
  input logic       rsp_err_hit_i,
  input logic       expire_i,

  output job_state_e state_o,
  output logic       ended_o,
  output outcome_e   outcome_o,
  output logic       create_o,
  output logic       retry_o,
  output logic       mark_o,
  output logic       read_done_o,
  output logic       loading_o,
  output logic       timeout_o
);

  always_comb begin
    job_state_e st;
    logic       ended;
    outcome_e   outcome;

    create_o    = ingest_ev_i.create && ingest_hit_i;
    st          = state_i;
    ended       = 1'b0;
    outcome     = OutAborted;
    mark_o      = mark_i;
    read_done_o = 1'b0;
    retry_o     = 1'b0;
    timeout_o   = 1'b0;

    // Creation, a failed step-0 page ends the new job at once
    if (create_o) begin
      st     = JobLoad;
      mark_o = 1'b0;
      if (ingest_ev_i.bad_profile) begin
        ended   = 1'b1;
        outcome = OutBadProfile;
      end else if (ingest_ev_i.input_error) begin
        ended   = 1'b1;
        outcome = OutInputError;
      end
    end

    // Input side
    if (ingest_hit_i) begin
      if (ingest_ev_i.read_start && (st == JobWait)) begin
        st = JobLoad;
      end
      if (ingest_ev_i.read_done && (st == JobLoad)) begin
        st          = JobHeld;
        read_done_o = out_i && out_cur_i;
      end
      // An input error drops the read, which is the discard of a job marked up to
      // this cycle
      if (ingest_ev_i.input_error && !ingest_ev_i.create &&
          ((st == JobWait) || (st == JobLoad))) begin
        ended   = 1'b1;
        outcome = (mark_i || abort_hit_i) ? OutAborted : OutInputError;
      end
    end

    // Holders give the data back
    if (!ended && conv_release_hit_i && ((st == JobLoad) || (st == JobHeld))) begin
      ended   = 1'b1;
      outcome = OutAborted;
    end

    // Only a loading job can be abandoned, and no step below ends a loading job or
    // makes one
    loading_o = !ended && (st == JobLoad);

    if (!ended && wait_release_hit_i && (st == JobHeld)) begin
      ended   = 1'b1;
      outcome = OutAborted;
    end
    if (!ended && dec_start_hit_i && (st == JobHeld)) begin
      st = JobDecode;
    end

    // Abort after creation, so a job created in the mark cycle takes the mark
    if (!ended && abort_hit_i && (st != JobFree)) begin
      if (st == JobWait) begin
        ended   = 1'b1;
        outcome = OutAborted;
      end else if (st != JobEnd) begin
        mark_o = 1'b1;
      end
    end

    // End decision of a decode
    if (!ended && dec_end_hit_i && (st == JobDecode)) begin
      if (dec_end_emit_i) begin
        st = JobEnd;
      end else if (dec_end_aborted_i || mark_o) begin
        ended   = 1'b1;
        outcome = OutAborted;
      end else begin
        st      = JobWait;
        retry_o = 1'b1;
      end
    end

    // Read response, an error before the read is complete ends the job. A marked
    // loading job waits for its discard instead.
    if (!ended && rsp_err_hit_i && out_cur_i && !out_done_i && !read_done_o &&
        ((st == JobWait) || ((st == JobLoad) && !mark_o))) begin
      ended   = 1'b1;
      outcome = OutReadError;
    end

    // Timers, a loading job marked for abort ends at its discard instead
    if (!ended && expire_i && ((st == JobWait) || ((st == JobLoad) && !mark_o))) begin
      ended     = 1'b1;
      outcome   = OutTimeout;
      timeout_o = 1'b1;
    end

    state_o   = ended ? JobEnd : st;
    ended_o   = ended;
    outcome_o = outcome;
  end

  // Dropped pages, protocol errors and the fields of a new job are not job events, and
  // the tag comes in as ingest_hit_i
  logic unused_ingest;
  assign unused_ingest = ^{
    ingest_ev_i.tag, ingest_ev_i.drop, ingest_ev_i.proto_err, ingest_ev_i.profile,
    ingest_ev_i.last_step
  };

endmodule
