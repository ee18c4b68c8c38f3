// Register slave of the tracker: the AXI4-Lite port, the register map, the event
// counters and the interrupt. It holds one write and one read at a time, and both
// execute in the cycle after their acceptance. Table commands and alarm pops are the
// exception: we raise fw_valid_o from the cycle after acceptance, the pipeline grants
// the slot, and B follows the pop at once or the table command after its write-back.
module vy_track_regs
  import vy_track_pkg::*;
#(
    parameter int unsigned Blocks = 2048
) (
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

    output logic irq_o,

    output track_cfg_t cfg_o,
    input  logic       busy_i,
    output logic       sweep_start_o,
    input  logic       sweep_done_i,

    output logic        fw_valid_o,
    output fw_cmd_e     fw_cmd_o,
    output block_t      fw_block_o,
    input  logic        fw_grant_i,
    input  logic        fw_done_i,
    output track_word_t tbl_wdata_o,
    input  track_word_t tbl_rdata_i,

    input logic                     alarm_head_valid_i,
    input alarm_t                   alarm_head_i,
    input logic   [AlarmLevelW-1:0] alarm_level_i,

    input logic read_done_i,
    input logic [1:0] read_drop_i,
    input logic result_taken_i,
    input logic event_taken_i,
    input logic lookup_taken_i,
    input logic alarm_raised_i,
    input logic alarm_pushed_i,
    input logic alarm_dropped_i,
    input logic op_bad_i
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also holds the readies low and disables assertions

  typedef logic [AxilAw-1:0] reg_addr_t;

  // Register map
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCtrl = 12'h004;
  localparam reg_addr_t RegStatus = 12'h008;
  localparam reg_addr_t RegIrqStatus = 12'h00C;
  localparam reg_addr_t RegIrqEnable = 12'h010;
  localparam reg_addr_t RegGain = 12'h014;
  localparam reg_addr_t RegAlpha = 12'h018;
  localparam reg_addr_t RegErrHigh = 12'h01C;
  localparam reg_addr_t RegErrLow = 12'h020;
  localparam reg_addr_t RegOfsLimit = 12'h024;
  localparam reg_addr_t RegDefOfs = 12'h028;
  localparam reg_addr_t RegOfsStep0 = 12'h02C;
  localparam reg_addr_t RegOfsStep1 = 12'h030;
  localparam reg_addr_t RegOfsStep2Lo = 12'h034;
  localparam reg_addr_t RegOfsStep2Hi = 12'h038;
  localparam reg_addr_t RegTblBlock = 12'h040;
  localparam reg_addr_t RegTblCmd = 12'h044;
  localparam reg_addr_t RegTblW0 = 12'h050;
  localparam reg_addr_t RegTblW1 = 12'h054;
  localparam reg_addr_t RegTblW2 = 12'h058;
  localparam reg_addr_t RegTblW3 = 12'h05C;
  localparam reg_addr_t RegAlarmHead = 12'h060;
  localparam reg_addr_t RegAlarmPop = 12'h064;
  localparam reg_addr_t RegAlarmLevel = 12'h068;
  localparam reg_addr_t RegCntFirst = 12'h080;
  localparam reg_addr_t RegCntLast = 12'h09C;

  localparam logic [AxilDw-1:0] IdValue = 32'h5654_0100;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam logic [1:0] TblCmdRead = 2'd1;
  localparam logic [1:0] TblCmdWrite = 2'd2;

  localparam int unsigned ByteW = 8;
  localparam int unsigned Step1Strobes = 3;
  localparam int unsigned Step2LoStrobes = 4;
  localparam int unsigned CtrlSweepBit = 8;
  localparam int unsigned HeadValidBit = 31;
  localparam int unsigned HeadCauseLsb = 20;
  localparam int unsigned HeadPtypeLsb = 16;

  // Interrupt bits
  localparam int unsigned IrqW = 4;
  localparam int unsigned IrqInputErr = 0;
  localparam int unsigned IrqAlarm = 1;
  localparam int unsigned IrqAlarmOvf = 2;
  localparam int unsigned IrqSweepDone = 3;

  // Counters, in address order from CNT_READS
  localparam int unsigned NumCounters = 8;
  localparam int unsigned CntIdxW = $clog2(NumCounters);
  localparam int unsigned CntStepW = 2;
  localparam int unsigned CntReads = 0;
  localparam int unsigned CntDrops = 1;
  localparam int unsigned CntResults = 2;
  localparam int unsigned CntEvents = 3;
  localparam int unsigned CntLookups = 4;
  localparam int unsigned CntAlarms = 5;
  localparam int unsigned CntAlarmOvf = 6;
  localparam int unsigned CntBad = 7;

  // Reset values
  localparam logic [GainW-1:0] GainReset = 4'd4;
  localparam logic [AlphaW-1:0] AlphaReset = 3'd2;
  localparam logic [AlphaW-1:0] AlphaLimit = AlphaW'(AlphaMax);
  localparam logic [LevelIntW-1:0] ErrHighReset = 12'd64;
  localparam logic [LevelIntW-1:0] ErrLowReset = 12'd32;
  localparam ofs_t OfsMinReset = -8'sd64;
  localparam ofs_t OfsMaxReset = 8'sd64;
  localparam ofs_t [Step1Strobes-1:0] OfsStep1Reset = {8'sd12, 8'sd0, -8'sd12};
  localparam ofs_t [MaxStrobes-1:0] OfsStep2Reset = {
    8'sd24, 8'sd16, 8'sd8, 8'sd0, -8'sd8, -8'sd16, -8'sd24
  };

  function automatic logic [AxilDw-1:0] pack_ofs(input ofs_t [3:0] ofs);
    return {ofs[3], ofs[2], ofs[1], ofs[0]};
  endfunction

  function automatic logic mapped(input reg_addr_t addr);
    unique case (addr)
      RegId, RegCtrl, RegStatus, RegIrqStatus, RegIrqEnable, RegGain, RegAlpha, RegErrHigh,
      RegErrLow, RegOfsLimit, RegDefOfs, RegOfsStep0, RegOfsStep1, RegOfsStep2Lo,
      RegOfsStep2Hi, RegTblBlock, RegTblCmd, RegTblW0, RegTblW1, RegTblW2, RegTblW3,
      RegAlarmHead, RegAlarmPop, RegAlarmLevel:
      return 1'b1;
      default: return addr >= RegCntFirst && addr <= RegCntLast;
    endcase
  endfunction

  // Write channel
  logic                                         aw_take;
  logic                                         w_take;
  logic                                         aw_full_q;
  reg_addr_t                                    aw_addr_q;
  logic                                         w_full_q;
  logic        [      AxilDw-1:0]               w_data_q;
  logic                                         bvalid_q;
  logic        [             1:0]               bresp_q;
  logic                                         wr_accept;
  reg_addr_t                                    accept_addr;
  logic        [             1:0]               accept_cmd_bits;
  logic                                         accept_fw;
  fw_cmd_e                                      accept_cmd;
  logic                                         wr_exec;
  logic        [             1:0]               wr_resp;

  // Read channel
  logic                                         ar_full_q;
  reg_addr_t                                    ar_addr_q;
  logic                                         rvalid_q;
  logic        [      AxilDw-1:0]               rdata_q;
  logic        [             1:0]               rresp_q;
  logic        [      AxilDw-1:0]               rd_word;
  logic        [             1:0]               rd_resp;

  // Firmware operations
  logic                                         fw_valid_q;
  logic                                         fw_wait_q;
  fw_cmd_e                                      fw_cmd_q;
  logic                                         tbl_block_ok;

  // Registers
  logic                                         enable_q;
  logic                                         qlc_q;
  logic        [        IrqW-1:0]               irq_status_q;
  logic        [        IrqW-1:0]               irq_enable_q;
  logic        [       GainW-1:0]               gain_q;
  logic        [      AlphaW-1:0]               alpha_q;
  logic        [   LevelIntW-1:0]               err_high_q;
  logic        [   LevelIntW-1:0]               err_low_q;
  ofs_t                                         ofs_min_q;
  ofs_t                                         ofs_max_q;
  ofs_t        [MaxPageTypes-1:0]               def_ofs_q;
  ofs_t                                         ofs_step0_q;
  ofs_t        [Step1Strobes-1:0]               ofs_step1_q;
  ofs_t        [  MaxStrobes-1:0]               ofs_step2_q;
  block_t                                       tbl_block_q;
  track_word_t                                  tbl_w_q;
  logic        [ NumCounters-1:0][CounterW-1:0] cnt_q;

  // AXI4-Lite handshakes, every ready low in reset
  assign s_axil_awready_o = rst_ni && !aw_full_q && !bvalid_q;
  assign s_axil_wready_o = rst_ni && !w_full_q && !bvalid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_arready_o = rst_ni && !ar_full_q && !rvalid_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;

  // Acceptance on the last of the AW and W handshakes
  assign wr_accept = (aw_take && (w_take || w_full_q)) || (w_take && aw_full_q);
  assign accept_addr = aw_take ? {s_axil_awaddr_i[AxilAw-1:2], 2'b00} : aw_addr_q;
  assign accept_cmd_bits = w_take ? s_axil_wdata_i[1:0] : w_data_q[1:0];

  // TBL_BLOCK cannot change between the acceptance and the execution of a write,
  // because only one write is held at a time, so we check the block at acceptance.
  assign tbl_block_ok = 32'(tbl_block_q) < Blocks;

  always_comb begin
    accept_fw  = 1'b0;
    accept_cmd = FwPop;
    if (accept_addr == RegAlarmPop) begin
      accept_fw = 1'b1;
    end else if (accept_addr == RegTblCmd && tbl_block_ok) begin
      if (accept_cmd_bits == TblCmdRead) begin
        accept_fw  = 1'b1;
        accept_cmd = FwRead;
      end else if (accept_cmd_bits == TblCmdWrite) begin
        accept_fw  = 1'b1;
        accept_cmd = FwWrite;
      end
    end
  end

  // Ordinary writes execute in the first cycle after acceptance
  assign wr_exec = aw_full_q && w_full_q && !fw_valid_q && !fw_wait_q;

  always_comb begin
    wr_resp = RespOkay;
    if (!mapped(aw_addr_q)) begin
      wr_resp = RespDecErr;
    end else if (aw_addr_q == RegTblCmd && !tbl_block_ok &&
                 (w_data_q[1:0] == TblCmdRead || w_data_q[1:0] == TblCmdWrite)) begin
      wr_resp = RespSlvErr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q  <= 1'b0;
      aw_addr_q  <= '0;
      w_full_q   <= 1'b0;
      w_data_q   <= '0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RespOkay;
      fw_valid_q <= 1'b0;
      fw_wait_q  <= 1'b0;
      fw_cmd_q   <= FwRead;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr_i[AxilAw-1:2], 2'b00};
      end
      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
      end
      if (wr_accept && accept_fw) begin
        fw_valid_q <= 1'b1;
        fw_cmd_q   <= accept_cmd;
      end

      // A pop is answered in the cycle after its grant, a table command after its
      // write-back
      if (fw_grant_i) begin
        fw_valid_q <= 1'b0;
        fw_wait_q  <= fw_cmd_q != FwPop;
      end
      if (fw_done_i) begin
        fw_wait_q <= 1'b0;
      end

      if (wr_exec || (fw_grant_i && fw_cmd_q == FwPop) || fw_done_i) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        bvalid_q  <= 1'b1;
        bresp_q   <= wr_exec ? wr_resp : RespOkay;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign fw_valid_o = fw_valid_q;
  assign fw_cmd_o = fw_cmd_q;
  assign fw_block_o = tbl_block_q;
  assign tbl_wdata_o = tbl_w_q;

  // Reads execute in the cycle after acceptance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr_i[AxilAw-1:2], 2'b00};
      end
      if (ar_full_q) begin
        ar_full_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= rd_word;
        rresp_q   <= rd_resp;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Read data, write-only registers read 0
  always_comb begin
    rd_word = '0;
    rd_resp = RespOkay;
    unique case (ar_addr_q)
      RegId: rd_word = IdValue;
      RegCtrl: rd_word = AxilDw'({qlc_q, enable_q});
      RegStatus: rd_word = AxilDw'(busy_i);
      RegIrqStatus: rd_word = AxilDw'(irq_status_q);
      RegIrqEnable: rd_word = AxilDw'(irq_enable_q);
      RegGain: rd_word = AxilDw'(gain_q);
      RegAlpha: rd_word = AxilDw'(alpha_q);
      RegErrHigh: rd_word = AxilDw'(err_high_q);
      RegErrLow: rd_word = AxilDw'(err_low_q);
      RegOfsLimit: rd_word = AxilDw'({ofs_max_q, ofs_min_q});
      RegDefOfs: rd_word = pack_ofs(def_ofs_q);
      RegOfsStep0: rd_word = {24'd0, ofs_step0_q};
      RegOfsStep1: rd_word = pack_ofs({8'd0, ofs_step1_q});
      RegOfsStep2Lo: rd_word = pack_ofs(ofs_step2_q[Step2LoStrobes-1:0]);
      RegOfsStep2Hi: rd_word = pack_ofs({8'd0, ofs_step2_q[MaxStrobes-1:Step2LoStrobes]});
      RegTblBlock: rd_word = AxilDw'(tbl_block_q);
      RegTblCmd, RegAlarmPop: rd_word = '0;
      RegTblW0: rd_word = AxilDw'(tbl_w_q[0]);
      RegTblW1: rd_word = AxilDw'(tbl_w_q[1]);
      RegTblW2: rd_word = AxilDw'(tbl_w_q[2]);
      RegTblW3: rd_word = AxilDw'(tbl_w_q[3]);
      RegAlarmHead: begin
        if (alarm_head_valid_i) begin
          rd_word[HeadValidBit] = 1'b1;
          rd_word[HeadCauseLsb+:2] = alarm_head_i.cause;
          rd_word[HeadPtypeLsb+:PtW] = alarm_head_i.ptype;
          rd_word[BlockW-1:0] = alarm_head_i.block;
        end
      end
      RegAlarmLevel: rd_word = AxilDw'(alarm_level_i);
      default: begin
        if (ar_addr_q >= RegCntFirst && ar_addr_q <= RegCntLast) begin
          rd_word = cnt_q[CntIdxW'((ar_addr_q-RegCntFirst)>>2)];
        end else begin
          rd_resp = RespDecErr;
        end
      end
    endcase
  end

  // Configuration registers
  logic wr_apply;

  assign wr_apply = wr_exec && (wr_resp == RespOkay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      qlc_q        <= 1'b0;
      irq_enable_q <= '0;
      gain_q       <= GainReset;
      alpha_q      <= AlphaReset;
      err_high_q   <= ErrHighReset;
      err_low_q    <= ErrLowReset;
      ofs_min_q    <= OfsMinReset;
      ofs_max_q    <= OfsMaxReset;
      def_ofs_q    <= '0;
      ofs_step0_q  <= '0;
      ofs_step1_q  <= OfsStep1Reset;
      ofs_step2_q  <= OfsStep2Reset;
      tbl_block_q  <= '0;
    end else if (wr_apply) begin
      unique case (aw_addr_q)
        RegCtrl: begin
          enable_q <= w_data_q[0];
          qlc_q    <= w_data_q[1];
        end
        RegIrqEnable: irq_enable_q <= w_data_q[IrqW-1:0];
        RegGain: gain_q <= w_data_q[GainW-1:0];
        RegAlpha:
        alpha_q <= (w_data_q[AlphaW-1:0] > AlphaLimit) ? AlphaLimit : w_data_q[AlphaW-1:0];
        RegErrHigh: err_high_q <= w_data_q[LevelIntW-1:0];
        RegErrLow: err_low_q <= w_data_q[LevelIntW-1:0];
        RegOfsLimit: begin
          ofs_min_q <= w_data_q[OfsW-1:0];
          ofs_max_q <= w_data_q[ByteW+:OfsW];
        end
        RegDefOfs: begin
          for (int unsigned p = 0; p < MaxPageTypes; p++) begin
            def_ofs_q[p] <= w_data_q[ByteW*p+:OfsW];
          end
        end
        RegOfsStep0: ofs_step0_q <= w_data_q[OfsW-1:0];
        RegOfsStep1: begin
          for (int unsigned k = 0; k < Step1Strobes; k++) begin
            ofs_step1_q[k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Lo: begin
          for (int unsigned k = 0; k < Step2LoStrobes; k++) begin
            ofs_step2_q[k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Hi: begin
          for (int unsigned k = 0; k < MaxStrobes - Step2LoStrobes; k++) begin
            ofs_step2_q[Step2LoStrobes+k] <= w_data_q[ByteW*k+:OfsW];
          end
        end
        RegTblBlock: tbl_block_q <= w_data_q[BlockW-1:0];
        default: ;
      endcase
    end
  end

  assign sweep_start_o = wr_apply && (aw_addr_q == RegCtrl) && w_data_q[CtrlSweepBit];

  // Table window. A table read lands while its command holds the write channel, so
  // no window write can meet it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_w_q <= '0;
    end else begin
      if (wr_apply) begin
        unique case (aw_addr_q)
          RegTblW0: tbl_w_q[0] <= w_data_q[FieldW-1:0];
          RegTblW1: tbl_w_q[1] <= w_data_q[FieldW-1:0];
          RegTblW2: tbl_w_q[2] <= w_data_q[FieldW-1:0];
          RegTblW3: tbl_w_q[3] <= w_data_q[FieldW-1:0];
          default:  ;
        endcase
      end
      if (fw_done_i && fw_cmd_q == FwRead) begin
        tbl_w_q <= tbl_rdata_i;
      end
    end
  end

  // Configuration out
  always_comb begin
    cfg_o                               = '0;
    cfg_o.enable                        = enable_q;
    cfg_o.qlc                           = qlc_q;
    cfg_o.gain                          = gain_q;
    cfg_o.alpha                         = alpha_q;
    cfg_o.err_high                      = err_high_q;
    cfg_o.err_low                       = err_low_q;
    cfg_o.ofs_min                       = ofs_min_q;
    cfg_o.ofs_max                       = ofs_max_q;
    cfg_o.def_ofs                       = def_ofs_q;
    cfg_o.ofs_step[0][0]                = ofs_step0_q;
    cfg_o.ofs_step[1][Step1Strobes-1:0] = ofs_step1_q;
    cfg_o.ofs_step[2]                   = ofs_step2_q;
  end

  // Interrupt status, an event wins over a clear in the same cycle
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set               = '0;
    irq_set[IrqInputErr]  = (read_drop_i != '0) || op_bad_i;
    irq_set[IrqAlarm]     = alarm_pushed_i;
    irq_set[IrqAlarmOvf]  = alarm_dropped_i;
    irq_set[IrqSweepDone] = sweep_done_i;
    irq_clear             = (wr_apply && (aw_addr_q == RegIrqStatus)) ? w_data_q[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Event counters, saturating. One page can drop two reads, so each counter
  // takes a step of up to two.
  logic [NumCounters-1:0][CntStepW-1:0] cnt_step;

  always_comb begin
    cnt_step              = '0;
    cnt_step[CntReads]    = CntStepW'(read_done_i);
    cnt_step[CntDrops]    = read_drop_i;
    cnt_step[CntResults]  = CntStepW'(result_taken_i);
    cnt_step[CntEvents]   = CntStepW'(event_taken_i);
    cnt_step[CntLookups]  = CntStepW'(lookup_taken_i);
    cnt_step[CntAlarms]   = CntStepW'(alarm_raised_i);
    cnt_step[CntAlarmOvf] = CntStepW'(alarm_dropped_i);
    cnt_step[CntBad]      = CntStepW'(op_bad_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCounters; c++) begin
        logic [CounterW:0] sum;
        sum = {1'b0, cnt_q[c]} + (CounterW + 1)'(cnt_step[c]);
        cnt_q[c] <= sum[CounterW] ? '1 : sum[CounterW-1:0];
      end
    end
  end

  // WSTRB and the byte address bits are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_wstrb_i, s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // One write at a time, a firmware operation always belongs to the held write
  `VY_PROVE(a_b_alone, !bvalid_q || !(aw_full_q || w_full_q))
  `VY_PROVE(a_fw_held, !(fw_valid_q || fw_wait_q) || (aw_full_q && w_full_q))
  `VY_PROVE(a_fw_phase, !(fw_valid_q && fw_wait_q))
  `VY_PROVE(a_r_alone, !(rvalid_q && ar_full_q))

  // The pipeline grants only a waiting operation and finishes only a granted command
  `VY_ASSERT(a_grant_waits, fw_grant_i |-> fw_valid_q)
  `VY_ASSERT(a_done_granted, fw_done_i |-> fw_wait_q && !fw_grant_i)

  // Responses held until accepted
  `VY_ASSERT_HANDSHAKE(a_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `VY_ASSERT_HANDSHAKE(a_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})

  // An interrupt event always leaves its bit set
  `VY_ASSERT(a_irq_set, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))

  // Counters move only on their events, only upwards, and stick at the top
  for (genvar c = 0; c < NumCounters; c++) begin : g_cnt_check
    `VY_ASSERT(a_cnt_hold, cnt_step[c] == '0 |=> $stable(cnt_q[c]))
    `VY_ASSERT(a_cnt_rise, cnt_step[c] != '0 && cnt_q[c] != '1 |=> cnt_q[c] > $past(cnt_q[c]))
    `VY_ASSERT(a_cnt_stick, cnt_q[c] == '1 |=> cnt_q[c] == '1)
  end

endmodule
