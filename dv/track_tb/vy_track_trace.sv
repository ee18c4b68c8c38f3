// Trace of every port of vy_track, one sample per rising edge, for the tracker model.
module vy_track_trace
  import vy_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 sense_tvalid_i,
    input logic                 sense_tready_i,
    input logic [    AxisW-1:0] sense_tdata_i,
    input logic                 sense_tlast_i,
    input logic [SenseHdrW-1:0] sense_tuser_i,

    input logic               res_valid_i,
    input logic               res_ready_i,
    input logic [ResultW-1:0] res_i,
    input logic               ev_valid_i,
    input logic               ev_ready_i,
    input logic [ EventW-1:0] ev_i,

    input logic              lk_req_valid_i,
    input logic              lk_req_ready_i,
    input logic [LkReqW-1:0] lk_req_i,
    input logic              lk_rsp_valid_i,
    input logic              lk_rsp_ready_i,
    input logic [LkRspW-1:0] lk_rsp_i,

    input logic              awvalid_i,
    input logic              awready_i,
    input logic [AxilAw-1:0] awaddr_i,
    input logic              wvalid_i,
    input logic              wready_i,
    input logic [AxilDw-1:0] wdata_i,
    input logic [       3:0] wstrb_i,
    input logic              bvalid_i,
    input logic              bready_i,
    input logic [       1:0] bresp_i,
    input logic              arvalid_i,
    input logic              arready_i,
    input logic [AxilAw-1:0] araddr_i,
    input logic              rvalid_i,
    input logic              rready_i,
    input logic [AxilDw-1:0] rdata_i,
    input logic [       1:0] rresp_i,

    input logic irq_i,

    // Set after a falling edge, the next sample is the last and carries END
    input  logic finish_i,
    output logic done_o
);

  int fd = 0;
  longint n = 0;
  longint lines = 0;

  logic rst_q;
  logic [9:0] in_q;
  logic [10:0] out_q;
  logic rsp_valid_q = 1'b0;
  logic [LkRspW-1:0] rsp_q = '0;

  initial done_o = 1'b0;

  function automatic void open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write the trace %s", path);
  endfunction

  function automatic void put(string text);
    $fwrite(fd, "%0d %s\n", n, text);
    lines++;
  endfunction

  function automatic string bits(logic [10:0] value, int unsigned count);
    string text = "";
    for (int unsigned i = count; i > 0; i--)
    text = {text, value[i-1] === 1'b1 ? "1" : "0", i > 1 ? " " : ""};
    return text;
  endfunction

  always @(posedge clk_i) begin
    logic [ 9:0] in_now;
    logic [10:0] out_now;
    if (fd != 0 && !done_o) begin
      in_now = {
        sense_tvalid_i,
        res_valid_i,
        ev_valid_i,
        lk_req_valid_i,
        lk_rsp_ready_i,
        awvalid_i,
        wvalid_i,
        bready_i,
        arvalid_i,
        rready_i
      };
      out_now = {
        sense_tready_i,
        res_ready_i,
        ev_ready_i,
        lk_req_ready_i,
        lk_rsp_valid_i,
        awready_i,
        wready_i,
        bvalid_i,
        arready_i,
        rvalid_i,
        irq_i
      };

      // Levels
      if (n == 0 || rst_ni !== rst_q) put($sformatf("RST %0d", rst_ni === 1'b1));
      if (n == 0 || in_now !== in_q) put({"IN ", bits({1'b0, in_now}, 10)});
      if (n == 0 || out_now !== out_q) put({"OUT ", bits(out_now, 11)});

      // Stream handshakes
      if (sense_tvalid_i && sense_tready_i)
        put($sformatf("SENSE %0h %0d %0h", sense_tuser_i, sense_tlast_i, sense_tdata_i));
      if (res_valid_i && res_ready_i) put($sformatf("RES %0h", res_i));
      if (ev_valid_i && ev_ready_i) put($sformatf("EV %0h", ev_i));
      if (lk_req_valid_i && lk_req_ready_i) put($sformatf("LKREQ %0h", lk_req_i));
      if (lk_rsp_valid_i && lk_rsp_ready_i) put($sformatf("LKRSP %0h", lk_rsp_i));
      if (lk_rsp_valid_i && (!rsp_valid_q || lk_rsp_i !== rsp_q))
        put($sformatf("RSPDATA %0h", lk_rsp_i));

      // AXI4-Lite handshakes
      if (awvalid_i && awready_i) put($sformatf("AW %0h", awaddr_i));
      if (wvalid_i && wready_i) put($sformatf("W %0h %0h", wdata_i, wstrb_i));
      if (bvalid_i && bready_i) put($sformatf("B %0h", bresp_i));
      if (arvalid_i && arready_i) put($sformatf("AR %0h", araddr_i));
      if (rvalid_i && rready_i) put($sformatf("R %0h %0h", rdata_i, rresp_i));

      if (finish_i) begin
        put("END");
        $fclose(fd);
        done_o = 1'b1;
      end

      // Flushed every sample, so that a run stopped by an assertion keeps its trace
      $fflush(fd);
      rst_q = rst_ni;
      in_q = in_now;
      out_q = out_now;
      rsp_valid_q = lk_rsp_valid_i === 1'b1;
      rsp_q = lk_rsp_i;
      n++;
    end
  end

endmodule
