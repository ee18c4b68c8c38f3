// AXI4-Lite register file with the configuration, counters, interrupts and the
// profile tables. Every access is decoded when its address is accepted and is
// executed one cycle after its last handshake, so a read and a write accepted in
// the same cycle execute together and the read returns the old value. Profile
// entries sit in one RAM whose read port is shared with the commit engine, which
// always wins the port, and an entry write waits behind an entry read.
module vy_regs
  import vy_pkg::*;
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

  output cfg_t cfg_o,

  output logic         [NumProfiles-1:0]                         prof_valid_o,
  output logic         [NumProfiles-1:0][RowCntW-1:0]            prof_rows_o,
  output logic         [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg_o,
  input  logic                                                   prof_rd_en_i,
  input  logic         [      ProfW-1:0]                         prof_rd_prof_i,
  input  logic         [       RowW-1:0]                         prof_rd_row_i,
  input  logic         [      EdgeW-1:0]                         prof_rd_edge_i,
  output prof_entry_t                                            prof_rd_data_o,
  output logic                                                   commit_req_o,
  output logic         [      ProfW-1:0]                         commit_prof_o,
  input  logic                                                   commit_done_i,
  input  commit_err_e                                            commit_err_i,
  input  prof_timing_t                                           commit_timing_i,

  input logic             job_create_i,
  input logic [ProfW-1:0] job_create_prof_i,
  input logic             job_release_i,
  input logic [ProfW-1:0] job_release_prof_i,

  output logic            abort_valid_o,
  output logic            abort_all_o,
  output logic [TagW-1:0] abort_tag_o,

  input logic [NumEvents-1:0] event_i,
  input logic                 busy_i,
  input logic [       TagW:0] live_jobs_i,

  output logic irq_o
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also disables the assertions, that use is not a flop

  // Register map
  localparam logic [AxilAw-1:0] AddrId = 16'h0000;
  localparam logic [AxilAw-1:0] AddrCtrl = 16'h0004;
  localparam logic [AxilAw-1:0] AddrStatus = 16'h0008;
  localparam logic [AxilAw-1:0] AddrIrqStatus = 16'h000C;
  localparam logic [AxilAw-1:0] AddrIrqEnable = 16'h0010;
  localparam logic [AxilAw-1:0] AddrGamma = 16'h0014;
  localparam logic [AxilAw-1:0] AddrIterMax = 16'h0018;
  localparam logic [AxilAw-1:0] AddrReadTimeout = 16'h001C;
  localparam logic [AxilAw-1:0] AddrWaitLimit = 16'h0020;
  localparam logic [AxilAw-1:0] AddrAbort = 16'h0024;
  localparam logic [AxilAw-1:0] AddrOfsStep1 = 16'h0028;
  localparam logic [AxilAw-1:0] AddrOfsStep2Lo = 16'h002C;
  localparam logic [AxilAw-1:0] AddrOfsStep2Hi = 16'h0030;
  localparam logic [AxilAw-1:0] AddrLlrStep0 = 16'h0040;
  localparam logic [AxilAw-1:0] AddrLlrStep1 = 16'h0044;
  localparam logic [AxilAw-1:0] AddrLlrStep2Lo = 16'h0048;
  localparam logic [AxilAw-1:0] AddrLlrStep2Hi = 16'h004C;
  localparam logic [AxilAw-1:0] AddrCntPageDrop = 16'h0060;
  localparam logic [AxilAw-1:0] AddrCntRspDrop = 16'h0064;
  localparam logic [AxilAw-1:0] AddrCntRspLate = 16'h0068;
  localparam logic [AxilAw-1:0] AddrCntDecode = 16'h006C;
  localparam logic [AxilAw-1:0] AddrCntProtoErr = 16'h0070;
  localparam logic [AxilAw-1:0] AddrCntTimeout = 16'h0074;

  // Profile blocks at 0x100 + 0x20p, tables at 0x1000 + 0x400p + 0x80r + 4e
  localparam logic [8:0] ProfBlockBase = 9'h002;
  localparam logic [3:0] ProfTableBase = 4'h1;
  localparam logic [2:0] ProfRowsIdx = 3'd0;
  localparam logic [2:0] ProfCommitIdx = 3'd1;
  localparam logic [2:0] ProfStatusIdx = 3'd2;
  localparam logic [2:0] ProfTimingIdx = 3'd3;
  localparam logic [EdgeW-1:0] ProfDegIdx = 5'd31;

  localparam logic [AxilDw-1:0] IdValue = 32'h5659_0100;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam int unsigned IrqW = 4;
  localparam int unsigned IrqPacket = 0;
  localparam int unsigned IrqProtoErr = 1;
  localparam int unsigned IrqCommitDone = 2;
  localparam int unsigned IrqCommitErr = 3;

  localparam int unsigned NumCounters = 6;
  localparam int unsigned CntW = 32;
  localparam int unsigned CntPageDrop = 0;
  localparam int unsigned CntRspDrop = 1;
  localparam int unsigned CntRspLate = 2;
  localparam int unsigned CntDecode = 3;
  localparam int unsigned CntProtoErr = 4;
  localparam int unsigned CntTimeout = 5;

  localparam int unsigned LiveW = TagW + 1;
  localparam int unsigned EntryW = $bits(prof_entry_t);
  localparam int unsigned TableWords = NumProfiles * MaxRows * MaxDeg;
  localparam int unsigned TableAw = $clog2(TableWords);
  localparam int unsigned ByteW = 8;
  localparam int unsigned IterSteps = 3;
  localparam int unsigned Step1Strobes = 3;

  localparam logic [IterW-1:0] IterMaxReset = 6'd10;
  localparam llr_t GammaReset = 6'd8;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegGamma,
    RegIterMax,
    RegReadTimeout,
    RegWaitLimit,
    RegAbort,
    RegOfsStep1,
    RegOfsStep2Lo,
    RegOfsStep2Hi,
    RegLlrStep0,
    RegLlrStep1,
    RegLlrStep2Lo,
    RegLlrStep2Hi,
    RegCntPageDrop,
    RegCntRspDrop,
    RegCntRspLate,
    RegCntDecode,
    RegCntProtoErr,
    RegCntTimeout,
    RegProfRows,
    RegProfCommit,
    RegProfStatus,
    RegProfTiming,
    RegProfEntry,
    RegProfDeg
  } reg_e;

  // Address decode of a word address, the two low address bits are ignored
  function automatic reg_e decode_reg(input logic [AxilAw-1:2] addr);
    logic [AxilAw-1:0] word;
    reg_e sel;
    word = {addr, 2'b00};
    sel  = RegNone;
    if (word[15:12] == ProfTableBase) begin
      if (32'(word[6:2]) < MaxDeg) begin
        sel = RegProfEntry;
      end else if (word[6:2] == ProfDegIdx) begin
        sel = RegProfDeg;
      end
    end else if (word[15:7] == ProfBlockBase) begin
      unique case (word[4:2])
        ProfRowsIdx:   sel = RegProfRows;
        ProfCommitIdx: sel = RegProfCommit;
        ProfStatusIdx: sel = RegProfStatus;
        ProfTimingIdx: sel = RegProfTiming;
        default:       sel = RegNone;
      endcase
    end else begin
      unique case (word)
        AddrId:          sel = RegId;
        AddrCtrl:        sel = RegCtrl;
        AddrStatus:      sel = RegStatus;
        AddrIrqStatus:   sel = RegIrqStatus;
        AddrIrqEnable:   sel = RegIrqEnable;
        AddrGamma:       sel = RegGamma;
        AddrIterMax:     sel = RegIterMax;
        AddrReadTimeout: sel = RegReadTimeout;
        AddrWaitLimit:   sel = RegWaitLimit;
        AddrAbort:       sel = RegAbort;
        AddrOfsStep1:    sel = RegOfsStep1;
        AddrOfsStep2Lo:  sel = RegOfsStep2Lo;
        AddrOfsStep2Hi:  sel = RegOfsStep2Hi;
        AddrLlrStep0:    sel = RegLlrStep0;
        AddrLlrStep1:    sel = RegLlrStep1;
        AddrLlrStep2Lo:  sel = RegLlrStep2Lo;
        AddrLlrStep2Hi:  sel = RegLlrStep2Hi;
        AddrCntPageDrop: sel = RegCntPageDrop;
        AddrCntRspDrop:  sel = RegCntRspDrop;
        AddrCntRspLate:  sel = RegCntRspLate;
        AddrCntDecode:   sel = RegCntDecode;
        AddrCntProtoErr: sel = RegCntProtoErr;
        AddrCntTimeout:  sel = RegCntTimeout;
        default:         sel = RegNone;
      endcase
    end
    return sel;
  endfunction

  // Profile block index from either address form
  function automatic logic [ProfW-1:0] decode_prof(input logic [AxilAw-1:10] addr,
                                                   input logic [6:5] block);
    return (addr[15:12] == ProfTableBase) ? addr[11:10] : block;
  endfunction

  function automatic logic [TableAw-1:0] table_addr(
      input logic [ProfW-1:0] prof, input logic [RowW-1:0] row, input logic [EdgeW-1:0] edge_idx);
    logic [TableAw-1:0] block;
    block = TableAw'({prof, row});
    return (block << 4) + (block << 1) + TableAw'(edge_idx);
  endfunction

  function automatic logic [AxilDw-1:0] pack_llr(input tbl_llr_t [3:0] llr);
    logic [AxilDw-1:0] word;
    word = '0;
    for (int k = 0; k < 4; k++) begin
      word[ByteW*k+:TblW] = llr[k];
    end
    return word;
  endfunction

  function automatic logic [AxilDw-1:0] pack_ofs(input logic [3:0][OfsW-1:0] ofs);
    return {ofs[3], ofs[2], ofs[1], ofs[0]};
  endfunction

  // Write channel
  logic                                                    aw_pend_q;
  reg_e                                                    aw_sel_q;
  logic         [       ProfW-1:0]                         aw_prof_q;
  logic         [        RowW-1:0]                         aw_row_q;
  logic         [       EdgeW-1:0]                         aw_edge_q;
  logic                                                    w_pend_q;
  logic         [      AxilDw-1:0]                         w_data_q;
  logic                                                    bvalid_q;
  logic         [             1:0]                         bresp_q;
  logic                                                    wr_hold;
  logic                                                    wr_exec;
  logic         [             1:0]                         wr_resp;

  // Read channel
  logic                                                    ar_pend_q;
  reg_e                                                    ar_sel_q;
  logic         [       ProfW-1:0]                         ar_prof_q;
  logic         [        RowW-1:0]                         ar_row_q;
  logic         [       EdgeW-1:0]                         ar_edge_q;
  logic                                                    ar_ram_q;
  logic                                                    rvalid_q;
  logic         [      AxilDw-1:0]                         rdata_q;
  logic         [             1:0]                         rresp_q;
  logic                                                    rd_exec;
  logic                                                    rd_ram;
  logic         [      AxilDw-1:0]                         rd_word;
  logic         [             1:0]                         rd_resp;

  // Configuration registers
  logic                                                    enable_q;
  logic         [      EpochW-1:0]                         epoch_q;
  llr_t                                                    gamma_ch_q;
  llr_t                                                    gamma_c2v_q;
  logic         [   IterSteps-1:0][  IterW-1:0]            iter_max_q;
  logic         [            31:0]                         read_timeout_q;
  logic         [            31:0]                         wait_limit_q;
  logic         [Step1Strobes-1:0][   OfsW-1:0]            ofs_step1_q;
  logic         [  MaxStrobes-1:0][   OfsW-1:0]            ofs_step2_q;
  tbl_llr_t     [             1:0]                         llr_step0_q;
  tbl_llr_t     [             3:0]                         llr_step1_q;
  tbl_llr_t     [             7:0]                         llr_step2_q;
  logic         [        IrqW-1:0]                         irq_status_q;
  logic         [        IrqW-1:0]                         irq_enable_q;
  logic         [ NumCounters-1:0][   CntW-1:0]            cnt_q;

  // Profile state
  logic         [ NumProfiles-1:0]                         prof_valid_q;
  logic         [ NumProfiles-1:0]                         prof_busy_q;
  logic         [ NumProfiles-1:0][RowCntW-1:0]            prof_rows_q;
  logic         [ NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg_q;
  commit_err_e  [ NumProfiles-1:0]                         prof_err_q;
  prof_timing_t [ NumProfiles-1:0]                         prof_timing_q;
  logic         [ NumProfiles-1:0][  LiveW-1:0]            prof_live_q;
  logic         [       ProfW-1:0]                         commit_prof_q;
  logic                                                    commit_req_q;
  logic                                                    abort_valid_q;
  logic                                                    abort_all_q;
  logic         [        TagW-1:0]                         abort_tag_q;

  logic                                                    wr_locked;
  logic                                                    wr_apply;
  logic                                                    commit_start;
  logic                                                    table_we;
  logic         [     TableAw-1:0]                         table_waddr;
  logic                                                    table_re;
  logic         [     TableAw-1:0]                         table_raddr;
  logic         [      EntryW-1:0]                         table_rdata;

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

  assign rd_ram = ar_pend_q && (ar_sel_q == RegProfEntry) && !prof_rd_en_i;

  // Hold a table write while a table read waits for the port. Only a read accepted
  // no later than the write can be waiting here, and it must see the old entry. In
  // the cycle the read goes out both run, and the RAM returns the old word.
  assign wr_hold = ar_pend_q && (ar_sel_q == RegProfEntry) && prof_rd_en_i &&
      (aw_sel_q == RegProfEntry);
  assign wr_exec = aw_pend_q && w_pend_q && !wr_hold;
  assign rd_exec = ar_pend_q && (ar_sel_q != RegProfEntry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pend_q <= 1'b0;
      aw_sel_q  <= RegNone;
      aw_prof_q <= '0;
      aw_row_q  <= '0;
      aw_edge_q <= '0;
      w_pend_q  <= 1'b0;
      w_data_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_pend_q <= 1'b1;
        aw_sel_q  <= decode_reg(s_axil_awaddr_i[AxilAw-1:2]);
        aw_prof_q <= decode_prof(s_axil_awaddr_i[AxilAw-1:10], s_axil_awaddr_i[6:5]);
        aw_row_q  <= s_axil_awaddr_i[9:7];
        aw_edge_q <= s_axil_awaddr_i[6:2];
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_pend_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
      end
      if (wr_exec) begin
        aw_pend_q <= 1'b0;
        w_pend_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= wr_resp;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_pend_q <= 1'b0;
      ar_sel_q  <= RegNone;
      ar_prof_q <= '0;
      ar_row_q  <= '0;
      ar_edge_q <= '0;
      ar_ram_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      ar_ram_q <= rd_ram;
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_pend_q <= 1'b1;
        ar_sel_q  <= decode_reg(s_axil_araddr_i[AxilAw-1:2]);
        ar_prof_q <= decode_prof(s_axil_araddr_i[AxilAw-1:10], s_axil_araddr_i[6:5]);
        ar_row_q  <= s_axil_araddr_i[9:7];
        ar_edge_q <= s_axil_araddr_i[6:2];
      end
      if (rd_exec || rd_ram) begin
        ar_pend_q <= 1'b0;
      end
      if (rd_exec) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rd_word;
        rresp_q  <= rd_resp;
      end else if (ar_ram_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= AxilDw'(table_rdata);
        rresp_q  <= RespOkay;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Read data
  always_comb begin
    rd_word = '0;
    rd_resp = RespOkay;
    unique case (ar_sel_q)
      RegId:          rd_word = IdValue;
      RegCtrl:        rd_word = {20'd0, epoch_q, 7'd0, enable_q};
      RegStatus:      rd_word = {18'd0, live_jobs_i, 7'd0, busy_i};
      RegIrqStatus:   rd_word = AxilDw'(irq_status_q);
      RegIrqEnable:   rd_word = AxilDw'(irq_enable_q);
      RegGamma:       rd_word = {18'd0, gamma_c2v_q, 2'd0, gamma_ch_q};
      RegIterMax: begin
        for (int s = 0; s < IterSteps; s++) begin
          rd_word[ByteW*s+:IterW] = iter_max_q[s];
        end
      end
      RegReadTimeout: rd_word = read_timeout_q;
      RegWaitLimit:   rd_word = wait_limit_q;
      RegAbort:       rd_word = '0;
      RegOfsStep1:    rd_word = pack_ofs({8'd0, ofs_step1_q});
      RegOfsStep2Lo:  rd_word = pack_ofs(ofs_step2_q[3:0]);
      RegOfsStep2Hi:  rd_word = pack_ofs({8'd0, ofs_step2_q[6:4]});
      RegLlrStep0:    rd_word = pack_llr({12'd0, llr_step0_q});
      RegLlrStep1:    rd_word = pack_llr(llr_step1_q);
      RegLlrStep2Lo:  rd_word = pack_llr(llr_step2_q[3:0]);
      RegLlrStep2Hi:  rd_word = pack_llr(llr_step2_q[7:4]);
      RegCntPageDrop: rd_word = cnt_q[CntPageDrop];
      RegCntRspDrop:  rd_word = cnt_q[CntRspDrop];
      RegCntRspLate:  rd_word = cnt_q[CntRspLate];
      RegCntDecode:   rd_word = cnt_q[CntDecode];
      RegCntProtoErr: rd_word = cnt_q[CntProtoErr];
      RegCntTimeout:  rd_word = cnt_q[CntTimeout];
      RegProfRows:    rd_word = AxilDw'(prof_rows_q[ar_prof_q]);
      RegProfCommit:  rd_word = '0;
      RegProfStatus: begin
        rd_word = {
          18'd0,
          prof_live_q[ar_prof_q],
          prof_err_q[ar_prof_q],
          2'd0,
          prof_busy_q[ar_prof_q],
          prof_valid_q[ar_prof_q]
        };
      end
      RegProfTiming:  rd_word = {prof_timing_q[ar_prof_q].t_fixed, prof_timing_q[ar_prof_q].t_iter};
      RegProfDeg:     rd_word = AxilDw'(prof_deg_q[ar_prof_q][ar_row_q]);
      default:        rd_resp = RespDecErr;
    endcase
  end

  // Write checks. A job created in this cycle already references its profile.
  always_comb begin
    wr_locked = (prof_live_q[aw_prof_q] != '0) || prof_busy_q[aw_prof_q] ||
        (job_create_i && (job_create_prof_i == aw_prof_q));
    wr_resp = RespOkay;
    unique case (aw_sel_q)
      RegNone: wr_resp = RespDecErr;
      RegProfRows, RegProfDeg, RegProfEntry: begin
        if (wr_locked) begin
          wr_resp = RespSlvErr;
        end
      end
      RegProfCommit: begin
        if (wr_locked || (prof_busy_q != '0)) begin
          wr_resp = RespSlvErr;
        end
      end
      default: wr_resp = RespOkay;
    endcase
  end

  assign wr_apply     = wr_exec && (wr_resp == RespOkay);
  assign commit_start = wr_apply && (aw_sel_q == RegProfCommit) && w_data_q[0];

  // Configuration and interrupt registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      epoch_q        <= '0;
      gamma_ch_q     <= GammaReset;
      gamma_c2v_q    <= GammaReset;
      iter_max_q     <= {IterSteps{IterMaxReset}};
      read_timeout_q <= '0;
      wait_limit_q   <= '0;
      ofs_step1_q    <= '0;
      ofs_step2_q    <= '0;
      llr_step0_q    <= {-6'sd16, 6'sd16};
      llr_step1_q    <= {-6'sd24, -6'sd8, 6'sd8, 6'sd24};
      llr_step2_q    <= {-6'sd28, -6'sd20, -6'sd12, -6'sd4, 6'sd4, 6'sd12, 6'sd20, 6'sd28};
      irq_enable_q   <= '0;
    end else if (wr_apply) begin
      unique case (aw_sel_q)
        RegCtrl: begin
          enable_q <= w_data_q[0];
          epoch_q  <= w_data_q[11:8];
        end
        RegIrqEnable: irq_enable_q <= w_data_q[IrqW-1:0];
        RegGamma: begin
          gamma_ch_q  <= w_data_q[5:0];
          gamma_c2v_q <= w_data_q[13:8];
        end
        RegIterMax: begin
          for (int s = 0; s < IterSteps; s++) begin
            iter_max_q[s] <= w_data_q[ByteW*s+:IterW];
          end
        end
        RegReadTimeout: read_timeout_q <= w_data_q;
        RegWaitLimit: wait_limit_q <= w_data_q;
        RegOfsStep1: begin
          for (int k = 0; k < Step1Strobes; k++) begin
            ofs_step1_q[k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Lo: begin
          for (int k = 0; k < 4; k++) begin
            ofs_step2_q[k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Hi: begin
          for (int k = 0; k < 3; k++) begin
            ofs_step2_q[4+k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegLlrStep0: begin
          for (int k = 0; k < 2; k++) begin
            llr_step0_q[k] <= w_data_q[ByteW*k+:TblW];
          end
        end
        RegLlrStep1: begin
          for (int k = 0; k < 4; k++) begin
            llr_step1_q[k] <= w_data_q[ByteW*k+:TblW];
          end
        end
        RegLlrStep2Lo: begin
          for (int k = 0; k < 4; k++) begin
            llr_step2_q[k] <= w_data_q[ByteW*k+:TblW];
          end
        end
        RegLlrStep2Hi: begin
          for (int k = 0; k < 4; k++) begin
            llr_step2_q[4+k] <= w_data_q[ByteW*k+:TblW];
          end
        end
        default: ;
      endcase
    end
  end

  // Interrupt status, a new event wins over a clear in the same cycle
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set                = '0;
    irq_set[IrqPacket]     = event_i[EvPacket];
    irq_set[IrqProtoErr]   = event_i[EvProtoErr];
    irq_set[IrqCommitDone] = commit_done_i && (commit_err_i == CommitOk);
    irq_set[IrqCommitErr]  = commit_done_i && (commit_err_i != CommitOk);
    irq_clear              = (wr_apply && (aw_sel_q == RegIrqStatus)) ? w_data_q[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Event counters
  logic [NumCounters-1:0] cnt_event;

  always_comb begin
    cnt_event              = '0;
    cnt_event[CntPageDrop] = event_i[EvPageDrop];
    cnt_event[CntRspDrop]  = event_i[EvRspDrop];
    cnt_event[CntRspLate]  = event_i[EvRspLate];
    cnt_event[CntDecode]   = event_i[EvDecode];
    cnt_event[CntProtoErr] = event_i[EvProtoErr];
    cnt_event[CntTimeout]  = event_i[EvJobTimeout];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (cnt_event[c] && (cnt_q[c] != '1)) begin
          cnt_q[c] <= cnt_q[c] + 1'b1;
        end
      end
    end
  end

  // Profile shape, validity, commits and live jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_valid_q  <= '0;
      prof_busy_q   <= '0;
      prof_rows_q   <= '0;
      prof_deg_q    <= '0;
      prof_err_q    <= {NumProfiles{CommitOk}};
      prof_timing_q <= '0;
      commit_prof_q <= '0;
      commit_req_q  <= 1'b0;
    end else begin
      commit_req_q <= commit_start;
      if (wr_apply) begin
        unique case (aw_sel_q)
          RegProfRows: begin
            prof_rows_q[aw_prof_q]  <= w_data_q[RowCntW-1:0];
            prof_valid_q[aw_prof_q] <= 1'b0;
          end
          RegProfDeg: begin
            prof_deg_q[aw_prof_q][aw_row_q] <= w_data_q[EdgeW-1:0];
            prof_valid_q[aw_prof_q]         <= 1'b0;
          end
          RegProfEntry: prof_valid_q[aw_prof_q] <= 1'b0;
          default: ;
        endcase
      end
      // The profile stays invalid while the commit engine works on it
      if (commit_start) begin
        prof_busy_q[aw_prof_q]  <= 1'b1;
        prof_valid_q[aw_prof_q] <= 1'b0;
        commit_prof_q           <= aw_prof_q;
      end
      if (commit_done_i) begin
        prof_busy_q[commit_prof_q] <= 1'b0;
        prof_err_q[commit_prof_q]  <= commit_err_i;
        if (commit_err_i == CommitOk) begin
          prof_valid_q[commit_prof_q]  <= 1'b1;
          prof_timing_q[commit_prof_q] <= commit_timing_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_live_q <= '0;
    end else begin
      for (int p = 0; p < NumProfiles; p++) begin
        if ((job_create_i && (job_create_prof_i == ProfW'(p))) &&
            !(job_release_i && (job_release_prof_i == ProfW'(p)))) begin
          prof_live_q[p] <= prof_live_q[p] + 1'b1;
        end else if (!(job_create_i && (job_create_prof_i == ProfW'(p))) &&
                     (job_release_i && (job_release_prof_i == ProfW'(p)))) begin
          prof_live_q[p] <= prof_live_q[p] - 1'b1;
        end
      end
    end
  end

  // Abort requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_all_q   <= 1'b0;
      abort_tag_q   <= '0;
    end else begin
      abort_valid_q <= wr_apply && (aw_sel_q == RegAbort);
      if (wr_apply && (aw_sel_q == RegAbort)) begin
        abort_all_q <= w_data_q[8];
        abort_tag_q <= w_data_q[TagW-1:0];
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_all_o = abort_all_q;
  assign abort_tag_o = abort_tag_q;
  assign commit_req_o = commit_req_q;
  assign commit_prof_o = commit_prof_q;

  // Profile table, the commit engine has priority on the read port
  assign table_we = wr_apply && (aw_sel_q == RegProfEntry);
  assign table_waddr = table_addr(aw_prof_q, aw_row_q, aw_edge_q);
  assign table_re = prof_rd_en_i || rd_ram;
  assign table_raddr = prof_rd_en_i ? table_addr(
      prof_rd_prof_i, prof_rd_row_i, prof_rd_edge_i
  ) : table_addr(
      ar_prof_q, ar_row_q, ar_edge_q
  );

  vy_ram_1r1w #(
      .Words(TableWords),
      .Width(EntryW)
  ) u_table (
    .clk_i  (clk_i),
    .we_i   (table_we),
    .waddr_i(table_waddr),
    .wdata_i(w_data_q[EntryW-1:0]),
    .re_i   (table_re),
    .raddr_i(table_raddr),
    .rdata_o(table_rdata)
  );

  assign prof_rd_data_o = prof_entry_t'(table_rdata);

  // Configuration out
  always_comb begin
    cfg_o              = '0;
    cfg_o.enable       = enable_q;
    cfg_o.epoch        = epoch_q;
    cfg_o.gamma_ch     = gamma_ch_q;
    cfg_o.gamma_c2v    = gamma_c2v_q;
    cfg_o.iter_max     = iter_max_q;
    cfg_o.read_timeout = read_timeout_q;
    cfg_o.wait_limit   = wait_limit_q;
    cfg_o.ofs_step2    = ofs_step2_q;
    cfg_o.ofs_step1    = ofs_step1_q;
    cfg_o.llr_step2    = llr_step2_q;
    cfg_o.llr_step1    = llr_step1_q;
    cfg_o.llr_step0    = llr_step0_q;
  end

  assign prof_valid_o = prof_valid_q;
  assign prof_rows_o  = prof_rows_q;
  assign prof_deg_o   = prof_deg_q;

  // WSTRB and the byte address bits are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_wstrb_i, s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Handshakes and profile bookkeeping
  `VY_ASSERT(a_bvalid_hold, bvalid_q && !s_axil_bready_i |=> bvalid_q && $stable(bresp_q))
  `VY_ASSERT_HANDSHAKE(a_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `VY_ASSERT(a_one_commit, $onehot0(prof_busy_q))
  `VY_ASSERT(a_commit_done_busy, commit_done_i |-> prof_busy_q[commit_prof_q])
  logic release_counted;
  assign release_counted = (prof_live_q[job_release_prof_i] != '0) ||
      (job_create_i && (job_create_prof_i == job_release_prof_i));
  `VY_ASSERT(a_release_live, job_release_i |-> release_counted)
  `VY_ASSERT(a_live_max, job_create_i |-> 32'(prof_live_q[job_create_prof_i]) < NumTags)
  `VY_ASSERT(a_ram_port, ar_ram_q |-> !$past(prof_rd_en_i))

endmodule
