// Reactive channel controller of the job-flow cases, included in vy_chan_bfm.

typedef enum int {
  FateNormal = 0,
  FateErrorBefore = 1,
  FateErrorAfter = 2,
  FateLost = 3,
  FateShort = 4
} fate_e;

typedef struct {
  int tag;
  int step;
  int job;
  fate_e fate;
  longint due;
  logic [EpochW-1:0] epoch;
  int packets_at_accept;
  int resets_at_accept;
} flow_request_t;

flow_request_t flow_requests[$];
int flow_job_of_tag[NumTags] = '{default: -1};
bit flow_tag_blocked[NumTags] = '{default: 0};
int flow_next_job = 0;
int flow_arrived = 0;
int flow_arrival_limit = -1;
longint flow_next_arrival = 0;
int flow_resets = 0;
bit flow_hold_arrivals = 0;
bit flow_force_ready = 0;
int flow_stale_pages = 0;
logic [EpochW-1:0] flow_stale_epoch = '0;
int req_stall_left = 0;

function automatic void flow_load();
  line_t lines[$];
  flow_mode = 1'b1;
  load_plan();
  if (load_lines("pages.txt", lines) < 0) $fatal(1, "cannot open %s/pages.txt", vector_dir);
  foreach (lines[i]) beats.push_back(AxisW'(to_hex(lines[i][0])));
  foreach (jobs[j])
  foreach (jobs[j].pages[k])
  if ((jobs[j].pages[k] + 1) * BeatsPerPage > beats.size())
    $fatal(1, "flow.txt: job %0d names page %0d beyond pages.txt", j, jobs[j].pages[k]);
endfunction

function automatic bit percent(string name);
  return int'(rnd(rng_flow) % 100) < get_knob(name, 0);
endfunction

// Ready of the request port: random, with short and long stalls. The long ones let
// every tag go live and fill the request queue.
function automatic logic flow_request_ready();
  if (flow_force_ready) return 1'b1;
  if (req_stall_left > 0) begin
    req_stall_left--;
    return 1'b0;
  end
  if (int'(rnd(rng_request) % 1000) < get_knob("req_stall_permille", 0)) begin
    if (int'(rnd(rng_request) % 100) < get_knob("req_long_stall_percent", 0))
      req_stall_left = int'(rnd_range(rng_request, 1, get_knob("req_long_stall_max", 1)));
    else req_stall_left = int'(rnd_range(rng_request, 1, get_knob("req_stall_max", 1)));
    return 1'b0;
  end
  return int'(rnd(rng_request) % 100) < get_knob("req_ready_percent", 100);
endfunction

// A request held at the port is sent even after its job has ended, so it belongs to
// the job of its tag when it was first presented
int flow_shown_job = -1;
int flow_shown_packets = 0;

function automatic void flow_shown(rd_req_t request);
  flow_shown_job = flow_job_of_tag[request.tag];
  flow_shown_packets = packets_by_tag[request.tag];
endfunction

function automatic void flow_accept(rd_req_t request);
  flow_request_t entry;
  int pick = int'(rnd(rng_flow) % 100);
  entry.tag = int'(request.tag);
  entry.step = int'(request.step);
  entry.job = flow_shown_job;
  entry.epoch = request.epoch;
  entry.packets_at_accept = flow_shown_packets;
  entry.resets_at_accept = flow_resets;
  if (pick < get_knob("err_before_percent", 0)) entry.fate = FateErrorBefore;
  else if (pick < get_knob("err_before_percent", 0) + get_knob("err_after_percent", 0))
    entry.fate = FateErrorAfter;
  else if (pick < get_knob(
          "err_before_percent", 0
      ) + get_knob(
          "err_after_percent", 0
      ) + get_knob(
          "lost_percent", 0
      ))
    entry.fate = FateLost;
  else entry.fate = FateNormal;
  // A fate knob of the tag overrides the draw, so that an aimed case can pick the end
  // of each job
  if (knob.exists($sformatf("fate_tag%0d", entry.tag)))
    entry.fate = fate_e'(get_knob($sformatf("fate_tag%0d", entry.tag), 0));
  if (percent("serve_long_percent"))
    entry.due = cycle + longint'(rnd_range(rng_flow, 1, get_knob("serve_long_max", 1)));
  else entry.due = cycle + longint'(rnd_range(rng_flow, 1, get_knob("serve_delay_max", 1)));
  if (entry.job < 0) fail($sformatf("read request for tag %0d, which has no job", entry.tag));
  else if (entry.step < 1 || entry.step > 2 || jobs[entry.job].pages[first_page(
          entry.step
      )] < 0) begin
    fail($sformatf(
         "read request for tag %0d step %0d, which its job cannot need", entry.tag, entry.step));
    entry.fate = FateLost;
  end
  flow_tag_blocked[entry.tag] = 1'b1;
  flow_requests.push_back(entry);
  note($sformatf("F %0d %0d %0d %0d %0d", cycle, entry.tag, entry.step, entry.job, int'(entry.fate)
       ));
endfunction

// A lost read is answered only once its job has ended, or the block was reset
function automatic bit flow_request_due(int index);
  if (cycle < flow_requests[index].due) return 1'b0;
  if (flow_requests[index].fate != FateLost) return 1'b1;
  return packets_by_tag[flow_requests[index].tag] > flow_requests[index].packets_at_accept ||
      flow_resets != flow_requests[index].resets_at_accept;
endfunction

// Paced arrivals. Job timed_job waits until timed_after cycles after the start. The
// jobs after it wait while arrival_backlog tags, other than the timed job's, have a
// packet outstanding. No job starts from arrival_until cycles after the start on.
longint flow_start = 0;

function automatic bit flow_arrivals_over();
  return get_knob("arrival_until", 0) > 0 && cycle >= flow_start + get_knob("arrival_until", 0);
endfunction

function automatic int flow_backlog();
  int timed = get_knob("timed_job", -1);
  int count = 0;
  foreach (step0_sent_by_tag[t])
  if (packets_by_tag[t] < step0_sent_by_tag[t] && !(timed >= 0 && t == jobs[timed].tag)) count++;
  return count;
endfunction

function automatic bit flow_arrival_due();
  int tag;
  int timed = get_knob("timed_job", -1);
  int backlog = get_knob("arrival_backlog", 0);
  if (flow_next_job >= jobs.size() || flow_hold_arrivals || cycle < flow_next_arrival) return 1'b0;
  if (flow_arrival_limit >= 0 && flow_next_job >= flow_arrival_limit) return 1'b0;
  if (flow_arrivals_over()) return 1'b0;
  if (flow_next_job == timed && cycle < flow_start + get_knob("timed_after", 0)) return 1'b0;
  if (backlog > 0 && flow_next_job > timed && flow_backlog() >= backlog) return 1'b0;
  tag = jobs[flow_next_job].tag;
  return packets_by_tag[tag] >= step0_sent_by_tag[tag] && !flow_tag_blocked[tag];
endfunction

function automatic bit flow_all_done();
  foreach (step0_sent_by_tag[t]) if (packets_by_tag[t] < step0_sent_by_tag[t]) return 1'b0;
  return (flow_next_job >= jobs.size() || flow_arrivals_over()) && flow_requests.size() == 0 &&
      responses.size() == 0 && !s_axis_tvalid_o && !rd_rsp_valid_o;
endfunction

// Called by the sequencer as reset is asserted: every job is gone, and arrivals wait
// for the new epoch
function automatic void flow_reset();
  flow_resets++;
  foreach (step0_sent_by_tag[t]) step0_sent_by_tag[t] = packets_by_tag[t];
  foreach (flow_job_of_tag[t]) flow_job_of_tag[t] = -1;
  flow_hold_arrivals = 1'b1;
endfunction

function automatic void flow_junk();
  s_axis_tdata_o = {4{rnd(rng_flow)}};
  s_axis_tuser_o = page_hdr_t'(rnd(rng_flow));
  s_axis_tlast_o = rnd(rng_flow) % 2 == 1;
endfunction

// One page, abandoned when a reset comes in the middle of it. A page cut short
// carries TLAST on its last beat.
task automatic flow_send_page(int page, page_hdr_t header, int job, output bit done,
                              input int count = BeatsPerPage);
  int resets = flow_resets;
  bit accepted;
  note($sformatf(
       "P %0d %0d %0d %0d %0d %0d", cycle, job, header.tag, header.step, header.strobe, header.epoch
       ));
  done = 1'b1;
  for (int b = 0; b < count; b++) begin
    if (percent("beat_gap_percent")) begin
      repeat (rnd_range(
          rng_flow, 1, 3
      )) begin
        s_axis_tvalid_o = 1'b0;
        flow_junk();
        @(negedge clk_i);
      end
    end
    s_axis_tvalid_o = 1'b1;
    s_axis_tdata_o  = beats[page*BeatsPerPage+b];
    s_axis_tlast_o  = b == count - 1;
    s_axis_tuser_o  = header;
    do begin
      #1ps;
      accepted = s_axis_tready_i === 1'b1;
      @(negedge clk_i);
    end while (!accepted && resets == flow_resets);
    if (!accepted) begin
      done = 1'b0;
      break;
    end
    beats_sent++;
    progress();
  end
  s_axis_tvalid_o = 1'b0;
  flow_junk();
endtask

function automatic page_hdr_t flow_header(int job, int step, int strobe,
                                          logic [EpochW-1:0] page_epoch);
  page_hdr_t header = '0;
  header.tag = TagW'(jobs[job].tag);
  header.step = StepW'(step);
  header.strobe = StrobeW'(strobe);
  header.profile = ProfW'(jobs[job].slot);
  header.last_step = StepW'(jobs[job].last_step);
  header.epoch = page_epoch;
  return header;
endfunction

task automatic flow_queue_response(int tag, bit error, logic [EpochW-1:0] rsp_epoch, longint due,
                                   bit unblock = 1'b1);
  response_t response;
  response.rsp.tag = TagW'(tag);
  response.rsp.error = error;
  response.rsp.epoch = rsp_epoch;
  response.due = due;
  response.unblock = unblock;
  responses.push_back(response);
endtask

task automatic flow_serve(flow_request_t request);
  int pages = page_count(request.step);
  int send = pages;
  bit done = 1'b1;
  if (request.fate == FateErrorBefore) begin
    send = int'(rnd_range(rng_flow, 0, pages - 1));
    if (get_knob("err_before_pages", -1) >= 0)
      send = get_knob("err_before_pages", 0) < pages ? get_knob("err_before_pages", 0) : pages - 1;
  end
  if (request.fate == FateLost && !percent("late_pages_percent")) send = 0;
  // Only a fate knob picks a short read, whose missing pages make the next page an
  // input error
  if (request.fate == FateShort) send = get_knob("short_pages", 1);
  if (request.job < 0 || jobs[request.job].pages[first_page(request.step)] < 0) send = 0;
  for (int k = 0; k < send && done; k++) begin
    flow_send_page(jobs[request.job].pages[first_page(request.step)+k], flow_header(
                   request.job, request.step, k, request.epoch), request.job, done);
  end

  // An error before the last page must reach the block before any other page. An
  // error with no page before it can wait err_before_delay cycles, and other pages go
  // on meanwhile, so that an aimed case can place it.
  if (request.fate == FateErrorBefore) begin
    flow_queue_response(request.tag, 1'b1, request.epoch,
                        cycle + longint'(send == 0 ? get_knob("err_before_delay", 0) : 0));
    if (send > 0 || get_knob("err_before_delay", 0) == 0)
      while (flow_tag_blocked[request.tag]) @(negedge clk_i);
  end else begin
    flow_queue_response(request.tag, request.fate == FateErrorAfter, request.epoch,
                        cycle + longint'(rnd_range(rng_flow, 0, get_knob("rsp_delay_max", 0))));
  end
endtask

task automatic flow_arrive();
  int job = flow_next_job;
  int tag = jobs[job].tag;
  bit done;
  flow_next_job++;
  step0_sent_by_tag[tag]++;
  flow_job_of_tag[tag] = job;
  flow_send_page(jobs[job].pages[0], flow_header(job, 0, 0, epoch), job, done,
                 jobs[job].first_beats);
  flow_arrived = job + 1;
  if (percent("arrival_long_percent"))
    flow_next_arrival = cycle + longint'(rnd_range(rng_flow, 1, get_knob("arrival_long_max", 1)));
  else flow_next_arrival = cycle + longint'(rnd_range(rng_flow, 0, get_knob("arrival_gap_max", 0)));
endtask

// Stream: stale pages after a reset first, then requested reads in random order and
// new jobs
initial begin : flow_stream
  int due[$];
  int index;
  flow_request_t request;
  bit done;
  wait (started && flow_mode);
  flow_start = cycle;
  @(negedge clk_i);
  forever begin
    due.delete();
    foreach (flow_requests[i]) if (flow_request_due(i)) due.push_back(i);
    if (flow_stale_pages > 0) begin
      flow_stale_pages--;
      flow_send_page(jobs[0].pages[0], flow_header(0, 0, 0, flow_stale_epoch), -1, done);
    end else if (due.size() > 0 && (!flow_arrival_due() || rnd(rng_flow) % 2 == 0)) begin
      index   = due[rnd(rng_flow)%due.size()];
      request = flow_requests[index];
      flow_requests.delete(index);
      flow_serve(request);
    end else if (flow_arrival_due()) begin
      flow_arrive();
    end else begin
      @(negedge clk_i);
    end
  end
end
