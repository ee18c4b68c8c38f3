// AXI4-Lite slave of the register file. It holds one write (AW and W in either
// order) and one read at a time, decodes each address when it is accepted, and
// hands the access to vy_regs_file in the cycle after its last handshake, where it
// executes. A read of a profile entry waits while the commit engine uses the table
// read port, and a profile-entry write accepted meanwhile waits behind it, so every
// read returns the value at its acceptance.
module vy_regs_axil
  import vy_pkg::*;
  import vy_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic              s_axil_awvalid_i,
  output logic              s_axil_awready_o,
  input  logic [AxilAw-1:0] s_axil_awaddr_i,
  input  logic              s_axil_wvalid_i,
  output logic              s_axil_wready_o,
  input  logic [AxilDw-1:0] s_axil_wdata_i,
  input  logic [       3:0] s_axil_wstrb_i,
  output logic              s_axil_bvalid_o,
  input  logic              s_axil_bready_i,
  output logic [       1:0] s_axil_bresp_o,
  input  logic              s_axil_arvalid_i,
  output logic              s_axil_arready_o,
  input  logic [AxilAw-1:0] s_axil_araddr_i,
  output logic              s_axil_rvalid_o,
  input  logic              s_axil_rready_i,
  output logic [AxilDw-1:0] s_axil_rdata_o,
  output logic [       1:0] s_axil_rresp_o,

  output logic                  wr_valid_o,
  output reg_req_t              wr_req_o,
  output logic     [AxilDw-1:0] wr_data_o,
  input  logic     [       1:0] wr_resp_i,

  output logic                  rd_valid_o,
  output reg_req_t              rd_req_o,
  input  logic     [AxilDw-1:0] rd_data_i,
  input  logic     [       1:0] rd_resp_i,
  input  logic                  table_free_i,
  input  logic     [AxilDw-1:0] table_rdata_i
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also holds the readies low and disables assertions

  // Write channel
  logic                  aw_pend_q;
  reg_req_t              aw_req_q;
  logic                  w_pend_q;
  logic     [AxilDw-1:0] w_data_q;
  logic                  bvalid_q;
  logic     [       1:0] bresp_q;
  logic                  wr_hold;
  logic                  wr_exec;

  // Read channel
  logic                  ar_pend_q;
  reg_req_t              ar_req_q;
  logic                  ar_ram_q;
  logic                  rvalid_q;
  logic     [AxilDw-1:0] rdata_q;
  logic     [       1:0] rresp_q;
  logic                  rd_table;
  logic                  rd_ram;
  logic                  rd_exec;

  // AXI4-Lite handshakes
  // Readies are low while in reset
  assign s_axil_awready_o = rst_ni && !aw_pend_q && !bvalid_q;
  assign s_axil_wready_o = rst_ni && !w_pend_q && !bvalid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_arready_o = rst_ni && !ar_pend_q && !ar_ram_q && !rvalid_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  // Profile-entry reads go to the table port when the commit engine leaves it free
  assign rd_table = ar_pend_q && (ar_req_q.sel == RegProfEntry);
  assign rd_ram = rd_table && table_free_i;
  assign rd_exec = ar_pend_q && !rd_table;

  // Hold a table write while a table read waits for the port. Only a read accepted
  // no later than the write can be waiting here, and it must see the old entry. In
  // the cycle the read goes out both run, and the RAM returns the old word.
  assign wr_hold = rd_table && !table_free_i && (aw_req_q.sel == RegProfEntry);
  assign wr_exec = aw_pend_q && w_pend_q && !wr_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pend_q <= 1'b0;
      aw_req_q  <= '0;
      w_pend_q  <= 1'b0;
      w_data_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_pend_q <= 1'b1;
        aw_req_q  <= decode_req(s_axil_awaddr_i[AxilAw-1:2]);
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_pend_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
      end
      if (wr_exec) begin
        aw_pend_q <= 1'b0;
        w_pend_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= wr_resp_i;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_pend_q <= 1'b0;
      ar_req_q  <= '0;
      ar_ram_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      ar_ram_q <= rd_ram;
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_pend_q <= 1'b1;
        ar_req_q  <= decode_req(s_axil_araddr_i[AxilAw-1:2]);
      end
      if (rd_exec || rd_ram) begin
        ar_pend_q <= 1'b0;
      end
      if (rd_exec) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_data_i;
        rresp_q  <= rd_resp_i;
      end else if (ar_ram_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= table_rdata_i;
        rresp_q  <= RespOkay;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // WSTRB and the byte address bits are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_wstrb_i, s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // To the register file
  assign wr_valid_o = wr_exec;
  assign wr_req_o = aw_req_q;
  assign wr_data_o = w_data_q;
  assign rd_valid_o = rd_exec || rd_ram;
  assign rd_req_o = ar_req_q;

  // Requests accepted and not yet answered, counted from the handshakes alone
  logic       aw_hs;
  logic       w_hs;
  logic       b_hs;
  logic       ar_hs;
  logic       r_hs;
  logic [1:0] aw_open_q;
  logic [1:0] w_open_q;
  logic [1:0] ar_open_q;

  assign aw_hs = s_axil_awvalid_i && s_axil_awready_o;
  assign w_hs  = s_axil_wvalid_i && s_axil_wready_o;
  assign b_hs  = s_axil_bvalid_o && s_axil_bready_i;
  assign ar_hs = s_axil_arvalid_i && s_axil_arready_o;
  assign r_hs  = s_axil_rvalid_o && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + 2'(aw_hs) - 2'(b_hs);
      w_open_q  <= w_open_q + 2'(w_hs) - 2'(b_hs);
      ar_open_q <= ar_open_q + 2'(ar_hs) - 2'(r_hs);
    end
  end

  // One request in flight per channel, so responses come in acceptance order
  `VY_PROVE(a_aw_one, aw_open_q <= 2'd1)
  `VY_PROVE(a_w_one, w_open_q <= 2'd1)
  `VY_PROVE(a_ar_one, ar_open_q <= 2'd1)

  // Every open request is held by the slave, none dropped or doubled
  `VY_PROVE(a_aw_open, aw_open_q == 2'(aw_pend_q) + 2'(bvalid_q))
  `VY_PROVE(a_w_open, w_open_q == 2'(w_pend_q) + 2'(bvalid_q))
  `VY_PROVE(a_ar_open, ar_open_q == 2'(ar_pend_q) + 2'(ar_ram_q) + 2'(rvalid_q))

  // No response without a request
  `VY_PROVE(a_b_request, !s_axil_bvalid_o || ((aw_open_q != '0) && (w_open_q != '0)))
  `VY_PROVE(a_r_request, !s_axil_rvalid_o || (ar_open_q != '0))

  // Valid and payload held until ready
  logic [AxilDw+1:0] r_payload;

  assign r_payload = {s_axil_rdata_o, s_axil_rresp_o};

  `VY_PROVE(a_b_hold, !$past(rst_ni && s_axil_bvalid_o && !s_axil_bready_i)
            || (s_axil_bvalid_o && (s_axil_bresp_o == $past(s_axil_bresp_o))))
  `VY_PROVE(a_r_hold, !$past(rst_ni && s_axil_rvalid_o && !s_axil_rready_i)
            || (s_axil_rvalid_o && (r_payload == $past(r_payload))))

endmodule
