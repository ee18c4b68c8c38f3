// Read-reference tracker. Strobe pages give each page's valley, decode results give
// its error level, and both update one table word per block through a pipeline that
// takes one operation a cycle. Lookups read their own copy of the offsets, so they
// run at one a cycle beside the updates.
module vy_track
  import vy_track_pkg::*;
#(
    parameter int unsigned Blocks = 2048
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 s_axis_sense_tvalid_i,
    output logic                 s_axis_sense_tready_o,
    input  logic [    AxisW-1:0] s_axis_sense_tdata_i,
    input  logic                 s_axis_sense_tlast_i,
    input  logic [SenseHdrW-1:0] s_axis_sense_tuser_i,

    input  logic               res_valid_i,
    output logic               res_ready_o,
    input  logic [ResultW-1:0] res_i,

    input  logic              ev_valid_i,
    output logic              ev_ready_o,
    input  logic [EventW-1:0] ev_i,

    input  logic              lk_req_valid_i,
    output logic              lk_req_ready_o,
    input  logic [LkReqW-1:0] lk_req_i,
    output logic              lk_rsp_valid_o,
    input  logic              lk_rsp_ready_i,
    output logic [LkRspW-1:0] lk_rsp_o,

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

    output logic irq_o
);

  `include "vy_assert.svh"

  localparam int unsigned TableAw = (Blocks > 1) ? $clog2(Blocks) : 1;

  track_cfg_t                     cfg;
  logic                           busy;
  logic                           stream_en;

  // Valley operations
  logic                           valley_valid;
  valley_t                        valley;
  ofs_t                           valley_offset;
  logic                           read_done;
  logic                     [1:0] read_drop;

  // Firmware operations
  logic                           fw_valid;
  fw_cmd_e                        fw_cmd;
  block_t                         fw_block;
  logic                           fw_grant;
  logic                           fw_done;
  track_word_t                    tbl_wdata;
  track_word_t                    tbl_rdata;
  logic                           sweep_start;
  logic                           sweep_done;

  // Alarm queue
  logic                           alarm_raise;
  alarm_t                         alarm;
  logic                           alarm_room;
  logic                           alarm_pop;
  logic                           alarm_head_valid;
  alarm_t                         alarm_head;
  logic         [AlarmLevelW-1:0] alarm_level;
  logic                           alarm_pushed;
  logic                           alarm_dropped;
  logic                           op_bad;

  // Lookup copy writes
  logic                           copy_we;
  logic         [    TableAw-1:0] copy_waddr;
  lookup_word_t                   copy_wdata;

  assign stream_en = cfg.enable && !busy;

  vy_track_sense #(
      .Blocks(Blocks)
  ) u_sense (
      .clk_i,
      .rst_ni,
      .stream_en_i    (stream_en),
      .qlc_i          (cfg.qlc),
      .s_axis_tvalid_i(s_axis_sense_tvalid_i),
      .s_axis_tready_o(s_axis_sense_tready_o),
      .s_axis_tdata_i (s_axis_sense_tdata_i),
      .s_axis_tlast_i (s_axis_sense_tlast_i),
      .s_axis_tuser_i (s_axis_sense_tuser_i),
      .valley_valid_o (valley_valid),
      .valley_o       (valley),
      .valley_offset_o(valley_offset),
      .read_done_o    (read_done),
      .read_drop_o    (read_drop)
  );

  vy_track_pipe #(
      .Blocks(Blocks)
  ) u_pipe (
      .clk_i,
      .rst_ni,
      .cfg_i             (cfg),
      .busy_o            (busy),
      .sweep_start_i     (sweep_start),
      .sweep_done_o      (sweep_done),
      .valley_valid_i    (valley_valid),
      .valley_i          (valley),
      .valley_offset_i   (valley_offset),
      .res_valid_i,
      .res_ready_o,
      .res_i,
      .ev_valid_i,
      .ev_ready_o,
      .ev_i,
      .fw_valid_i        (fw_valid),
      .fw_cmd_i          (fw_cmd),
      .fw_block_i        (fw_block),
      .fw_grant_o        (fw_grant),
      .fw_done_o         (fw_done),
      .tbl_wdata_i       (tbl_wdata),
      .tbl_rdata_o       (tbl_rdata),
      .alarm_room_i      (alarm_room),
      .alarm_head_valid_i(alarm_head_valid),
      .alarm_head_i      (alarm_head),
      .alarm_pop_o       (alarm_pop),
      .alarm_raise_o     (alarm_raise),
      .alarm_o           (alarm),
      .op_bad_o          (op_bad),
      .copy_we_o         (copy_we),
      .copy_waddr_o      (copy_waddr),
      .copy_wdata_o      (copy_wdata)
  );

  vy_track_lookup #(
      .Blocks(Blocks)
  ) u_lookup (
      .clk_i,
      .rst_ni,
      .cfg_i       (cfg),
      .stream_en_i (stream_en),
      .lk_req_valid_i,
      .lk_req_ready_o,
      .lk_req_i,
      .lk_rsp_valid_o,
      .lk_rsp_ready_i,
      .lk_rsp_o,
      .copy_we_i   (copy_we),
      .copy_waddr_i(copy_waddr),
      .copy_wdata_i(copy_wdata)
  );

  vy_track_alarm u_alarm (
      .clk_i,
      .rst_ni,
      .raise_i     (alarm_raise),
      .alarm_i     (alarm),
      .pop_i       (alarm_pop),
      .room_o      (alarm_room),
      .head_valid_o(alarm_head_valid),
      .head_o      (alarm_head),
      .level_o     (alarm_level),
      .pushed_o    (alarm_pushed),
      .dropped_o   (alarm_dropped)
  );

  vy_track_regs #(
      .Blocks(Blocks)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .s_axil_awvalid_i,
      .s_axil_awready_o,
      .s_axil_awaddr_i,
      .s_axil_wvalid_i,
      .s_axil_wready_o,
      .s_axil_wdata_i,
      .s_axil_wstrb_i,
      .s_axil_bvalid_o,
      .s_axil_bready_i,
      .s_axil_bresp_o,
      .s_axil_arvalid_i,
      .s_axil_arready_o,
      .s_axil_araddr_i,
      .s_axil_rvalid_o,
      .s_axil_rready_i,
      .s_axil_rdata_o,
      .s_axil_rresp_o,
      .irq_o,
      .cfg_o             (cfg),
      .busy_i            (busy),
      .sweep_start_o     (sweep_start),
      .sweep_done_i      (sweep_done),
      .fw_valid_o        (fw_valid),
      .fw_cmd_o          (fw_cmd),
      .fw_block_o        (fw_block),
      .fw_grant_i        (fw_grant),
      .fw_done_i         (fw_done),
      .tbl_wdata_o       (tbl_wdata),
      .tbl_rdata_i       (tbl_rdata),
      .alarm_head_valid_i(alarm_head_valid),
      .alarm_head_i      (alarm_head),
      .alarm_level_i     (alarm_level),
      .read_done_i       (read_done),
      .read_drop_i       (read_drop),
      .result_taken_i    (res_valid_i && res_ready_o),
      .event_taken_i     (ev_valid_i && ev_ready_o),
      .lookup_taken_i    (lk_req_valid_i && lk_req_ready_o),
      .alarm_raised_i    (alarm_raise),
      .alarm_pushed_i    (alarm_pushed),
      .alarm_dropped_i   (alarm_dropped),
      .op_bad_i          (op_bad)
  );

  // Streaming readies are low in reset
  `VY_ASSERT(a_sense_ready_en, s_axis_sense_tready_o |-> stream_en)
  `VY_ASSERT(a_ev_ready_en, ev_ready_o |-> stream_en && !valley_valid && !fw_grant)
  `VY_ASSERT(a_res_ready_ev, res_ready_o |-> ev_ready_o && !ev_valid_i)
  `VY_ASSERT(a_one_op, $onehot0({valley_valid, fw_grant, ev_valid_i && ev_ready_o,
                                 res_valid_i && res_ready_o}))

endmodule
