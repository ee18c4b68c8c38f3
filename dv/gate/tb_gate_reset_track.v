// Reset from X of the synthesized vy_track netlist, in plain Verilog for Icarus.
`timescale 1ns / 1ps

module tb_gate_reset_track;

  localparam HalfPeriod = 1.1765;
  localparam ResetCycles = 16;
  localparam Blocks = 2048;
  localparam SweepCycles = Blocks + 4;
  localparam ResponseCycles = 16;
  localparam StreamCycles = 16;
  localparam BeatsPerPage = 72;

  localparam IdAddr = 12'h000;
  localparam IdValue = 32'h5654_0100;
  localparam CtrlAddr = 12'h004;
  localparam StatusAddr = 12'h008;
  localparam IrqStatusAddr = 12'h00C;
  localparam IrqEnableAddr = 12'h010;
  localparam TblBlockAddr = 12'h040;
  localparam TblCmdAddr = 12'h044;
  localparam TblW0Addr = 12'h050;
  localparam TblW3Addr = 12'h05C;
  localparam CntReadsAddr = 12'h080;
  localparam CntDropsAddr = 12'h084;
  localparam CntResultsAddr = 12'h088;
  localparam CntEventsAddr = 12'h08C;
  localparam CntLookupsAddr = 12'h090;
  localparam CntBadAddr = 12'h09C;
  localparam SweepDone = 32'h0000_0008;
  localparam DefaultField = 32'h0400_0000;
  localparam RespOkay = 2'd0;

  reg          clk;
  reg          rst_n;

  reg          sense_tvalid;
  wire         sense_tready;
  reg  [127:0] sense_tdata;
  reg          sense_tlast;
  reg  [ 30:0] sense_tuser;
  reg          res_valid;
  wire         res_ready;
  reg  [ 32:0] res;
  reg          ev_valid;
  wire         ev_ready;
  reg  [ 16:0] ev;
  reg          lk_req_valid;
  wire         lk_req_ready;
  reg  [ 27:0] lk_req;
  wire         lk_rsp_valid;
  reg          lk_rsp_ready;
  wire [ 67:0] lk_rsp;

  reg          axil_awvalid;
  wire         axil_awready;
  reg  [ 11:0] axil_awaddr;
  reg          axil_wvalid;
  wire         axil_wready;
  reg  [ 31:0] axil_wdata;
  reg  [  3:0] axil_wstrb;
  wire         axil_bvalid;
  reg          axil_bready;
  wire [  1:0] axil_bresp;
  reg          axil_arvalid;
  wire         axil_arready;
  reg  [ 11:0] axil_araddr;
  wire         axil_rvalid;
  reg          axil_rready;
  wire [ 31:0] axil_rdata;
  wire [  1:0] axil_rresp;
  wire         irq;

  integer      cycle;
  integer      errors;
  integer      checked;
  integer      wait_cycles;
  integer      responses;
  integer      lookups;
  integer      t;

  vy_track u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .s_axis_sense_tvalid_i(sense_tvalid),
      .s_axis_sense_tready_o(sense_tready),
      .s_axis_sense_tdata_i (sense_tdata),
      .s_axis_sense_tlast_i (sense_tlast),
      .s_axis_sense_tuser_i (sense_tuser),
      .res_valid_i          (res_valid),
      .res_ready_o          (res_ready),
      .res_i                (res),
      .ev_valid_i           (ev_valid),
      .ev_ready_o           (ev_ready),
      .ev_i                 (ev),
      .lk_req_valid_i       (lk_req_valid),
      .lk_req_ready_o       (lk_req_ready),
      .lk_req_i             (lk_req),
      .lk_rsp_valid_o       (lk_rsp_valid),
      .lk_rsp_ready_i       (lk_rsp_ready),
      .lk_rsp_o             (lk_rsp),
      .s_axil_awvalid_i     (axil_awvalid),
      .s_axil_awready_o     (axil_awready),
      .s_axil_awaddr_i      (axil_awaddr),
      .s_axil_wvalid_i      (axil_wvalid),
      .s_axil_wready_o      (axil_wready),
      .s_axil_wdata_i       (axil_wdata),
      .s_axil_wstrb_i       (axil_wstrb),
      .s_axil_bvalid_o      (axil_bvalid),
      .s_axil_bready_i      (axil_bready),
      .s_axil_bresp_o       (axil_bresp),
      .s_axil_arvalid_i     (axil_arvalid),
      .s_axil_arready_o     (axil_arready),
      .s_axil_araddr_i      (axil_araddr),
      .s_axil_rvalid_o      (axil_rvalid),
      .s_axil_rready_i      (axil_rready),
      .s_axil_rdata_o       (axil_rdata),
      .s_axil_rresp_o       (axil_rresp),
      .irq_o                (irq)
  );

  // Control outputs
  wire [3:0] stream_ready = {sense_tready, res_ready, ev_ready, lk_req_ready};
  wire [10:0] valid_ready = {
    stream_ready,
    lk_rsp_valid,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    irq
  };

  task report;
    input [8*64-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 20)
        $display(
            "ERROR cycle %0d (t %0d, rst_n %b): %0s (sense_tready %b res_ready %b ev_ready %b lk_req_ready %b lk_rsp_valid %b awready %b wready %b bvalid %b bresp %b arready %b rvalid %b rresp %b irq %b)",
            cycle,
            t,
            rst_n,
            what,
            sense_tready,
            res_ready,
            ev_ready,
            lk_req_ready,
            lk_rsp_valid,
            axil_awready,
            axil_wready,
            axil_bvalid,
            axil_bresp,
            axil_arready,
            axil_rvalid,
            axil_rresp,
            irq
        );
    end
  endtask

  task known;
    input [8*64-1:0] name;
    input value;
    begin
      if (value !== 1'b0 && value !== 1'b1) report(name);
    end
  endtask

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle t of the interface. Cycle 0 is the one in which reset is released, which
  // ends at the first rising edge that samples rst_n high.
  always @(posedge clk or negedge rst_n)
    if (!rst_n) t <= 0;
    else t <= t + 1;

  // Every control output is checked late in every cycle from the first clock edge
  // on. In reset every valid and ready is low. The reset sweep keeps the streaming
  // readies low in cycles 0 to Blocks + 3, and its SWEEP_DONE, enabled during the
  // sweep, raises irq_o in the next cycle together with the readies.
  always @(negedge clk) begin
    #(HalfPeriod / 4);
    if (cycle > 0) begin
      checked = checked + 1;
      known("s_axis_sense_tready_o X or Z", sense_tready);
      known("res_ready_o X or Z", res_ready);
      known("ev_ready_o X or Z", ev_ready);
      known("lk_req_ready_o X or Z", lk_req_ready);
      known("lk_rsp_valid_o X or Z", lk_rsp_valid);
      known("s_axil_awready_o X or Z", axil_awready);
      known("s_axil_wready_o X or Z", axil_wready);
      known("s_axil_bvalid_o X or Z", axil_bvalid);
      known("s_axil_bresp_o X or Z", ^axil_bresp);
      known("s_axil_arready_o X or Z", axil_arready);
      known("s_axil_rvalid_o X or Z", axil_rvalid);
      known("s_axil_rresp_o X or Z", ^axil_rresp);
      known("irq_o X or Z", irq);
      if (lk_rsp_valid === 1'b1) known("lk_rsp_o X or Z under valid", ^lk_rsp);
      if (axil_rvalid === 1'b1) known("s_axil_rdata_o X or Z under valid", ^axil_rdata);
      if (!rst_n && valid_ready !== 11'b0) report("valid, ready or irq high in reset");
      if (rst_n && t < SweepCycles) begin
        if (stream_ready !== 4'b0) report("stream ready high during the reset sweep");
        if (irq !== 1'b0) report("irq_o high during the reset sweep");
      end
      if (rst_n && t == SweepCycles) begin
        if (stream_ready !== 4'b1111) report("stream readies not high after the reset sweep");
        if (irq !== 1'b1) report("irq_o not high after the reset sweep");
      end
    end
  end

  // Lookup responses, taken with ready held high
  reg [67:0] rsp_seen[0:3];
  always @(negedge clk) begin
    #(HalfPeriod / 4);
    if (rst_n && lk_rsp_valid === 1'b1 && lk_rsp_ready === 1'b1) begin
      if (responses < 4) rsp_seen[responses] = lk_rsp;
      responses = responses + 1;
    end
  end

  // Every input but the clock and reset is X in reset, and every payload is X
  // whenever its valid is low. WSTRB, the two low address bits and the step of a
  // result are X throughout, because the block ignores them.
  initial begin
    sense_tvalid = 1'bx;
    sense_tdata  = {128{1'bx}};
    sense_tlast  = 1'bx;
    sense_tuser  = {31{1'bx}};
    res_valid    = 1'bx;
    res          = {33{1'bx}};
    ev_valid     = 1'bx;
    ev           = {17{1'bx}};
    lk_req_valid = 1'bx;
    lk_req       = {28{1'bx}};
    lk_rsp_ready = 1'bx;
    axil_awvalid = 1'bx;
    axil_awaddr  = 12'hxxx;
    axil_wvalid  = 1'bx;
    axil_wdata   = 32'hxxxx_xxxx;
    axil_wstrb   = 4'hx;
    axil_bready  = 1'bx;
    axil_arvalid = 1'bx;
    axil_araddr  = 12'hxxx;
    axil_rready  = 1'bx;
  end

  task idle_inputs;
    begin
      sense_tvalid = 1'b0;
      res_valid    = 1'b0;
      ev_valid     = 1'b0;
      lk_req_valid = 1'b0;
      lk_rsp_ready = 1'b1;
      axil_awvalid = 1'b0;
      axil_wvalid  = 1'b0;
      axil_bready  = 1'b1;
      axil_arvalid = 1'b0;
      axil_rready  = 1'b1;
    end
  endtask

  // Inputs change at the falling edge and are sampled a little later, which is what
  // the next rising edge will see. An idle slave has every address and data ready
  // high.
  task idle_slave;
    begin
      #(HalfPeriod / 8);
      if ({axil_awready, axil_wready, axil_arready} !== 3'b111)
        report("AWREADY, WREADY or ARREADY low while the slave is idle");
    end
  endtask

  task read_register;
    input [11:0] addr;
    output [31:0] data;
    output [1:0] resp;
    output ok;
    reg address_done;
    begin
      @(negedge clk);
      idle_slave;
      axil_arvalid = 1'b1;
      axil_araddr  = {addr[11:2], 2'bxx};
      wait_cycles  = 0;
      ok           = 1'b0;
      while (axil_arvalid && wait_cycles < ResponseCycles) begin
        #(HalfPeriod / 8);
        address_done = axil_arready === 1'b1;
        @(negedge clk);
        if (address_done) begin
          axil_arvalid = 1'b0;
          axil_araddr  = 12'hxxx;
        end
        wait_cycles = wait_cycles + 1;
      end
      while (!ok && wait_cycles < 2 * ResponseCycles) begin
        #(HalfPeriod / 8);
        ok   = axil_rvalid === 1'b1;
        data = axil_rdata;
        resp = axil_rresp;
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      axil_arvalid = 1'b0;
      axil_araddr  = 12'hxxx;
    end
  endtask

  task write_register;
    input [11:0] addr;
    input [31:0] data;
    output [1:0] resp;
    output ok;
    reg address_done;
    reg data_done;
    begin
      @(negedge clk);
      idle_slave;
      axil_awvalid = 1'b1;
      axil_awaddr  = {addr[11:2], 2'bxx};
      axil_wvalid  = 1'b1;
      axil_wdata   = data;
      wait_cycles  = 0;
      ok           = 1'b0;
      while ((axil_awvalid || axil_wvalid) && wait_cycles < ResponseCycles) begin
        #(HalfPeriod / 8);
        address_done = axil_awvalid && axil_awready === 1'b1;
        data_done    = axil_wvalid && axil_wready === 1'b1;
        @(negedge clk);
        if (address_done) begin
          axil_awvalid = 1'b0;
          axil_awaddr  = 12'hxxx;
        end
        if (data_done) begin
          axil_wvalid = 1'b0;
          axil_wdata  = 32'hxxxx_xxxx;
        end
        wait_cycles = wait_cycles + 1;
      end
      while (!ok && wait_cycles < 2 * ResponseCycles) begin
        #(HalfPeriod / 8);
        ok   = axil_bvalid === 1'b1;
        resp = axil_bresp;
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      axil_awvalid = 1'b0;
      axil_wvalid  = 1'b0;
      axil_awaddr  = 12'hxxx;
      axil_wdata   = 32'hxxxx_xxxx;
    end
  endtask

  reg [31:0] read_data;
  reg [ 1:0] resp;
  reg        ok;

  task expect_read;
    input [11:0] addr;
    input [31:0] value;
    begin
      read_register(addr, read_data, resp, ok);
      if (!ok) begin
        $display("no response to a read of 0x%03h", addr);
        report("register read without response");
      end else if (resp !== RespOkay || read_data !== value) begin
        $display("0x%03h reads %h with response %b, expected %h", addr, read_data, resp, value);
        report("register read");
      end
    end
  endtask

  task expect_write;
    input [11:0] addr;
    input [31:0] value;
    begin
      write_register(addr, value, resp, ok);
      if (!ok) begin
        $display("no response to a write of 0x%03h", addr);
        report("register write without response");
      end else if (resp !== RespOkay) begin
        $display("write of 0x%03h gets response %b", addr, resp);
        report("register write");
      end
    end
  endtask

  // One transfer on a stream, valid held until ready
  task send_result;
    input [32:0] value;
    reg done;
    begin
      @(negedge clk);
      res_valid   = 1'b1;
      res         = value;
      wait_cycles = 0;
      done        = 1'b0;
      while (!done && wait_cycles < StreamCycles) begin
        #(HalfPeriod / 8);
        done = res_ready === 1'b1;
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (!done) report("decode result not taken");
      res_valid = 1'b0;
      res       = {33{1'bx}};
    end
  endtask

  task send_event;
    input [16:0] value;
    reg done;
    begin
      @(negedge clk);
      ev_valid    = 1'b1;
      ev          = value;
      wait_cycles = 0;
      done        = 1'b0;
      while (!done && wait_cycles < StreamCycles) begin
        #(HalfPeriod / 8);
        done = ev_ready === 1'b1;
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (!done) report("block event not taken");
      ev_valid = 1'b0;
      ev       = {17{1'bx}};
    end
  endtask

  task send_lookup;
    input [27:0] value;
    reg done;
    begin
      @(negedge clk);
      lk_req_valid = 1'b1;
      lk_req       = value;
      wait_cycles  = 0;
      done         = 1'b0;
      while (!done && wait_cycles < StreamCycles) begin
        #(HalfPeriod / 8);
        done = lk_req_ready === 1'b1;
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (!done) report("lookup not taken");
      else lookups = lookups + 1;
      lk_req_valid = 1'b0;
      lk_req       = {28{1'bx}};
    end
  endtask

  // One step-0 page of block 3, page type 0, with its beats back to back
  task send_page;
    integer beat;
    reg done;
    begin
      @(negedge clk);
      beat = 0;
      wait_cycles = 0;
      while (beat < BeatsPerPage && wait_cycles < BeatsPerPage + StreamCycles) begin
        sense_tvalid = 1'b1;
        sense_tuser  = {8'd0, 3'd0, 2'd0, 2'd0, 16'd3};
        sense_tlast  = beat == BeatsPerPage - 1;
        sense_tdata  = {4{beat[7:0] * 32'h0101_0101 ^ 32'h9e37_79b9}};
        #(HalfPeriod / 8);
        done = sense_tready === 1'b1;
        @(negedge clk);
        if (done) beat = beat + 1;
        wait_cycles = wait_cycles + 1;
      end
      if (beat != BeatsPerPage) report("strobe page not taken");
      sense_tvalid = 1'b0;
      sense_tdata  = {128{1'bx}};
      sense_tlast  = 1'bx;
      sense_tuser  = {31{1'bx}};
    end
  endtask

  task finish_part;
    input [8*16-1:0] part;
    begin
      @(negedge clk);
      #(HalfPeriod / 2);
      if (errors == 0) $display("PASS gate reset %0s: %0d cycles checked, errors=0", part, checked);
      else $display("FAIL gate reset %0s: %0d cycles checked, errors=%0d", part, checked, errors);
      errors  = 0;
      checked = 0;
    end
  endtask

  initial begin
    cycle     = 0;
    errors    = 0;
    checked   = 0;
    responses = 0;
    lookups   = 0;

    // Every flop and macro output starts at X, and reset falls ahead of the first
    // clock edge
    rst_n     = 1'b1;
    #(HalfPeriod / 4);
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    idle_inputs;
    #(HalfPeriod / 2);
    rst_n = 1'b1;

    // During the sweep: the ID, busy, SWEEP_DONE enabled and the block enabled, so
    // that irq_o and the readies rise when it ends
    expect_read(IdAddr, IdValue);
    expect_read(StatusAddr, 32'd1);
    expect_write(IrqEnableAddr, SweepDone);
    expect_write(CtrlAddr, 32'd1);
    expect_read(IrqStatusAddr, 32'd0);
    while (t < SweepCycles + 8) @(posedge clk);
    expect_read(StatusAddr, 32'd0);
    expect_read(IrqStatusAddr, SweepDone);
    expect_write(IrqStatusAddr, SweepDone);
    finish_part("track_sweep");

    // First accesses after the sweep, on blocks that it wrote
    send_lookup({2'd1, 2'd1, 16'd5, 8'ha5});
    send_lookup({2'd2, 2'd2, 16'd2047, 8'h3c});
    send_result({12'd0, 1'b0, 2'bxx, 2'd0, 16'd7});
    send_event({1'b1, 16'd9});
    send_page;
    expect_write(TblBlockAddr, 32'd2047);
    expect_write(TblCmdAddr, 32'd1);
    expect_read(TblW0Addr, DefaultField);
    expect_read(TblW3Addr, DefaultField);
    expect_read(CntReadsAddr, 32'd1);
    expect_read(CntDropsAddr, 32'd0);
    expect_read(CntResultsAddr, 32'd1);
    expect_read(CntEventsAddr, 32'd1);
    expect_read(CntLookupsAddr, 32'd2);
    expect_read(CntBadAddr, 32'd0);
    expect_read(IrqStatusAddr, 32'd0);
    repeat (8) @(posedge clk);

    // Step offsets of the reset on offset 0, confidence 0 and nothing pending
    if (responses != lookups) begin
      $display("%0d lookup responses for %0d lookups", responses, lookups);
      report("lookup responses");
    end
    if (rsp_seen[0] !== {4'd0, 8'h00, 8'h00, 8'h00, 8'h00, 8'h0c, 8'h00, 8'hf4, 8'ha5}) begin
      $display("lookup of block 5 answered %h", rsp_seen[0]);
      report("lookup response");
    end
    if (rsp_seen[1] !== {4'd0, 8'h18, 8'h10, 8'h08, 8'h00, 8'hf8, 8'hf0, 8'he8, 8'h3c}) begin
      $display("lookup of block 2047 answered %h", rsp_seen[1]);
      report("lookup response");
    end
    if (irq !== 1'b0) report("irq_o high after SWEEP_DONE was cleared");
    finish_part("track_access");
    $finish;
  end

endmodule
