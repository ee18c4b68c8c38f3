// Top-level testbench of vy_nbldpc, driven by one vector directory of the model.
module tb_top;
  import vy_pkg::*;
  import vy_tb_pkg::*;

  localparam realtime HalfPeriod = 1.1765ns;
  localparam int unsigned DrainCycles = 3000;
  localparam longint SetupBound = 40000;
  localparam longint PollCycles = 25000;
  localparam longint ScriptBound = 400000;

  logic                     clk;
  logic                     rst_n;

  logic                     s_axis_tvalid;
  logic                     s_axis_tready;
  logic        [ AxisW-1:0] s_axis_tdata;
  logic                     s_axis_tlast;
  page_hdr_t                s_axis_tuser;
  logic                     m_axis_tvalid;
  logic                     m_axis_tready;
  logic        [ AxisW-1:0] m_axis_tdata;
  logic                     m_axis_tlast;
  logic                     m_axis_tuser;
  logic                     rd_req_valid;
  logic                     rd_req_ready;
  rd_req_t                  rd_req;
  logic                     rd_rsp_valid;
  logic                     rd_rsp_ready;
  rd_rsp_t                  rd_rsp;

  logic                     axil_awvalid;
  logic                     axil_awready;
  logic        [AxilAw-1:0] axil_awaddr;
  logic                     axil_wvalid;
  logic                     axil_wready;
  logic        [AxilDw-1:0] axil_wdata;
  logic        [       3:0] axil_wstrb;
  logic                     axil_bvalid;
  logic                     axil_bready;
  logic        [       1:0] axil_bresp;
  logic                     axil_arvalid;
  logic                     axil_arready;
  logic        [AxilAw-1:0] axil_araddr;
  logic                     axil_rvalid;
  logic                     axil_rready;
  logic        [AxilDw-1:0] axil_rdata;
  logic        [       1:0] axil_rresp;
  logic                     irq;

  int unsigned              seed = 0;
  int unsigned              rng = 0;
  longint                   watchdog_bound = 0;
  bit                       watching = 0;

  // Job-flow cases
  `include "tb_flow.svh"

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  vy_nbldpc u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tlast_i  (s_axis_tlast),
      .s_axis_tuser_i  (s_axis_tuser),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i (m_axis_tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tuser_o  (m_axis_tuser),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_rsp_valid_i  (rd_rsp_valid),
      .rd_rsp_ready_o  (rd_rsp_ready),
      .rd_rsp_i        (rd_rsp),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (axil_wstrb),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .irq_o           (irq)
  );

  vy_chan_bfm u_chan (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_o(s_axis_tvalid),
      .s_axis_tready_i(s_axis_tready),
      .s_axis_tdata_o (s_axis_tdata),
      .s_axis_tlast_o (s_axis_tlast),
      .s_axis_tuser_o (s_axis_tuser),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_ready_i (rd_rsp_ready),
      .rd_rsp_o       (rd_rsp)
  );

  vy_axis_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(m_axis_tvalid && !vy_flow_pkg::flow_mode),
      .tready_o(m_axis_tready),
      .tdata_i (m_axis_tdata),
      .tlast_i (m_axis_tlast),
      .tuser_i (m_axis_tuser)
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

`ifndef VY_GATE
  vy_cover u_cover (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Properties of the syndrome proof
  bind vy_synd_acc vy_synd_acc_check u_acc_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .squash_i   (squash_i),
      .test_i     (s3_last_q),
      .test_dpar_i(s3_dpar_q),
      .acc_i      (acc_q),
      .syn_valid_i(syn_valid_o),
      .syn_zero_i (syn_zero_o)
  );

  bind vy_sched_ctrl vy_sched_ctrl_check u_ctrl_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dec_start_i      (dec_start_o),
      .syn_valid_i      (syn_valid_i),
      .syn_zero_i       (syn_zero_i),
      .dec_end_valid_i  (dec_end_valid_o),
      .dec_end_success_i(dec_end_o.success),
      .busy_i           (busy_q),
      .hold_i           (hold_q),
      .hold_success_i   (hold_success_q)
  );
