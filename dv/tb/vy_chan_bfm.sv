// Channel controller model serving the strobe pages of reads.txt and the read requests.
module vy_chan_bfm
  import vy_pkg::*;
  import vy_tb_pkg::*;
  import vy_flow_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                  s_axis_tvalid_o,
    input  logic                  s_axis_tready_i,
    output logic      [AxisW-1:0] s_axis_tdata_o,
    output logic                  s_axis_tlast_o,
    output page_hdr_t             s_axis_tuser_o,

    input  logic    rd_req_valid_i,
    output logic    rd_req_ready_o,
    input  rd_req_t rd_req_i,
    output logic    rd_rsp_valid_o,
    input  logic    rd_rsp_ready_i,
    output rd_rsp_t rd_rsp_o
);

  typedef struct {
    int tag;
    int step;
    page_hdr_t header;
    int gap;
    int first_beat;
    int first_page;
    int num_pages;
    bit served;
  } read_t;

  typedef struct {
    page_hdr_t header;
    int first_beat;
    int num_beats;
  } page_t;

  typedef struct {
    int read_index;
    longint due;
    logic [EpochW-1:0] epoch;
  } request_t;

  typedef struct {
    rd_rsp_t rsp;
    longint  due;
    bit      unblock;
  } response_t;

  localparam int RegCtrl = 'h004;
  localparam int RegOfsStep1 = 'h028;
  localparam int RegOfsStep2Lo = 'h02c;
  localparam int RegOfsStep2Hi = 'h030;

  read_t reads[$];
  page_t pages[$];
  logic [AxisW-1:0] beats[$];

  request_t requests[$];
  response_t responses[$];

  // Requests seen in script mode, consumed by the script in order
  typedef struct {
    int tag;
    int step;
    longint at;
  } seen_request_t;

  seen_request_t script_requests[$];
  longint last_rsp_cycle = -1;
  bit outstanding[NumTags] = '{default: 0};
  logic [EpochW-1:0] outstanding_epoch[NumTags] = '{default: '0};
  int step0_sent_by_tag[NumTags] = '{default: 0};

  int unsigned rng_stream = 0;
  int unsigned rng_request = 0;
  int unsigned rng_response = 0;
  int unsigned rng_flow = 0;
  int responses_sent = 0;
  bit started = 0;
  int step0_total = 0;
  int step0_next = 0;
  longint step0_last_end = 0;
  int requests_seen = 0;
  int beats_sent = 0;
  int max_gap = 0;

  `include "vy_chan_flow.svh"

  // A read is "READ tag step profile last_step epoch pages gap" followed by its beats,
  // page after page, one hex line each. The gap counts idle cycles after the previous
  // step-0 read and is ignored for requested reads.
  function automatic void load(int unsigned seed);
    line_t lines[$];
    page_hdr_t header;
    int count;
    rng_stream   = seed_for(seed, 2);
    rng_request  = seed_for(seed, 3);
    rng_response = seed_for(seed, 4);
    rng_flow     = seed_for(seed, 6);
    if (has_file("flow.txt")) begin
      flow_load();
      return;
    end
    count = load_lines("reads.txt", lines);
    if (count < 0) $fatal(1, "cannot open %s/reads.txt", vector_dir);

    foreach (lines[i]) begin
      if (lines[i][0] == "READ") begin
        read_t read;
        if (reads.size() > 0) split_pages(reads.size() - 1);
        if (lines[i].size() < 8) $fatal(1, "reads.txt line %0d: short READ line", i + 1);
        read.tag = int'(to_num(lines[i][1]));
        read.step = int'(to_num(lines[i][2]));
        read.header = '0;
        read.header.tag = TagW'(read.tag);
        read.header.step = StepW'(read.step);
        read.header.profile = ProfW'(to_num(lines[i][3]));
        read.header.last_step = StepW'(to_num(lines[i][4]));
        read.header.epoch = EpochW'(to_num(lines[i][5]));
        read.num_pages = int'(to_num(lines[i][6]));
        read.gap = int'(to_num(lines[i][7]));
        read.first_beat = beats.size();
        read.first_page = 0;
        read.served = 1'b0;
        reads.push_back(read);
        if (read.gap > max_gap) max_gap = read.gap;
        if (read.step == 0) step0_total++;
      end else begin
        if (reads.size() == 0) $fatal(1, "reads.txt line %0d: beat before READ", i + 1);
        beats.push_back(AxisW'(to_hex(lines[i][0])));
      end
    end
    if (reads.size() > 0) split_pages(reads.size() - 1);
  endfunction

  // Pages of a read share its beats evenly and count their strobe index up
  function automatic void split_pages(int index);
    int total = beats.size() - reads[index].first_beat;
    int per_page;
    if (reads[index].num_pages <= 0 || total % reads[index].num_pages != 0)
      $fatal(
          1, "reads.txt: read %0d has %0d beats for %0d pages", index, total, reads[index].num_pages
      );
    per_page = total / reads[index].num_pages;
    reads[index].first_page = pages.size();
    for (int k = 0; k < reads[index].num_pages; k++) begin
      page_t page;
      page.header = reads[index].header;
      page.header.strobe = StrobeW'(k);
      page.first_beat = reads[index].first_beat + k * per_page;
      page.num_beats = per_page;
      pages.push_back(page);
    end
  endfunction

  function automatic int find_requested(int tag, int step);
    foreach (reads[i])
    if (!reads[i].served && reads[i].step == step && reads[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic bit all_served();
    return step0_next == step0_total && requests.size() == 0 && responses.size() == 0 &&
           !s_axis_tvalid_o && !rd_rsp_valid_o;
  endfunction

  function automatic void final_check();
    foreach (script_requests[i])
    fail($sformatf(
         "read request for tag %0d step %0d at cycle %0d was not expected",
         script_requests[i].tag,
         script_requests[i].step,
         script_requests[i].at
         ));
    foreach (reads[i])
    if (!reads[i].served)
      fail($sformatf(
           "read %0d (tag %0d step %0d) of reads.txt was never served",
           i,
           reads[i].tag,
           reads[i].step
           ));
    foreach (outstanding[t])
    if (outstanding[t]) fail($sformatf("request of tag %0d still has no response", t));
  endfunction

  task automatic start();
    step0_last_end = cycle;
    started = 1'b1;
  endtask

  initial begin
    s_axis_tvalid_o = 1'b0;
    s_axis_tdata_o  = '0;
    s_axis_tlast_o  = 1'b0;
    s_axis_tuser_o  = '0;
    rd_req_ready_o  = 1'b0;
    rd_rsp_valid_o  = 1'b0;
    rd_rsp_o        = '0;
  end

  // Input stream, driven just after the falling edge and sampled a moment later
  task automatic send_beat(logic [AxisW-1:0] data, logic last, page_hdr_t header,
                           output longint accepted_cycle);
    bit accepted;
    int unsigned idle = 0;
    if (in_gap_random && rnd(rng_stream) % 4 == 0) idle = rnd_range(rng_stream, 1, 4);
    repeat (idle) begin
      s_axis_tdata_o = {4{rnd(rng_stream)}};
      s_axis_tuser_o = page_hdr_t'(rnd(rng_stream));
      s_axis_tlast_o = rnd(rng_stream) % 2 == 1;
      @(negedge clk_i);
    end
    s_axis_tvalid_o = 1'b1;
    s_axis_tdata_o  = data;
    s_axis_tlast_o  = last;
    s_axis_tuser_o  = header;
    do begin
      #1ps;
      accepted = s_axis_tready_i === 1'b1;
      accepted_cycle = cycle;
      @(negedge clk_i);
    end while (!accepted);
    s_axis_tvalid_o = 1'b0;
    s_axis_tdata_o  = {4{rnd(rng_stream)}};
    s_axis_tuser_o  = page_hdr_t'(rnd(rng_stream));
    s_axis_tlast_o  = rnd(rng_stream) % 2 == 1;
    beats_sent++;
    progress();
  endtask

  task automatic send_read(int index);
    longint accepted_cycle;
    read_done_t done;
    int first = reads[index].first_page;
    for (int p = first; p < first + reads[index].num_pages; p++) begin
      for (int b = 0; b < pages[p].num_beats; b++) begin
        send_beat(beats[pages[p].first_beat+b], b == pages[p].num_beats - 1, pages[p].header,
                  accepted_cycle);
      end
    end
    reads[index].served = 1'b1;
    done.tag = reads[index].tag;
    done.step = reads[index].step;
    done.last_beat = accepted_cycle;
    reads_done.push_back(done);
  endtask

  function automatic bit step0_due();
    int index;
    if (step0_next >= step0_total) return 1'b0;
    index = step0_index(step0_next);
    if (cycle < step0_last_end + longint'(reads[index].gap)) return 1'b0;
    return packets_by_tag[reads[index].tag] >= step0_sent_by_tag[reads[index].tag];
  endfunction

  function automatic int step0_index(int ordinal);
    int seen = 0;
    foreach (reads[i]) begin
      if (reads[i].step == 0) begin
        if (seen == ordinal) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  initial begin : stream
    request_t request;
    response_t response;
    int index;
    wait (started);
    @(negedge clk_i);
    forever begin
      if (requests.size() > 0 && cycle >= requests[0].due) begin
        request = requests.pop_front();
        send_read(request.read_index);
        response.rsp.tag = TagW'(reads[request.read_index].tag);
        response.rsp.error = 1'b0;
        response.rsp.epoch = request.epoch;
        response.due = cycle + longint'(rnd_range(rng_stream, 0, 24));
        responses.push_back(response);
      end else if (step0_due()) begin
        index = step0_index(step0_next);
        step0_sent_by_tag[reads[index].tag]++;
        send_read(index);
        step0_last_end = reads_done[$].last_beat;
        step0_next++;
      end else begin
        @(negedge clk_i);
      end
    end
  end

  // Input register. With a beat in the register, ready is high exactly in the cycle in
  // which the block takes it, so the first cycle after the acceptance with ready high is
  // the take.
  bit in_full = 1'b0;
  longint in_accepted = 0;

  always @(negedge clk_i) begin
    #1ps;
    if (!rst_ni) begin
      in_full = 1'b0;
    end else begin
      if (in_full && s_axis_tready_i === 1'b1) begin
        beat_taken[in_accepted] = cycle;
        in_full = 1'b0;
      end
      if (s_axis_tvalid_o === 1'b1 && s_axis_tready_i === 1'b1) begin
        in_full = 1'b1;
        in_accepted = cycle;
      end
    end
  end

  // Read requests, with a random ready pattern
  logic    req_valid_q = '0;
  logic    req_ready_q = '0;
  rd_req_t req_q;
  longint  req_presented = 0;

  always @(negedge clk_i) begin
    if (script_mode) rd_req_ready_o = 1'b1;
    else if (flow_mode && started) rd_req_ready_o = flow_request_ready();
    else if (started) rd_req_ready_o = rnd(rng_request) % 3 == 0;
    #1ps;
    if (!rst_ni) begin
      if (rd_req_valid_i !== 1'b0) fail("rd_req_valid_o not low during reset");
      if (s_axis_tready_i !== 1'b0) fail("s_axis_tready_o not low during reset");
      if (rd_rsp_ready_i !== 1'b0) fail("rd_rsp_ready_o not low during reset");
      req_valid_q = 1'b0;
      outstanding = '{default: 0};
    end else begin
      if ($isunknown(rd_req_valid_i) || $isunknown(s_axis_tready_i))
        fail("rd_req_valid_o or s_axis_tready_o unknown");
      if (rd_rsp_ready_i !== 1'b1) fail("rd_rsp_ready_o low out of reset");
      if (req_valid_q && !req_ready_q && (rd_req_valid_i !== 1'b1 || rd_req_i !== req_q))
        fail("read request changed before it was accepted");
      if (rd_req_valid_i === 1'b1 && (!req_valid_q || req_ready_q)) begin
        req_presented = cycle;
        if (flow_mode) flow_shown(rd_req_i);
      end
      if (rd_req_valid_i === 1'b1 && rd_req_ready_o) accept_request(rd_req_i);
      req_valid_q = rd_req_valid_i;
      req_ready_q = rd_req_ready_o;
      req_q       = rd_req_i;
    end
  end

  // Epoch and offsets of a request are those the registers hold in the cycle before it
  // is first presented
  function automatic void accept_request(rd_req_t request);
    request_t entry;
    int index;
    logic [MaxStrobes-1:0][OfsW-1:0] offsets = '0;
    logic [31:0] low;
    logic [31:0] high;
    logic [EpochW-1:0] epoch_then;
    longint sampled = req_presented - 1;
    requests_seen++;
    progress();
    epoch_then = EpochW'(vy_flow_pkg::reg_at(RegCtrl, sampled, '0) >> 8);
    if (request.step == 1) begin
      low = vy_flow_pkg::reg_at(RegOfsStep1, sampled, '0);
      for (int k = 0; k < 3; k++) offsets[k] = low[8*k+:8];
    end else begin
      low  = vy_flow_pkg::reg_at(RegOfsStep2Lo, sampled, '0);
      high = vy_flow_pkg::reg_at(RegOfsStep2Hi, sampled, '0);
      for (int k = 0; k < 4; k++) offsets[k] = low[8*k+:8];
      for (int k = 0; k < 3; k++) offsets[4+k] = high[8*k+:8];
    end

    if (request.step != 1 && request.step != 2)
      fail($sformatf("read request for tag %0d with step %0d", request.tag, request.step));
    if (request.epoch !== epoch_then)
      fail($sformatf(
           "read request for tag %0d presented in cycle %0d with epoch %0d, expected %0d",
           request.tag,
           req_presented,
           request.epoch,
           epoch_then
           ));
    if (request.offset !== offsets)
      fail($sformatf(
           "read request for tag %0d step %0d presented in cycle %0d: offsets 0x%014h, expected 0x%014h",
           request.tag,
           request.step,
           req_presented,
           request.offset,
           offsets
           ));
    if (outstanding[request.tag])
      fail($sformatf(
           "read request for tag %0d while its previous request is outstanding", request.tag));
    outstanding[request.tag] = 1'b1;
    outstanding_epoch[request.tag] = request.epoch;

    if (flow_mode) begin
      flow_accept(request);
      return;
    end

    if (script_mode) begin
      seen_request_t seen;
      seen.tag  = int'(request.tag);
      seen.step = int'(request.step);
      seen.at   = cycle;
      script_requests.push_back(seen);
      return;
    end

    index = find_requested(int'(request.tag), int'(request.step));
    foreach (requests[i]) if (requests[i].read_index == index) index = -1;
    if (index < 0) begin
      fail($sformatf(
           "read request for tag %0d step %0d has no read in reads.txt", request.tag, request.step
           ));
      return;
    end
    entry.read_index = index;
    entry.due = cycle + longint'(rnd_range(rng_request, 1, 16));
    entry.epoch = request.epoch;
    requests.push_back(entry);
  endfunction

  // A response closes its tag's request only with the request's own epoch, even after
  // CTRL.epoch has changed
  function automatic void close_request(rd_rsp_t rsp);
    if (outstanding[rsp.tag] && rsp.epoch == outstanding_epoch[rsp.tag])
      outstanding[rsp.tag] = 1'b0;
  endfunction

  // Script responses, driven like the input stream
  task automatic send_response(rd_rsp_t rsp);
    bit accepted;
    rd_rsp_valid_o = 1'b1;
    rd_rsp_o = rsp;
    do begin
      #1ps;
      accepted = rd_rsp_ready_i === 1'b1;
      last_rsp_cycle = cycle;
      @(negedge clk_i);
    end while (!accepted);
    close_request(rsp);
    progress();
    rd_rsp_valid_o = 1'b0;
    rd_rsp_o = rd_rsp_t'(rnd(rng_response));
  endtask

  // Read responses, each sent once its time has come and in any order
  initial begin : respond
    bit accepted;
    int pick;
    response_t response;
    wait (started);
    @(negedge clk_i);
    forever begin
      pick = -1;
      if (flow_mode) begin
        foreach (responses[i]) if (pick < 0 && cycle >= responses[i].due) pick = i;
      end else if (responses.size() > 0 && cycle >= responses[0].due) begin
        pick = 0;
      end
      if (pick >= 0) begin
        response = responses[pick];
        responses.delete(pick);
        rd_rsp_valid_o = 1'b1;
        rd_rsp_o = response.rsp;
        do begin
          #1ps;
          accepted = rd_rsp_ready_i === 1'b1;
          @(negedge clk_i);
        end while (!accepted);
        close_request(response.rsp);
        if (response.unblock) flow_tag_blocked[response.rsp.tag] = 1'b0;
        responses_sent++;
        progress();
        rd_rsp_valid_o = 1'b0;
        rd_rsp_o = rd_rsp_t'(rnd(rng_response));
      end else begin
        @(negedge clk_i);
      end
    end
  end

endmodule
