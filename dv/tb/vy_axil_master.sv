// AXI4-Lite master with independent, randomly delayed channels.
module vy_axil_master
  import vy_tb_pkg::*;
#(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    output logic             awvalid_o,
    input  logic             awready_i,
    output logic [AddrW-1:0] awaddr_o,
    output logic             wvalid_o,
    input  logic             wready_i,
    output logic [DataW-1:0] wdata_o,
    output logic [      3:0] wstrb_o,
    input  logic             bvalid_i,
    output logic             bready_o,
    input  logic [      1:0] bresp_i,
    output logic             arvalid_o,
    input  logic             arready_i,
    output logic [AddrW-1:0] araddr_o,
    input  logic             rvalid_i,
    output logic             rready_o,
    input  logic [DataW-1:0] rdata_i,
    input  logic [      1:0] rresp_i
);

  int unsigned rng = 0;
  int unsigned max_delay = 3;

  // Address and data channels are accepted, and response expected, counts
  int aw_done = 0;
  int w_done = 0;
  int b_done = 0;
  int ar_done = 0;
  int r_done = 0;

  // Cycle of the last accepted address or data beat
  longint aw_cycle = -1;
  longint w_cycle = -1;
  longint ar_cycle = -1;

  function automatic void seed(int unsigned value);
    rng = seed_for(value, 1);
  endfunction

  initial begin
    awvalid_o = 1'b0;
    wvalid_o  = 1'b0;
    arvalid_o = 1'b0;
    bready_o  = 1'b0;
    rready_o  = 1'b0;
    awaddr_o  = '0;
    wdata_o   = '0;
    wstrb_o   = '0;
    araddr_o  = '0;
  end

  // Channel drivers, entered and left just after a falling edge. Inputs are driven
  // there and sampled a moment later, so that the rising edge sees settled values.
  task automatic send_aw(logic [AddrW-1:0] addr, int unsigned delay);
    bit accepted;
    repeat (delay) @(negedge clk_i);
    awvalid_o = 1'b1;
    awaddr_o  = addr;
    do begin
      #1ps;
      accepted = awready_i;
      aw_cycle = cycle;
      @(negedge clk_i);
    end while (!accepted);
    awvalid_o = 1'b0;
    awaddr_o  = AddrW'(rnd(rng));
    aw_done++;
    progress();
  endtask

  task automatic send_w(logic [DataW-1:0] data, int unsigned delay);
    bit accepted;
    repeat (delay) @(negedge clk_i);
    wvalid_o = 1'b1;
    wdata_o  = data;
    wstrb_o  = 4'hf;
    do begin
      #1ps;
      accepted = wready_i;
      w_cycle  = cycle;
      @(negedge clk_i);
    end while (!accepted);
    wvalid_o = 1'b0;
    wdata_o  = DataW'(rnd(rng));
    wstrb_o  = 4'(rnd(rng));
    w_done++;
    progress();
  endtask

  task automatic take_b(int unsigned delay, output logic [1:0] resp);
    bit accepted;
    repeat (delay) @(negedge clk_i);
    bready_o = 1'b1;
    do begin
      #1ps;
      accepted = bvalid_i;
      resp = bresp_i;
      @(negedge clk_i);
    end while (!accepted);
    bready_o = 1'b0;
    b_done++;
    progress();
  endtask

  task automatic send_ar(logic [AddrW-1:0] addr, int unsigned delay);
    bit accepted;
    repeat (delay) @(negedge clk_i);
    arvalid_o = 1'b1;
    araddr_o  = addr;
    do begin
      #1ps;
      accepted = arready_i;
      ar_cycle = cycle;
      @(negedge clk_i);
    end while (!accepted);
    arvalid_o = 1'b0;
    araddr_o  = AddrW'(rnd(rng));
    ar_done++;
    progress();
  endtask

  task automatic take_r(int unsigned delay, output logic [DataW-1:0] data, output logic [1:0] resp);
    bit accepted;
    repeat (delay) @(negedge clk_i);
    rready_o = 1'b1;
    do begin
      #1ps;
      accepted = rvalid_i;
      data = rdata_i;
      resp = rresp_i;
      @(negedge clk_i);
    end while (!accepted);
    rready_o = 1'b0;
    r_done++;
    progress();
  endtask

  // Call from just after a falling edge
  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [1:0] expected_resp);
    logic [1:0] resp;
    int unsigned aw_delay = rnd_range(rng, 0, max_delay);
    int unsigned w_delay = rnd_range(rng, 0, max_delay);
    int unsigned b_delay = rnd_range(rng, 0, max_delay);
    fork
      send_aw(addr, aw_delay);
      send_w(data, w_delay);
      take_b(b_delay, resp);
    join
    if (resp !== expected_resp)
      fail(
          $sformatf(
          "AXI write 0x%04h <= 0x%08h: expected resp %0d, seen %0d", addr, data, expected_resp, resp
          ));
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    int unsigned ar_delay = rnd_range(rng, 0, max_delay);
    int unsigned r_delay = rnd_range(rng, 0, max_delay);
    fork
      send_ar(addr, ar_delay);
      take_r(r_delay, data, resp);
    join
  endtask

  // Protocol checks on the slave side
  logic             b_valid_q = '0;
  logic             b_ready_q = '0;
  logic [      1:0] b_resp_q = '0;
  logic             r_valid_q = '0;
  logic             r_ready_q = '0;
  logic [      1:0] r_resp_q = '0;
  logic [DataW-1:0] r_data_q = '0;

  always @(negedge clk_i) begin
    #1ps;
    if (!rst_ni) begin
      if (awready_i !== 1'b0 || wready_i !== 1'b0 || bvalid_i !== 1'b0 || arready_i !== 1'b0 ||
          rvalid_i !== 1'b0)
        fail("AXI4-Lite ready or valid output not low during reset");
      b_valid_q = 1'b0;
      r_valid_q = 1'b0;
    end else begin
      if (b_valid_q && !b_ready_q && (bvalid_i !== 1'b1 || bresp_i !== b_resp_q))
        fail("AXI4-Lite B channel changed before it was accepted");
      if (r_valid_q && !r_ready_q && (rvalid_i !== 1'b1 || rresp_i !== r_resp_q || rdata_i !== r_data_q))
        fail("AXI4-Lite R channel changed before it was accepted");
      if (bvalid_i === 1'b1 && !b_valid_q && (b_done >= aw_done || b_done >= w_done))
        fail("AXI4-Lite B valid before both AW and W were accepted");
      if (rvalid_i === 1'b1 && !r_valid_q && r_done >= ar_done)
        fail("AXI4-Lite R valid before AR was accepted");
      if ($isunknown({awready_i, wready_i, bvalid_i, arready_i, rvalid_i}))
        fail("AXI4-Lite handshake output unknown");
      b_valid_q = bvalid_i;
      b_ready_q = bready_o;
      b_resp_q  = bresp_i;
      r_valid_q = rvalid_i;
      r_ready_q = rready_o;
      r_resp_q  = rresp_i;
      r_data_q  = rdata_i;
    end
  end

endmodule