`else
  // A netlist keeps none of the signals that the cover points and proof checkers watch
  $info("gate-level build: vy_cover, vy_cover_ecn and the proof checkers are left out");
`endif

  // Setup sequence. Lines are "W addr data [resp]", "R addr data mask [resp]" and
  // "P addr data mask", a read repeated until the masked value matches. Addresses and
  // data are hex, a response is given by name or number and is OKAY when left out.
  function automatic logic [1:0] to_resp(line_t tokens, int position);
    string name;
    if (tokens.size() <= position) return 2'd0;
    name = tokens[position].toupper();
    if (name == "OKAY") return 2'd0;
    if (name == "EXOKAY") return 2'd1;
    if (name == "SLVERR") return 2'd2;
    if (name == "DECERR") return 2'd3;
    return 2'(to_num(tokens[position]));
  endfunction

  function automatic void shadow_write(logic [AxilAw-1:0] addr, logic [AxilDw-1:0] data);
    case (addr)
      16'h004: epoch = data[11:8];
      16'h018: begin
        iter_max[0] = int'(data[5:0]);
        iter_max[1] = int'(data[13:8]);
        iter_max[2] = int'(data[21:16]);
      end
      16'h028: for (int k = 0; k < 3; k++) ofs_step1[k] = data[8*k+:8];
      16'h02c: for (int k = 0; k < 4; k++) ofs_step2[k] = data[8*k+:8];
      16'h030: for (int k = 0; k < 3; k++) ofs_step2[4+k] = data[8*k+:8];
      default: ;
    endcase
  endfunction

  task automatic register_line(line_t tokens, string where);
    string op = tokens[0].toupper();
    logic [AxilAw-1:0] addr;
    logic [AxilDw-1:0] want;
    logic [AxilDw-1:0] mask;
    logic [AxilDw-1:0] data;
    logic [1:0] want_resp;
    logic [1:0] resp;
    if (tokens.size() < (op == "W" ? 3 : 4)) $fatal(1, "%s: too few fields", where);
    addr = AxilAw'(to_hex(tokens[1]));
    want = AxilDw'(to_hex(tokens[2]));
    if (op == "W") begin
      want_resp = to_resp(tokens, 3);
      u_axil.write(addr, want, want_resp);
      if (want_resp == 2'd0) shadow_write(addr, want);
    end else if (op == "R") begin
      mask = AxilDw'(to_hex(tokens[3]));
      want_resp = to_resp(tokens, 4);
      u_axil.read(addr, data, resp);
      if (resp !== want_resp || (data & mask) !== (want & mask))
        fail($sformatf(
             "%s: 0x%04h reads 0x%08h resp %0d, expected 0x%08h resp %0d",
             where,
             addr,
             data & mask,
             resp,
             want & mask,
             want_resp
             ));
    end else if (op == "P") begin
      longint deadline = cycle + PollCycles;
      mask = AxilDw'(to_hex(tokens[3]));
      do begin
        u_axil.read(addr, data, resp);
        if (cycle > deadline) begin
          fail($sformatf(
               "%s: 0x%04h still reads 0x%08h, waiting for 0x%08h",
               where,
               addr,
               data & mask,
               want & mask
               ));
          break;
        end
      end while ((data & mask) !== (want & mask) || resp !== 2'd0);
    end else begin
      $fatal(1, "%s: unknown operation '%s'", where, tokens[0]);
    end
  endtask

  task automatic run_setup();
    line_t lines[$];
    if (load_lines("setup.txt", lines) < 0) $fatal(1, "cannot open %s/setup.txt", vector_dir);
    foreach (lines[i]) register_line(lines[i], $sformatf("setup line %0d", i + 1));
  endtask

  // Directed scripts. Every line of script.txt is one action, run in order. A line
  // that starts with '&' runs in the background until the next JOIN. Register lines
  // are those of setup.txt, the others are:
  //   PAGE label header page beats [change_beat header2] [nolast]
  //   RSP label tag error epoch
  //   REQ label tag step [limit]
  //   NOREQ, WAIT cycles, AT label offset, MARK label, PKTS count [limit]
  //   OUT 0|1|last, IRQ 0|1, AXIDELAY cycles, RESET cycles, JOIN, AFTER cycles action
  //   CYCLE aw|w|b|ar|r|rsp|tready|status|event label offset [last_offset],
  //   ORDER packet packet..., REQREADY 0|1
  // CYCLE checks that the last transfer on a port, or a named event, fell in the cycle
  // of the label plus the offset, or up to the label plus last_offset. The label of CYCLE and AT can also be a port, and
  // tready stands for the last cycle in which s_axis_tready_o rose. status is the last
  // status-beat handshake on m_axis. ORDER takes indices of expect.txt and checks that
  // those packets arrived in that order. OUT sets m_axis_tready_i from the cycle in
  // which it runs. 0 holds every beat and last holds status beats only, so that a
  // decode packet leaves its payload and keeps its status beat.
  logic [AxisW-1:0] page_beats[$];
  int background = 0;
  bit script_trace = 0;
  longint b_cycle = -1;
  longint r_cycle = -1;
  longint tready_rise = -1;
  bit tready_seen = 1'b0;

  // Response handshakes and the last rise of input ready, labelled like the master's
  // address and data handshakes
  always @(negedge clk) begin
    #1ps;
    if (axil_bvalid && axil_bready) b_cycle = cycle;
    if (axil_rvalid && axil_rready) r_cycle = cycle;
    if (s_axis_tready === 1'b1 && !tready_seen) tready_rise = cycle;
    tready_seen = s_axis_tready === 1'b1;
  end

  // Input ready. A beat stays in the input register from its acceptance to the next
  // cycle with ready high, so the register's state follows from the port. Ready must be
  // low while the block is disabled, and high while it is enabled with an empty
  // register (the channel model checks it in reset). A CTRL write is accepted with the
  // later of its AW and W handshakes and executes in the next cycle. The interface does
  // not say whether ready follows it in that cycle or one later, so both values are
  // allowed in the execution cycle.
  localparam logic [AxilAw-1:0] CtrlAddr = AxilAw'('h004);
  bit in_held = 1'b0;
  bit enable_now = 1'b0;
  bit enable_before = 1'b0;
  longint ctrl_written = -1;
  bit aw_held = 1'b0;
  bit w_held = 1'b0;
  logic [AxilAw-1:0] aw_held_addr;
  logic [AxilDw-1:0] w_held_data;
  bit settled;
  bit may_take;
  bit must_take;

  always @(negedge clk) begin
    #1ps;
    if (rst_n !== 1'b1) begin
      in_held = 1'b0;
      enable_now = 1'b0;
      enable_before = 1'b0;
      aw_held = 1'b0;
      w_held = 1'b0;
    end else begin
      settled   = cycle > ctrl_written + 1;
      may_take  = settled ? enable_now : enable_now || enable_before;
      must_take = settled ? enable_now : enable_now && enable_before;
      if (s_axis_tready !== 1'b0 && !may_take)
        fail("s_axis_tready_o not low while CTRL.enable is low");
      if (s_axis_tready !== 1'b1 && must_take && !in_held)
        fail("s_axis_tready_o not high while the block is enabled and its input register is empty");
      in_held = (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) ||
          (in_held && s_axis_tready !== 1'b1);

      // Writes to CTRL
      if (axil_awvalid && axil_awready) begin
        aw_held = 1'b1;
        aw_held_addr = axil_awaddr;
      end
      if (axil_wvalid && axil_wready) begin
        w_held = 1'b1;
        w_held_data = axil_wdata;
      end
      if (aw_held && w_held) begin
        if (aw_held_addr == CtrlAddr) begin
          enable_before = enable_now;
          enable_now = w_held_data[0];
          ctrl_written = cycle;
        end
        aw_held = 1'b0;
        w_held  = 1'b0;
      end
    end
  end

  function automatic longint port_cycle(string name);
    case (name)
      "aw": return u_axil.aw_cycle;
      "w": return u_axil.w_cycle;
      "b": return b_cycle;
      "ar": return u_axil.ar_cycle;
      "r": return r_cycle;
      "rsp": return u_chan.last_rsp_cycle;
      "tready": return tready_rise;
      "status": return u_sink.status_cycle;
      default: return event_cycle(name);
    endcase
  endfunction

  function automatic int script_int(line_t tokens, int position, int fallback);
    if (tokens.size() <= position) return fallback;
    return int'(to_num(tokens[position]));
  endfunction

  task automatic script_page(line_t tokens, string where);
    page_hdr_t header;
    page_hdr_t changed;
    int first;
    int beats;
    int change_at;
    bit last_flag = 1'b1;
    longint accepted;
    header = page_hdr_t'(to_hex(tokens[2]));
    first = int'(to_num(tokens[3])) * BeatsPerPage;
    beats = int'(to_num(tokens[4]));
    change_at = beats;
    changed = header;
    if (tokens.size() > 5 && tokens[tokens.size()-1] == "nolast") last_flag = 1'b0;
    if (tokens.size() > 6 && tokens[5] != "nolast") begin
      change_at = int'(to_num(tokens[5]));
      changed   = page_hdr_t'(to_hex(tokens[6]));
    end
    if (first + BeatsPerPage > page_beats.size()) $fatal(1, "%s: no page %s", where, tokens[3]);
    for (int b = 0; b < beats; b++) begin
      u_chan.send_beat(page_beats[first+b%BeatsPerPage], last_flag && b == beats - 1,
                       b < change_at ? header : changed, accepted);
      if (b == 0) begin
        mark({tokens[1], ".first"}, accepted);
        vy_flow_pkg::note($sformatf("PL %0d %s", accepted, tokens[1]));
      end
    end
    mark(tokens[1], accepted);
  endtask

  task automatic script_request(line_t tokens, string where);
    int tag = int'(to_num(tokens[2]));
    int step = int'(to_num(tokens[3]));
    longint deadline = cycle + longint'(script_int(tokens, 4, 60000));
    while (u_chan.script_requests.size() == 0 && cycle < deadline) @(negedge clk);
    if (u_chan.script_requests.size() == 0) begin
      fail($sformatf("%s: no read request for tag %0d step %0d", where, tag, step));
      return;
    end
    if (u_chan.script_requests[0].tag != tag || u_chan.script_requests[0].step != step)
      fail($sformatf(
           "%s: read request for tag %0d step %0d, expected tag %0d step %0d",
           where,
           u_chan.script_requests[0].tag,
           u_chan.script_requests[0].step,
           tag,
           step
           ));
    mark(tokens[1], u_chan.script_requests[0].at);
    void'(u_chan.script_requests.pop_front());
  endtask

  task automatic script_order(line_t tokens, string where);
    longint previous = -1;
    for (int k = 1; k < tokens.size(); k++) begin
      int index = int'(to_num(tokens[k]));
      if (index >= vy_scoreboard::expected.size() || !vy_scoreboard::expected[index].received) begin
        fail($sformatf("%s: packet %0d has not arrived", where, index));
        return;
      end
      if (vy_scoreboard::expected[index].first_beat <= previous)
        fail($sformatf(
             "%s: %s arrived at cycle %0d, before the packet listed ahead of it (cycle %0d)",
             where,
             vy_scoreboard::describe(
                 index
             ),
             vy_scoreboard::expected[index].first_beat,
             previous
             ));
      previous = vy_scoreboard::expected[index].first_beat;
    end
  endtask

  // Read request ready, held low to queue requests in the block. The channel model
  // drives ready high in script mode, so the script overrides it from here.
  task automatic script_request_ready(bit ready);
    if (!ready) begin
      force u_chan.rd_req_ready_o = 1'b0;
    end else begin
      force u_chan.rd_req_ready_o = 1'b1;
      @(posedge clk);
      release u_chan.rd_req_ready_o;
    end
  endtask

  task automatic script_reset(int cycles);
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    u_chan.script_requests.delete();
    #(HalfPeriod / 2);
    rst_n = 1'b1;
    mark("reset_end", cycle);
  endtask

  task automatic script_action(line_t tokens, string where);
    string op = tokens[0].toupper();
    if (script_trace) begin
      string text = "";
      foreach (tokens[k]) text = {text, " ", tokens[k]};
      $display("[%0d] %s:%s", cycle, where, text);
    end
    case (op)
      "W", "R", "P": register_line(tokens, where);
      "PAGE": script_page(tokens, where);
      "RSP": begin
        rd_rsp_t rsp;
        rsp.tag   = TagW'(to_num(tokens[2]));
        rsp.error = to_num(tokens[3]) != 0;
        rsp.epoch = EpochW'(to_num(tokens[4]));
        u_chan.send_response(rsp);
        mark(tokens[1], u_chan.last_rsp_cycle);
      end
      "REQ": script_request(tokens, where);
      "NOREQ": begin
        if (u_chan.script_requests.size() != 0)
          fail($sformatf(
               "%s: read request for tag %0d step %0d at cycle %0d",
               where,
               u_chan.script_requests[0].tag,
               u_chan.script_requests[0].step,
               u_chan.script_requests[0].at
               ));
      end
      "WAIT": repeat (int'(to_num(tokens[1]))) @(negedge clk);
      "AT": begin
        longint due = port_cycle(tokens[1]) + longint'(to_num(tokens[2]));
        if (cycle > due) fail($sformatf("%s: cycle %0d already past %0d", where, cycle, due));
        while (cycle < due) @(negedge clk);
      end
      "MARK": mark(tokens[1], cycle);
      "PKTS": begin
        int count = int'(to_num(tokens[1]));
        longint deadline = cycle + longint'(script_int(tokens, 2, 60000));
        while (vy_scoreboard::received < count && cycle < deadline) @(negedge clk);
        if (vy_scoreboard::received < count)
          fail($sformatf(
               "%s: %0d packets by cycle %0d, expected %0d",
               where,
               vy_scoreboard::received,
               cycle,
               count
               ));
      end
      "IRQ": if (irq !== (to_num(tokens[1]) != 0)) fail($sformatf("%s: irq_o is %b", where, irq));
      "VALID":
      if (m_axis_tvalid !== (to_num(tokens[1]) != 0))
        fail($sformatf("%s: m_axis_tvalid_o is %b", where, m_axis_tvalid));
      "OUT": begin
        out_hold_last = tokens[1] == "last";
        out_hold = !out_hold_last && to_num(tokens[1]) == 0;
      end
      "AFTER": begin
        line_t rest = tokens;
        repeat (int'(to_num(tokens[1]))) @(negedge clk);
        rest.pop_front();
        rest.pop_front();
        script_action(rest, where);
      end
      "AXIDELAY": u_axil.max_delay = int'(to_num(tokens[1]));
      "RESET": script_reset(int'(to_num(tokens[1])));
      "JOIN": while (background > 0) @(negedge clk);
      "CYCLE": begin
        string  what = tokens[1];
        longint base = port_cycle(tokens[2]);
        longint want = base + longint'(to_num(tokens[3]));
        longint want_last = base + longint'(script_int(tokens, 4, int'(to_num(tokens[3]))));
        longint seen = port_cycle(what);
        string  last = want_last > want ? $sformatf(" to %0d", want_last) : "";
        if (seen < want || seen > want_last)
          fail($sformatf("%s: %s at cycle %0d, expected %0d%s", where, what, seen, want, last));
      end
      "ORDER": script_order(tokens, where);
      "REQREADY": script_request_ready(to_num(tokens[1]) != 0);
      default: $fatal(1, "%s: unknown action '%s'", where, tokens[0]);
    endcase
    if (script_trace && (op == "PAGE" || op == "REQ" || op == "RSP"))
      $display("[%0d] %s: %s at cycle %0d", cycle, where, tokens[1], events[tokens[1]]);
    progress();
  endtask

  task automatic run_script();
    line_t lines[$];
    line_t beats[$];
    if (load_lines("script.txt", lines) < 0) $fatal(1, "cannot open %s/script.txt", vector_dir);
    if (load_lines("pages.txt", beats) < 0) $fatal(1, "cannot open %s/pages.txt", vector_dir);
    foreach (beats[i]) page_beats.push_back(AxisW'(to_hex(beats[i][0])));
    foreach (lines[i]) begin
      line_t tokens = lines[i];
      string where = $sformatf("script line %0d", i + 1);
      if (tokens[0] == "&") begin
        tokens.pop_front();
        background++;
        fork
          begin
            script_action(tokens, where);
            background--;
          end
        join_none
        #0;
      end else begin
        script_action(tokens, where);
      end
    end
    while (background > 0) @(negedge clk);
  endtask

  // Summary
  function automatic void finish_run(string reason);
    string counts;
    string latency;
    if (reason != "") fail(reason);
    if (vy_latency::skipped != "") latency = {"skipped (", vy_latency::skipped, ")"};
    else latency = $sformatf("%0d checked %0d off", vy_latency::checked, vy_latency::deviations);
    counts = $sformatf(
        "case=%s seed=%0d packets=%0d/%0d matched=%0d mismatched=%0d unexpected=%0d",
        case_name,
        seed,
        vy_scoreboard::received,
        vy_scoreboard::expected.size(),
        vy_scoreboard::matched,
        vy_scoreboard::mismatched,
        vy_scoreboard::unexpected
    );
    counts = $sformatf(
        "%s latency=%s%s cycles=%0d errors=%0d",
        counts,
        latency,
        vy_latency::figures(),
        cycle,
        errors
    );
    if (errors == 0) begin
      $display("PASS %s", counts);
      $finish;
    end else begin
      $display("FAIL %s", counts);
      $fatal(1, "testbench found %0d errors", errors);
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (watching && cycle - last_progress > watchdog_bound) begin
      watching = 1'b0;
      vy_scoreboard::final_check();
      finish_run($sformatf(
                 "no progress for %0d cycles (in %0d, out %0d beats, %0d requests)",
                 watchdog_bound,
                 u_chan.beats_sent,
                 u_sink.beats_accepted,
                 u_chan.requests_seen
                 ));
    end
  end

  // Reset is asserted by an edge ahead of the first clock, so that every flop with an
  // asynchronous reset sees it whatever its random initial value
  initial begin
    rst_n = 1'b1;
    #(HalfPeriod / 4);
    rst_n = 1'b0;
  end

  initial begin
    string option;
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = vector_dir;
    if ($value$plusargs("in_gap=%s", option)) in_gap_random = option == "random";
    if ($value$plusargs("out_ready=%s", option)) out_ready_random = option == "random";
    script_mode = has_file("script.txt");
    script_trace = $test$plusargs("script_trace");
    rng = seed_for(seed, 0);
    u_axil.seed(seed);
    u_sink.seed(seed);
    u_chan.load(seed);
    vy_scoreboard::load();
    vy_latency::load();
    watchdog_bound = SetupBound;

    // Reset, released away from the rising edge
    repeat (rnd_range(rng, 3, 40)) @(posedge clk);
    @(negedge clk);
    #(HalfPeriod / 2);
    rst_n = 1'b1;
    progress();
    watching = 1'b1;
    @(negedge clk);

    run_setup();
    if (vy_flow_pkg::flow_mode) run_flow();
    // Scripts with a job-flow plan leave a port trace for its checker
    if (script_mode && has_file("model.json")) flow_trace_start();
    watchdog_bound = vy_latency::progress_bound(u_chan.max_gap) + (out_ready_random ? 4000 : 0);
    if (script_mode) watchdog_bound = ScriptBound;
    else u_chan.start();

    if (script_mode) run_script();
    else while (!(vy_scoreboard::all_received() && u_chan.all_served())) @(negedge clk);

    // No packet or request may follow
    repeat (DrainCycles) @(negedge clk);
    watching = 1'b0;
    vy_flow_pkg::note($sformatf("END %0d", cycle));
    vy_flow_pkg::close_trace();
    vy_scoreboard::final_check();
    u_chan.final_check();
    u_sink.final_check();
    if (script_mode) vy_latency::run_timeline();
    else vy_latency::run();
    finish_run("");
  end

endmodule
