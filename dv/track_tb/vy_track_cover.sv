// Port-level cover points of the tracker cases, counted per run and printed at the end.
module vy_track_cover
  import vy_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 sense_tvalid_i,
    input logic                 sense_tready_i,
    input logic                 sense_tlast_i,
    input logic [SenseHdrW-1:0] sense_tuser_i,
    input logic                 res_valid_i,
    input logic                 res_ready_i,
    input logic [  ResultW-1:0] res_i,
    input logic                 ev_valid_i,
    input logic                 ev_ready_i,
    input logic [   EventW-1:0] ev_i,
    input logic                 lk_req_valid_i,
    input logic                 lk_req_ready_i,
    input logic [   LkReqW-1:0] lk_req_i,
    input logic                 lk_rsp_valid_i,
    input logic                 lk_rsp_ready_i,
    input logic [   LkRspW-1:0] lk_rsp_i,
    input logic                 awvalid_i,
    input logic                 awready_i,
    input logic [   AxilAw-1:0] awaddr_i,
    input logic                 wvalid_i,
    input logic                 wready_i,
    input logic [   AxilDw-1:0] wdata_i,
    input logic                 arvalid_i,
    input logic                 arready_i,
    input logic [   AxilAw-1:0] araddr_i,
    input logic                 rvalid_i,
    input logic                 rready_i,
    input logic [   AxilDw-1:0] rdata_i,
    input logic                 irq_i
);

  localparam int unsigned History = 8;
  localparam longint Never = -1000;

  int unsigned hits[string];

  // Names are listed once, so that a point never hit still shows with 0
  string names[$] = '{
      "lookup_run_of_8",
      "lookup_ready_low_rsp_full",
      "rsp_stall_100",
      "event_beats_result",
      "lookup_3_after_result",
      "lookup_4_after_result",
      "lookup_3_after_event",
      "lookup_4_after_event",
      "lookup_3_after_valley",
      "lookup_4_after_valley",
      "event_result_adjacent",
      "event_next_to_valley",
      "result_next_to_valley",
      "register_access_cycle_0",
      "sense_taken_as_ready_rises",
      "result_taken_as_ready_rises",
      "event_taken_as_ready_rises",
      "lookup_taken_as_ready_rises",
      "reset_in_page",
      "reset_with_lookups_out",
      "sweep_write_near_valley",
      "lookup_error",
      "lookup_offset_saturated",
      "alarm_overflow_read",
      "alarm_queue_full_read",
      "drop_count_read",
      "irq_rise"
  };

  function automatic void hit(string name);
    if (!hits.exists(name)) $fatal(1, "cover point %s not listed", name);
    hits[name]++;
  endfunction

  initial foreach (names[i]) hits[names[i]] = 0;

  function automatic void report();
    foreach (names[i]) $display("COVER %s %0d", names[i], hits[names[i]]);
  endfunction

  // Cycle of the interface and recent operations by block
  longint t = 0;
  longint res_at[$];
  logic [BlockW+PtW-1:0] res_key[$];
  longint ev_at[$];
  logic [BlockW-1:0] ev_key[$];
  longint valley_at[$];
  logic [BlockW+PtW-1:0] valley_key[$];

  int unsigned lookup_run = 0;
  int unsigned stall = 0;
  int unsigned outstanding = 0;
  bit in_page = 1'b0;
  bit rst_q = 1'b0;
  logic [3:0] ready_q = '0;
  logic [AxilAw-1:0] read_addr = '0;
  logic [AxilAw-1:0] write_addr = '0;
  bit write_addr_seen = 1'b0;
  logic irq_q = 1'b0;

  function automatic void remember(ref longint at[$], input longint when);
    at.push_back(when);
    if (at.size() > History) void'(at.pop_front());
  endfunction

  always @(posedge clk_i) begin
    sense_hdr_t hdr;
    result_t result;
    event_t event_in;
    lk_req_t request;
    lk_rsp_t response;
    hdr = sense_hdr_t'(sense_tuser_i);
    result = result_t'(res_i);
    event_in = event_t'(ev_i);
    request = lk_req_t'(lk_req_i);
    response = lk_rsp_t'(lk_rsp_i);

    if (rst_ni !== 1'b1) begin
      if (rst_q) begin
        if (in_page) hit("reset_in_page");
        if (outstanding != 0) hit("reset_with_lookups_out");
      end
      t = 0;
      in_page = 1'b0;
      outstanding = 0;
      lookup_run = 0;
      stall = 0;
      res_at.delete();
      res_key.delete();
      ev_at.delete();
      ev_key.delete();
      valley_at.delete();
      valley_key.delete();
      ready_q = '0;
      write_addr_seen = 1'b0;
    end else begin
      // Lookups against recent operations on their block
      if (lk_req_valid_i && lk_req_ready_i) begin
        foreach (res_at[i]) begin
          if (res_key[i] == {request.ptype, request.block} && t - res_at[i] == 3)
            hit("lookup_3_after_result");
          if (res_key[i] == {request.ptype, request.block} && t - res_at[i] == 4)
            hit("lookup_4_after_result");
        end
        foreach (ev_at[i]) begin
          if (ev_key[i] == request.block && t - ev_at[i] == 3) hit("lookup_3_after_event");
          if (ev_key[i] == request.block && t - ev_at[i] == 4) hit("lookup_4_after_event");
        end
        foreach (valley_at[i]) begin
          if (valley_key[i] == {request.ptype, request.block} && t - valley_at[i] == 3)
            hit("lookup_3_after_valley");
          if (valley_key[i] == {request.ptype, request.block} && t - valley_at[i] == 4)
            hit("lookup_4_after_valley");
        end
        lookup_run++;
        if (lookup_run == 8) hit("lookup_run_of_8");
        outstanding++;
      end else begin
        lookup_run = 0;
      end
      if (lk_req_valid_i && !lk_req_ready_i && lk_rsp_valid_i && !lk_rsp_ready_i)
        hit("lookup_ready_low_rsp_full");
      if (lk_rsp_valid_i && lk_rsp_ready_i) begin
        if (outstanding != 0) outstanding--;
        if (response.error) hit("lookup_error");
        for (int unsigned k = 0; k < MaxStrobes; k++)
        if (!response.error && (response.offsets[k] == 8'h7f || response.offsets[k] == 8'h80))
          hit("lookup_offset_saturated");
      end
      stall = lk_rsp_valid_i && !lk_rsp_ready_i ? stall + 1 : 0;
      if (stall == 100) hit("rsp_stall_100");

      // Operations and their neighbours
      if (ev_valid_i && ev_ready_i) begin
        if (res_valid_i) hit("event_beats_result");
        foreach (res_at[i])
        if (res_key[i][BlockW-1:0] == event_in.block && t - res_at[i] == 1)
          hit("event_result_adjacent");
        foreach (valley_at[i])
        if (valley_key[i][BlockW-1:0] == event_in.block && (t - valley_at[i] == 1 || valley_at[i] - t == 1))
          hit("event_next_to_valley");
        remember(ev_at, t);
        ev_key.push_back(event_in.block);
        if (ev_key.size() > History) void'(ev_key.pop_front());
      end
      if (res_valid_i && res_ready_i) begin
        foreach (ev_at[i])
        if (ev_key[i] == result.block && t - ev_at[i] == 1) hit("event_result_adjacent");
        foreach (valley_at[i])
        if (valley_key[i] == {result.ptype, result.block} &&
            (t - valley_at[i] == 1 || valley_at[i] - t == 1))
          hit("result_next_to_valley");
        remember(res_at, t);
        res_key.push_back({result.ptype, result.block});
        if (res_key.size() > History) void'(res_key.pop_front());
      end

      // Last page of a soft read, whose valley operation enters five cycles later
      if (sense_tvalid_i && sense_tready_i) begin
        in_page = !sense_tlast_i;
        if (sense_tlast_i && hdr.step != 0 && hdr.step != 3 &&
            int'(hdr.strobe) == (hdr.step == 1 ? 2 : 6)) begin
          remember(valley_at, t + longint'(LatValley));
          valley_key.push_back({hdr.ptype, hdr.block});
          if (valley_key.size() > History) void'(valley_key.pop_front());
        end
      end

      // First cycles after reset and after a sweep
      if (t == 0 && ((awvalid_i && awready_i) || (arvalid_i && arready_i)))
        hit("register_access_cycle_0");
      if (sense_tvalid_i && sense_tready_i && !ready_q[0]) hit("sense_taken_as_ready_rises");
      if (res_valid_i && res_ready_i && !ready_q[1]) hit("result_taken_as_ready_rises");
      if (ev_valid_i && ev_ready_i && !ready_q[2]) hit("event_taken_as_ready_rises");
      if (lk_req_valid_i && lk_req_ready_i && !ready_q[3]) hit("lookup_taken_as_ready_rises");
      ready_q = {lk_req_ready_i, ev_ready_i, res_ready_i, sense_tready_i};

      // Register traffic
      if (awvalid_i && awready_i) begin
        write_addr = awaddr_i;
        write_addr_seen = 1'b1;
      end
      if (wvalid_i && wready_i && write_addr_seen && write_addr == AxilAw'('h004) && wdata_i[8])
        foreach (valley_at[i])
        if (valley_at[i] - t >= 0 && valley_at[i] - t <= 4) hit("sweep_write_near_valley");
      if (arvalid_i && arready_i) read_addr = araddr_i;
      if (rvalid_i && rready_i) begin
        if (read_addr == AxilAw'('h098) && rdata_i != 0) hit("alarm_overflow_read");
        if (read_addr == AxilAw'('h068) && rdata_i == AlarmDepth) hit("alarm_queue_full_read");
        if (read_addr == AxilAw'('h084) && rdata_i != 0) hit("drop_count_read");
      end
      if (irq_i && !irq_q) hit("irq_rise");
      t++;
    end
    rst_q = rst_ni === 1'b1;
    irq_q = irq_i === 1'b1;
  end

endmodule
