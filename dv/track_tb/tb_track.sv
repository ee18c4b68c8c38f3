// Top-level testbench of vy_track: replays one stimulus file and writes its trace.
module tb_track
  import vy_track_pkg::*;
  import vy_tb_pkg::*;
#(
    parameter int unsigned Blocks = 2048
);

  localparam realtime HalfPeriod = 1.1765ns;
  localparam int unsigned SenseW = SenseHdrW + 1 + AxisW;

  logic                 clk;
  logic                 rst_n;

  logic                 sense_tvalid;
  logic                 sense_tready;
  logic [    AxisW-1:0] sense_tdata;
  logic                 sense_tlast;
  logic [SenseHdrW-1:0] sense_tuser;
  logic                 res_valid;
  logic                 res_ready;
  logic [  ResultW-1:0] res;
  logic                 ev_valid;
  logic                 ev_ready;
  logic [   EventW-1:0] ev;
  logic                 lk_req_valid;
  logic                 lk_req_ready;
  logic [   LkReqW-1:0] lk_req;
  logic                 lk_rsp_valid;
  logic                 lk_rsp_ready;
  logic [   LkRspW-1:0] lk_rsp;

  logic                 axil_awvalid;
  logic                 axil_awready;
  logic [   AxilAw-1:0] axil_awaddr;
  logic                 axil_wvalid;
  logic                 axil_wready;
  logic [   AxilDw-1:0] axil_wdata;
  logic [          3:0] axil_wstrb;
  logic                 axil_bvalid;
  logic                 axil_bready;
  logic [          1:0] axil_bresp;
  logic                 axil_arvalid;
  logic                 axil_arready;
  logic [   AxilAw-1:0] axil_araddr;
  logic                 axil_rvalid;
  logic                 axil_rready;
  logic [   AxilDw-1:0] axil_rdata;
  logic [          1:0] axil_rresp;
  logic                 irq;

  // Inputs as the block sees them, with junk where the port leaves them unused
  logic [   SenseW-1:0] dut_sense;
  logic [  ResultW-1:0] dut_res;
  logic [   EventW-1:0] dut_ev;
  logic [   LkReqW-1:0] dut_lk_req;
  logic [   AxilAw-1:0] dut_awaddr;
  logic [   AxilDw-1:0] dut_wdata;
  logic [          3:0] dut_wstrb;
  logic [   AxilAw-1:0] dut_araddr;

  logic                 trace_finish = 1'b0;
  logic                 trace_done;

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // The netlist is synthesized at the default Blocks and keeps no parameter
`ifdef VY_GATE
  vy_track u_dut (
`else
  vy_track #(
      .Blocks(Blocks)
  ) u_dut (
`endif
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .s_axis_sense_tvalid_i(sense_tvalid),
      .s_axis_sense_tready_o(sense_tready),
      .s_axis_sense_tdata_i (dut_sense[AxisW-1:0]),
      .s_axis_sense_tlast_i (dut_sense[AxisW]),
      .s_axis_sense_tuser_i (dut_sense[SenseW-1-:SenseHdrW]),
      .res_valid_i          (res_valid),
      .res_ready_o          (res_ready),
      .res_i                (dut_res),
      .ev_valid_i           (ev_valid),
      .ev_ready_o           (ev_ready),
      .ev_i                 (dut_ev),
      .lk_req_valid_i       (lk_req_valid),
      .lk_req_ready_o       (lk_req_ready),
      .lk_req_i             (dut_lk_req),
      .lk_rsp_valid_o       (lk_rsp_valid),
      .lk_rsp_ready_i       (lk_rsp_ready),
      .lk_rsp_o             (lk_rsp),
      .s_axil_awvalid_i     (axil_awvalid),
      .s_axil_awready_o     (axil_awready),
      .s_axil_awaddr_i      (dut_awaddr),
      .s_axil_wvalid_i      (axil_wvalid),
      .s_axil_wready_o      (axil_wready),
      .s_axil_wdata_i       (dut_wdata),
      .s_axil_wstrb_i       (dut_wstrb),
      .s_axil_bvalid_o      (axil_bvalid),
      .s_axil_bready_i      (axil_bready),
      .s_axil_bresp_o       (axil_bresp),
      .s_axil_arvalid_i     (axil_arvalid),
      .s_axil_arready_o     (axil_arready),
      .s_axil_araddr_i      (dut_araddr),
      .s_axil_rvalid_o      (axil_rvalid),
      .s_axil_rready_i      (axil_rready),
      .s_axil_rdata_o       (axil_rdata),
      .s_axil_rresp_o       (axil_rresp),
      .irq_o                (irq)
  );

  // Junk on unused inputs
  //
  // With junk set by the stimulus, every payload whose valid is low takes a new random
  // value each cycle, as do WSTRB, the two ignored address bits and the step field of a
  // result. The junk under a valid is held until the transfer, as AXI asks.
  localparam int unsigned ResStepLsb = 18;
  localparam int unsigned ResStepW = 2;
  localparam int unsigned JunkWords = (SenseW + 31) / 32;

  int unsigned               junk = 0;
  int unsigned               junk_rng = 1;
  logic        [ SenseW-1:0] sense_junk;
  logic        [ResultW-1:0] res_junk;
  logic        [ EventW-1:0] ev_junk;
  logic        [ LkReqW-1:0] lk_req_junk;
  logic        [ AxilAw-1:0] awaddr_junk;
  logic        [ AxilDw-1:0] wdata_junk;
  logic        [        3:0] wstrb_junk;
  logic        [ AxilAw-1:0] araddr_junk;

  function automatic logic [32*JunkWords-1:0] noise();
    logic [32*JunkWords-1:0] value;
    for (int unsigned i = 0; i < JunkWords; i++) value[32*i+:32] = rnd(junk_rng);
    return value;
  endfunction

  always @(posedge clk) begin
    if (!(sense_tvalid && !sense_tready)) sense_junk <= SenseW'(noise());
    if (!(res_valid && !res_ready)) res_junk <= ResultW'(noise());
    if (!(ev_valid && !ev_ready)) ev_junk <= EventW'(noise());
    if (!(lk_req_valid && !lk_req_ready)) lk_req_junk <= LkReqW'(noise());
    if (!(axil_awvalid && !axil_awready)) awaddr_junk <= AxilAw'(noise());
    if (!(axil_wvalid && !axil_wready)) begin
      wdata_junk <= AxilDw'(noise());
      wstrb_junk <= 4'(noise());
    end
    if (!(axil_arvalid && !axil_arready)) araddr_junk <= AxilAw'(noise());
  end

  // Cycles in which each unused input changed under junk, reported as cover points
  localparam int unsigned JunkPoints = 10;
  string junk_names[JunkPoints] = '{
      "junk_on_idle_sense",
      "junk_on_idle_result",
      "junk_on_idle_event",
      "junk_on_idle_lookup",
      "junk_on_idle_awaddr",
      "junk_on_idle_wdata",
      "junk_on_idle_araddr",
      "junk_on_wstrb",
      "junk_on_result_step",
      "junk_on_address_low_bits"
  };
  longint junk_hits[JunkPoints] = '{default: 0};
  logic [SenseW-1:0] idle_sense_q;
  logic [ResultW-1:0] idle_res_q;
  logic [EventW-1:0] idle_ev_q;
  logic [LkReqW-1:0] idle_lk_req_q;
  logic [AxilAw-1:0] idle_awaddr_q;
  logic [AxilDw-1:0] idle_wdata_q;
  logic [AxilAw-1:0] idle_araddr_q;
  logic [3:0] idle_wstrb_q;

  always @(posedge clk) begin
    if (junk != 0) begin
      if (!sense_tvalid && dut_sense != idle_sense_q) junk_hits[0]++;
      if (!res_valid && dut_res != idle_res_q) junk_hits[1]++;
      if (!ev_valid && dut_ev != idle_ev_q) junk_hits[2]++;
      if (!lk_req_valid && dut_lk_req != idle_lk_req_q) junk_hits[3]++;
      if (!axil_awvalid && dut_awaddr != idle_awaddr_q) junk_hits[4]++;
      if (!axil_wvalid && dut_wdata != idle_wdata_q) junk_hits[5]++;
      if (!axil_arvalid && dut_araddr != idle_araddr_q) junk_hits[6]++;
      if (dut_wstrb != idle_wstrb_q) junk_hits[7]++;
      if (res_valid && dut_res[ResStepLsb+:ResStepW] != res[ResStepLsb+:ResStepW]) junk_hits[8]++;
      if ((axil_awvalid && dut_awaddr[1:0] != axil_awaddr[1:0]) ||
          (axil_arvalid && dut_araddr[1:0] != axil_araddr[1:0]))
        junk_hits[9]++;
    end
    idle_sense_q  <= dut_sense;
    idle_res_q    <= dut_res;
    idle_ev_q     <= dut_ev;
    idle_lk_req_q <= dut_lk_req;
    idle_awaddr_q <= dut_awaddr;
    idle_wdata_q  <= dut_wdata;
    idle_araddr_q <= dut_araddr;
    idle_wstrb_q  <= dut_wstrb;
  end

  always_comb begin
    dut_sense  = {sense_tuser, sense_tlast, sense_tdata};
    dut_res    = res;
    dut_ev     = ev;
    dut_lk_req = lk_req;
    dut_awaddr = axil_awaddr;
    dut_wdata  = axil_wdata;
    dut_wstrb  = axil_wstrb;
    dut_araddr = axil_araddr;
    if (junk != 0) begin
      if (!sense_tvalid) dut_sense = sense_junk;
      if (!res_valid) dut_res = res_junk;
      else dut_res[ResStepLsb+:ResStepW] = res_junk[ResStepLsb+:ResStepW];
      if (!ev_valid) dut_ev = ev_junk;
      if (!lk_req_valid) dut_lk_req = lk_req_junk;
      if (!axil_awvalid) dut_awaddr = awaddr_junk;
      else dut_awaddr[1:0] = awaddr_junk[1:0];
      if (!axil_wvalid) dut_wdata = wdata_junk;
      dut_wstrb = wstrb_junk;
      if (!axil_arvalid) dut_araddr = araddr_junk;
      else dut_araddr[1:0] = araddr_junk[1:0];
    end
  end

  // Bus functional models
  vy_track_src #(
      .Width (SenseW),
      .Stream(2)
  ) u_sense (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(sense_tvalid),
      .ready_i(sense_tready),
      .data_o ({sense_tuser, sense_tlast, sense_tdata})
  );

  vy_track_src #(
      .Width (ResultW),
      .Stream(3)
  ) u_res (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(res_valid),
      .ready_i(res_ready),
      .data_o (res)
  );

  vy_track_src #(
      .Width (EventW),
      .Stream(4)
  ) u_ev (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(ev_valid),
      .ready_i(ev_ready),
      .data_o (ev)
  );

  vy_track_src #(
      .Width (LkReqW),
      .Stream(5)
  ) u_lk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_o(lk_req_valid),
      .ready_i(lk_req_ready),
      .data_o (lk_req)
  );

  vy_track_sink #(
      .Width (LkRspW),
      .Stream(6)
  ) u_rsp (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(lk_rsp_valid),
      .ready_o(lk_rsp_ready),
      .data_i (lk_rsp)
  );

  vy_axil_master #(
      .AddrW(AxilAw),
      .DataW(AxilDw)
  ) u_axil (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .awaddr_o (axil_awaddr),
      .wvalid_o (axil_wvalid),
      .wready_i (axil_wready),
      .wdata_o  (axil_wdata),
      .wstrb_o  (axil_wstrb),
      .bvalid_i (axil_bvalid),
      .bready_o (axil_bready),
      .bresp_i  (axil_bresp),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .araddr_o (axil_araddr),
      .rvalid_i (axil_rvalid),
      .rready_o (axil_rready),
      .rdata_i  (axil_rdata),
      .rresp_i  (axil_rresp)
  );

  vy_track_trace u_trace (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sense_tvalid_i(sense_tvalid),
      .sense_tready_i(sense_tready),
      .sense_tdata_i (dut_sense[AxisW-1:0]),
      .sense_tlast_i (dut_sense[AxisW]),
      .sense_tuser_i (dut_sense[SenseW-1-:SenseHdrW]),
      .res_valid_i   (res_valid),
      .res_ready_i   (res_ready),
      .res_i         (dut_res),
      .ev_valid_i    (ev_valid),
      .ev_ready_i    (ev_ready),
      .ev_i          (dut_ev),
      .lk_req_valid_i(lk_req_valid),
      .lk_req_ready_i(lk_req_ready),
      .lk_req_i      (dut_lk_req),
      .lk_rsp_valid_i(lk_rsp_valid),
      .lk_rsp_ready_i(lk_rsp_ready),
      .lk_rsp_i      (lk_rsp),
      .awvalid_i     (axil_awvalid),
      .awready_i     (axil_awready),
      .awaddr_i      (dut_awaddr),
      .wvalid_i      (axil_wvalid),
      .wready_i      (axil_wready),
      .wdata_i       (dut_wdata),
      .wstrb_i       (dut_wstrb),
      .bvalid_i      (axil_bvalid),
      .bready_i      (axil_bready),
      .bresp_i       (axil_bresp),
      .arvalid_i     (axil_arvalid),
      .arready_i     (axil_arready),
      .araddr_i      (dut_araddr),
      .rvalid_i      (axil_rvalid),
      .rready_i      (axil_rready),
      .rdata_i       (axil_rdata),
      .rresp_i       (axil_rresp),
      .irq_i         (irq),
      .finish_i      (trace_finish),
      .done_o        (trace_done)
  );

  vy_track_cover u_cover (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sense_tvalid_i(sense_tvalid),
      .sense_tready_i(sense_tready),
      .sense_tlast_i (dut_sense[AxisW]),
      .sense_tuser_i (dut_sense[SenseW-1-:SenseHdrW]),
      .res_valid_i   (res_valid),
      .res_ready_i   (res_ready),
      .res_i         (dut_res),
      .ev_valid_i    (ev_valid),
      .ev_ready_i    (ev_ready),
      .ev_i          (dut_ev),
      .lk_req_valid_i(lk_req_valid),
      .lk_req_ready_i(lk_req_ready),
      .lk_req_i      (dut_lk_req),
      .lk_rsp_valid_i(lk_rsp_valid),
      .lk_rsp_ready_i(lk_rsp_ready),
      .lk_rsp_i      (lk_rsp),
      .awvalid_i     (axil_awvalid),
      .awready_i     (axil_awready),
      .awaddr_i      (dut_awaddr),
      .wvalid_i      (axil_wvalid),
      .wready_i      (axil_wready),
      .wdata_i       (dut_wdata),
      .arvalid_i     (axil_arvalid),
      .arready_i     (axil_arready),
      .araddr_i      (dut_araddr),
      .rvalid_i      (axil_rvalid),
      .rready_i      (axil_rready),
      .rdata_i       (axil_rdata),
      .irq_i         (irq)
  );

  // Stimulus plan. The file is a list of segments, each opened by a reset, and every
  // line after a segment line belongs to one thread of that segment.
  class segment_c;
    int unsigned reset_cycles = 4;
    int unsigned drain = 64;
    string cut_label = "";
    longint cut_delay = 0;
    string sense[$];
    string res[$];
    string ev[$];
    string lk[$];
    string rsp[$];
    string axil[$];
  endclass

  segment_c segments[$];
  int unsigned seed = 1;
  longint watchdog = 200000;
  longint start = 0;

  function automatic void load(string path);
    int fd;
    string line;
    string thread;
    string rest;
    int split;
    int lineno = 0;
    segment_c current = null;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open the stimulus %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      lineno++;
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'd13)) begin
        line = line.substr(0, line.len() - 2);
      end
      if (line.len() == 0 || line[0] == "#") continue;
      split = 0;
      while (split < line.len() && line[split] != " ") split++;
      thread = line.substr(0, split - 1);
      rest   = split + 1 < line.len() ? line.substr(split + 1, line.len() - 1) : "";
      case (thread)
        "seed": void'($sscanf(rest, "%d", seed));
        "watchdog": void'($sscanf(rest, "%d", watchdog));
        "junk": void'($sscanf(rest, "%d", junk));
        "segment": begin
          current = new();
          void'($sscanf(rest, "%d %d", current.reset_cycles, current.drain));
          segments.push_back(current);
        end
        default: begin
          if (current == null) $fatal(1, "%s:%0d: thread line before any segment", path, lineno);
          case (thread)
            "cut": void'($sscanf(rest, "%s %d", current.cut_label, current.cut_delay));
            "sense": current.sense.push_back(rest);
            "res": current.res.push_back(rest);
            "ev": current.ev.push_back(rest);
            "lk": current.lk.push_back(rest);
            "rsp": current.rsp.push_back(rest);
            "axil": current.axil.push_back(rest);
            default: $fatal(1, "%s:%0d: unknown thread '%s'", path, lineno, thread);
          endcase
        end
      endcase
    end
    $fclose(fd);
    if (segments.size() == 0) $fatal(1, "%s: no segment", path);
  endfunction

  function automatic string first_word(string line);
    int split = 0;
    while (split < line.len() && line[split] != " ") split++;
    return line.substr(0, split - 1);
  endfunction

  // Marks are cycles of the last handshake of a thread, or of the thread's own
  // time when it has none. "wait L d" continues so that the next drive is sampled in
  // cycle mark(L) + d.
  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic wait_mark(string label, longint delay);
    while (!events.exists(label)) @(negedge clk);
    wait_until(events[label] + delay);
  endtask

  task automatic common_op(string thread, string line, longint last_handshake);
    string  op;
    string  label;
    longint value;
    op = first_word(line);
    case (op)
      "idle": begin
        void'($sscanf(line, "%s %d", op, value));
        repeat (int'(value)) @(negedge clk);
      end
      "at": begin
        void'($sscanf(line, "%s %d", op, value));
        wait_until(start + value);
      end
      "mark": begin
        void'($sscanf(line, "%s %s", op, label));
        mark(label, last_handshake >= start ? last_handshake : cycle);
      end
      "wait": begin
        void'($sscanf(line, "%s %s %d", op, label, value));
        wait_mark(label, value);
      end
      default: $fatal(1, "%s thread: unknown line '%s'", thread, line);
    endcase
  endtask

  // Sense lines: "gaps busy max long_permille long_max" sets the beat gaps,
  // "pgaps busy max" the gaps before a page, "page" starts a page and
  // "b tuser tlast tdata" is one beat
  int unsigned page_busy = 100;
  int unsigned page_gap_max = 1;

  task automatic sense_thread(segment_c s);
    bit first = 1'b0;
    foreach (s.sense[i]) begin
      string line = s.sense[i];
      string op = first_word(line);
      int unsigned a;
      int unsigned b;
      int unsigned c;
      int unsigned d;
      logic [SenseHdrW-1:0] tuser;
      logic [3:0] tlast;
      logic [AxisW-1:0] tdata;
      case (op)
        "b": begin
          int unsigned gap;
          void'($sscanf(line, "%s %h %h %h", op, tuser, tlast, tdata));
          if (first)
            gap = rnd(u_sense.rng) % 100 < page_busy ? 0 : rnd_range(u_sense.rng, 1, page_gap_max);
          else gap = u_sense.random_gap();
          u_sense.send({tuser, tlast[0], tdata}, gap);
          first = 1'b0;
        end
        "page":  first = 1'b1;
        "gaps": begin
          void'($sscanf(line, "%s %d %d %d %d", op, a, b, c, d));
          u_sense.set_gaps(a, b, c, d);
        end
        "pgaps": begin
          void'($sscanf(line, "%s %d %d", op, a, b));
          page_busy = a;
          page_gap_max = b == 0 ? 1 : b;
        end
        default: common_op("sense", line, u_sense.last_accept);
      endcase
    end
  endtask

  // Lines of the result, event and lookup threads: "s payload [gap]" sends one item
  // after the gap, a random one when left out, and "gaps busy max long long_max" sets
  // the random gaps
  task automatic item_thread(string name, string lines[$], int unsigned which);
    foreach (lines[i]) begin
      string line = lines[i];
      string op = first_word(line);
      logic [63:0] payload;
      int gap;
      int unsigned a;
      int unsigned b;
      int unsigned c;
      int unsigned d;
      int count;
      case (op)
        "s": begin
          count = $sscanf(line, "%s %h %d", op, payload, gap);
          case (which)
            0: u_res.send(ResultW'(payload), count > 2 ? gap : u_res.random_gap());
            1: u_ev.send(EventW'(payload), count > 2 ? gap : u_ev.random_gap());
            default: u_lk.send(LkReqW'(payload), count > 2 ? gap : u_lk.random_gap());
          endcase
        end
        "gaps": begin
          void'($sscanf(line, "%s %d %d %d %d", op, a, b, c, d));
          case (which)
            0: u_res.set_gaps(a, b, c, d);
            1: u_ev.set_gaps(a, b, c, d);
            default: u_lk.set_gaps(a, b, c, d);
          endcase
        end
        default:
        common_op(
            name, line,
            which == 0 ? u_res.last_accept : which == 1 ? u_ev.last_accept : u_lk.last_accept);
      endcase
    end
  endtask

  // Response ready: "high", "low" or "random high_percent long_permille min max",
  // kept until the next such line
  task automatic rsp_thread(segment_c s);
    foreach (s.rsp[i]) begin
      string line = s.rsp[i];
      string op = first_word(line);
      int unsigned a;
      int unsigned b;
      int unsigned c;
      int unsigned d;
      case (op)
        "high":  u_rsp.set_high();
        "low":   u_rsp.set_low();
        "random": begin
          void'($sscanf(line, "%s %d %d %d %d", op, a, b, c, d));
          u_rsp.set_random(a, b, c, d);
        end
        default: common_op("rsp", line, -1);
      endcase
    end
  endtask

  // Register lines: "w addr data", "r addr", "wr addr data raddr [after]" (a write and
  // a read at once, or the read after that many cycles), "poll addr mask value tries"
  // and "delay max" for the channel delays
  longint axil_last = -1;

  task automatic axil_write(logic [AxilAw-1:0] addr, logic [AxilDw-1:0] data);
    logic [1:0] resp;
    int unsigned aw_delay = rnd_range(u_axil.rng, 0, u_axil.max_delay);
    int unsigned w_delay = rnd_range(u_axil.rng, 0, u_axil.max_delay);
    int unsigned b_delay = rnd_range(u_axil.rng, 0, u_axil.max_delay);
    fork
      u_axil.send_aw(addr, aw_delay);
      u_axil.send_w(data, w_delay);
      u_axil.take_b(b_delay, resp);
    join
    axil_last = u_axil.aw_cycle > u_axil.w_cycle ? u_axil.aw_cycle : u_axil.w_cycle;
  endtask

  task automatic axil_read(logic [AxilAw-1:0] addr, output logic [AxilDw-1:0] data);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    axil_last = u_axil.ar_cycle;
  endtask

  task automatic axil_thread(segment_c s);
    foreach (s.axil[i]) begin
      string line = s.axil[i];
      string op = first_word(line);
      logic [AxilAw-1:0] addr;
      logic [AxilAw-1:0] read_addr;
      logic [AxilDw-1:0] data;
      logic [AxilDw-1:0] mask;
      logic [AxilDw-1:0] want;
      logic [AxilDw-1:0] seen;
      int unsigned tries;
      case (op)
        "w": begin
          void'($sscanf(line, "%s %h %h", op, addr, data));
          axil_write(addr, data);
        end
        "r": begin
          void'($sscanf(line, "%s %h", op, addr));
          axil_read(addr, seen);
        end
        "wr": begin
          int unsigned after = 0;
          void'($sscanf(line, "%s %h %h %h %d", op, addr, data, read_addr, after));
          fork
            axil_write(addr, data);
            begin
              repeat (after) @(negedge clk);
              axil_read(read_addr, seen);
            end
          join
        end
        "poll": begin
          void'($sscanf(line, "%s %h %h %h %d", op, addr, mask, want, tries));
          do begin
            axil_read(addr, seen);
            if (tries == 0) begin
              fail($sformatf(
                   "register 0x%03h still reads 0x%08h, waiting for 0x%08h under 0x%08h",
                   addr,
                   seen,
                   want,
                   mask
                   ));
              break;
            end
            tries--;
          end while ((seen & mask) !== want);
        end
        "delay": void'($sscanf(line, "%s %d", op, u_axil.max_delay));
        default: common_op("axil", line, axil_last);
      endcase
    end
  endtask

  // Threads that were cut by a reset leave their outputs where they were
  function automatic void quiet();
    u_sense.stop();
    u_res.stop();
    u_ev.stop();
    u_lk.stop();
    u_axil.awvalid_o = 1'b0;
    u_axil.wvalid_o = 1'b0;
    u_axil.arvalid_o = 1'b0;
    u_axil.bready_o = 1'b0;
    u_axil.rready_o = 1'b0;
    u_axil.aw_done = 0;
    u_axil.w_done = 0;
    u_axil.b_done = 0;
    u_axil.ar_done = 0;
    u_axil.r_done = 0;
  endfunction

  // Entered at time 0 or just after a falling edge. The reset covers reset_cycles
  // samples, and every thread starts at once, so inputs can be offered in reset.
  task automatic run_segment(segment_c s);
    events.delete();
    rst_n = 1'b0;
    start = cycle + longint'(s.reset_cycles);
    axil_last = -1;
    fork
      begin
        fork
          begin
            repeat (s.reset_cycles) @(negedge clk);
            rst_n = 1'b1;
          end
          sense_thread(s);
          item_thread("res", s.res, 0);
          item_thread("ev", s.ev, 1);
          item_thread("lk", s.lk, 2);
          rsp_thread(s);
          axil_thread(s);
        join
      end
      begin
        if (s.cut_label != "") wait_mark(s.cut_label, s.cut_delay);
        else forever @(negedge clk);
      end
    join_any
    disable fork;
    quiet();
    if (s.cut_label == "") begin
      u_rsp.set_high();
      repeat (s.drain) @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("[%0d] ERROR watchdog: the run did not finish within %0d cycles", cycle, watchdog);
      $fatal(1, "watchdog");
    end
  end

  // Reset falls just after time 0, so that an asynchronous reset sees an edge
  initial begin
    string stimulus;
    string trace;
    rst_n = 1'b1;
    #1ps;
    rst_n = 1'b0;
    if (!$value$plusargs("stimulus=%s", stimulus)) $fatal(1, "no +stimulus=FILE");
    if (!$value$plusargs("trace=%s", trace)) $fatal(1, "no +trace=FILE");
    load(stimulus);
    u_sense.seed(seed);
    u_res.seed(seed);
    u_ev.seed(seed);
    u_lk.seed(seed);
    u_rsp.seed(seed);
    u_axil.seed(seed);
    junk_rng = seed_for(seed, 8);
    u_trace.open(trace);

    foreach (segments[i]) run_segment(segments[i]);

    trace_finish = 1'b1;
    wait (trace_done);
    #1ps;
    u_cover.report();
    foreach (junk_names[i]) $display("COVER %s %0d", junk_names[i], junk_hits[i]);
    if (errors != 0) $fatal(1, "%0d testbench errors", errors);
    $display("DONE %0d samples, %0d trace lines", u_trace.n, u_trace.lines);
    $finish;
  end

endmodule
