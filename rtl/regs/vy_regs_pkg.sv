// Register map of vy_regs, shared by the AXI4-Lite slave and the register file
package vy_regs_pkg;

  import vy_pkg::*;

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

  // Response codes
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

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

  // One decoded access
  typedef struct packed {
    reg_e             sel;
    logic [ProfW-1:0] prof;
    logic [RowW-1:0]  row;
    logic [EdgeW-1:0] edge_idx;
  } reg_req_t;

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

  // Register, profile, row and edge of a word address. The profile comes from
  // either address form.
  function automatic reg_req_t decode_req(input logic [AxilAw-1:2] addr);
    reg_req_t req;
    req.sel      = decode_reg(addr);
    req.prof     = (addr[15:12] == ProfTableBase) ? addr[11:10] : addr[6:5];
    req.row      = addr[9:7];
    req.edge_idx = addr[6:2];
    return req;
  endfunction

endpackage
