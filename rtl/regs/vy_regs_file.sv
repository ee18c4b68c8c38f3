// Register file of vy_regs: configuration, interrupts, event counters, the
// profile shapes and the profile entry table. It executes the accesses that
// vy_regs_axil presents, one write and one read at a time, checks profile writes
// against live jobs and commits, and starts the commit engine. The table has one
// read port, which the commit engine owns while it walks a profile.
module vy_regs_file
  import vy_pkg::*;
  import vy_regs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                  wr_valid_i,
  input  reg_req_t              wr_req_i,
  input  logic     [AxilDw-1:0] wr_data_i,
  output logic     [       1:0] wr_resp_o,

  input  logic                  rd_valid_i,
  input  reg_req_t              rd_req_i,
  output logic     [AxilDw-1:0] rd_data_o,
  output logic     [       1:0] rd_resp_o,
  output logic                  table_free_o,
  output logic     [AxilDw-1:0] table_rdata_o,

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

  localparam logic [AxilDw-1:0] IdValue = 32'h5659_0100;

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

  function automatic logic [TableAw-1:0] table_addr(
      input logic [ProfW-1:0] prof, input logic [RowW-1:0] row, input logic [EdgeW-1:0] edge_idx);
    logic [TableAw-1:0] block;
    block = TableAw'({prof, row});
    return (block << 4) + (block << 1) + TableAw'(edge_idx);
  endfunction

  function automatic logic [AxilDw-1:0] pack_llr(input tbl_llr_t [3:0] llr);
    logic [AxilDw-1:0] word;
    word = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      word[ByteW*k+:TblW] = llr[k];
    end
    return word;
  endfunction

  function automatic logic [AxilDw-1:0] pack_ofs(input logic [3:0][OfsW-1:0] ofs);
    return {ofs[3], ofs[2], ofs[1], ofs[0]};
  endfunction

  // Access execution
  logic                                                    wr_locked;
  logic                                                    wr_apply;
  logic         [             1:0]                         wr_resp;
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

  logic                                                    wr_prof;
  logic                                                    commit_start;
  logic                                                    rd_table;
  logic                                                    table_we;
  logic         [     TableAw-1:0]                         table_waddr;
  logic                                                    table_re;
  logic         [     TableAw-1:0]                         table_raddr;
  logic         [      EntryW-1:0]                         table_rdata;

  // Read data
  always_comb begin
    rd_word = '0;
    rd_resp = RespOkay;
    unique case (rd_req_i.sel)
      RegId: rd_word = IdValue;
      RegCtrl: rd_word = {20'd0, epoch_q, 7'd0, enable_q};
      RegStatus: rd_word = {18'd0, live_jobs_i, 7'd0, busy_i};
      RegIrqStatus: rd_word = AxilDw'(irq_status_q);
      RegIrqEnable: rd_word = AxilDw'(irq_enable_q);
      RegGamma: rd_word = {18'd0, gamma_c2v_q, 2'd0, gamma_ch_q};
      RegIterMax: begin
        for (int unsigned s = 0; s < IterSteps; s++) begin
          rd_word[ByteW*s+:IterW] = iter_max_q[s];
        end
      end
      RegReadTimeout: rd_word = read_timeout_q;
      RegWaitLimit: rd_word = wait_limit_q;
      RegAbort: rd_word = '0;
      RegOfsStep1: rd_word = pack_ofs({8'd0, ofs_step1_q});
      RegOfsStep2Lo: rd_word = pack_ofs(ofs_step2_q[3:0]);
      RegOfsStep2Hi: rd_word = pack_ofs({8'd0, ofs_step2_q[6:4]});
      RegLlrStep0: rd_word = pack_llr({12'd0, llr_step0_q});
      RegLlrStep1: rd_word = pack_llr(llr_step1_q);
      RegLlrStep2Lo: rd_word = pack_llr(llr_step2_q[3:0]);
      RegLlrStep2Hi: rd_word = pack_llr(llr_step2_q[7:4]);
      RegCntPageDrop: rd_word = cnt_q[CntPageDrop];
      RegCntRspDrop: rd_word = cnt_q[CntRspDrop];
      RegCntRspLate: rd_word = cnt_q[CntRspLate];
      RegCntDecode: rd_word = cnt_q[CntDecode];
      RegCntProtoErr: rd_word = cnt_q[CntProtoErr];
      RegCntTimeout: rd_word = cnt_q[CntTimeout];
      RegProfRows: rd_word = AxilDw'(prof_rows_q[rd_req_i.prof]);
      RegProfCommit: rd_word = '0;
      RegProfStatus: begin
        rd_word = {
          18'd0,
          prof_live_q[rd_req_i.prof],
          prof_err_q[rd_req_i.prof],
          2'd0,
          prof_busy_q[rd_req_i.prof],
          prof_valid_q[rd_req_i.prof]
        };
      end
      RegProfTiming:
      rd_word = {prof_timing_q[rd_req_i.prof].t_fixed, prof_timing_q[rd_req_i.prof].t_iter};
      RegProfDeg: rd_word = AxilDw'(prof_deg_q[rd_req_i.prof][rd_req_i.row]);
      default: rd_resp = RespDecErr;
    endcase
  end

  assign rd_data_o = rd_word;
  assign rd_resp_o = rd_resp;

  // Write checks. A job created in this cycle already references its profile.
  always_comb begin
    wr_locked = (prof_live_q[wr_req_i.prof] != '0) || prof_busy_q[wr_req_i.prof] ||
        (job_create_i && (job_create_prof_i == wr_req_i.prof));
    wr_resp = RespOkay;
    unique case (wr_req_i.sel)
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

  assign wr_prof = (wr_req_i.sel == RegProfRows) || (wr_req_i.sel == RegProfDeg) ||
      (wr_req_i.sel == RegProfEntry) || (wr_req_i.sel == RegProfCommit);
  assign wr_apply = wr_valid_i && (wr_resp == RespOkay);
  assign wr_resp_o = wr_resp;
  assign commit_start = wr_apply && (wr_req_i.sel == RegProfCommit) && wr_data_i[0];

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
      unique case (wr_req_i.sel)
        RegCtrl: begin
          enable_q <= wr_data_i[0];
          epoch_q  <= wr_data_i[11:8];
        end
        RegIrqEnable: irq_enable_q <= wr_data_i[IrqW-1:0];
        RegGamma: begin
          gamma_ch_q  <= wr_data_i[5:0];
          gamma_c2v_q <= wr_data_i[13:8];
        end
        RegIterMax: begin
          for (int unsigned s = 0; s < IterSteps; s++) begin
            iter_max_q[s] <= wr_data_i[ByteW*s+:IterW];
          end
        end
        RegReadTimeout: read_timeout_q <= wr_data_i;
        RegWaitLimit: wait_limit_q <= wr_data_i;
        RegOfsStep1: begin
          for (int unsigned k = 0; k < Step1Strobes; k++) begin
            ofs_step1_q[k] <= wr_data_i[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Lo: begin
          for (int unsigned k = 0; k < 4; k++) begin
            ofs_step2_q[k] <= wr_data_i[ByteW*k+:OfsW];
          end
        end
        RegOfsStep2Hi: begin
          for (int unsigned k = 0; k < 3; k++) begin
            ofs_step2_q[4+k] <= wr_data_i[ByteW*k+:OfsW];
          end
        end
        RegLlrStep0: begin
          for (int unsigned k = 0; k < 2; k++) begin
            llr_step0_q[k] <= wr_data_i[ByteW*k+:TblW];
          end
        end
        RegLlrStep1: begin
          for (int unsigned k = 0; k < 4; k++) begin
            llr_step1_q[k] <= wr_data_i[ByteW*k+:TblW];
          end
        end
        RegLlrStep2Lo: begin
          for (int unsigned k = 0; k < 4; k++) begin
            llr_step2_q[k] <= wr_data_i[ByteW*k+:TblW];
          end
        end
        RegLlrStep2Hi: begin
          for (int unsigned k = 0; k < 4; k++) begin
            llr_step2_q[4+k] <= wr_data_i[ByteW*k+:TblW];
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
    irq_set = '0;
    irq_set[IrqPacket] = event_i[EvPacket];
    irq_set[IrqProtoErr] = event_i[EvProtoErr];
    irq_set[IrqCommitDone] = commit_done_i && (commit_err_i == CommitOk);
    irq_set[IrqCommitErr] = commit_done_i && (commit_err_i != CommitOk);
    irq_clear = (wr_apply && (wr_req_i.sel == RegIrqStatus)) ? wr_data_i[IrqW-1:0] : '0;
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
      for (int unsigned c = 0; c < NumCounters; c++) begin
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
        unique case (wr_req_i.sel)
          RegProfRows: begin
            prof_rows_q[wr_req_i.prof]  <= wr_data_i[RowCntW-1:0];
            prof_valid_q[wr_req_i.prof] <= 1'b0;
          end
          RegProfDeg: begin
            prof_deg_q[wr_req_i.prof][wr_req_i.row] <= wr_data_i[EdgeW-1:0];
            prof_valid_q[wr_req_i.prof]             <= 1'b0;
          end
          RegProfEntry: prof_valid_q[wr_req_i.prof] <= 1'b0;
          default: ;
        endcase
      end
      // The profile stays invalid while the commit engine works on it
      if (commit_start) begin
        prof_busy_q[wr_req_i.prof]  <= 1'b1;
        prof_valid_q[wr_req_i.prof] <= 1'b0;
        commit_prof_q               <= wr_req_i.prof;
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
      for (int unsigned p = 0; p < NumProfiles; p++) begin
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
      abort_valid_q <= wr_apply && (wr_req_i.sel == RegAbort);
      if (wr_apply && (wr_req_i.sel == RegAbort)) begin
        abort_all_q <= wr_data_i[8];
        abort_tag_q <= wr_data_i[TagW-1:0];
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_all_o = abort_all_q;
  assign abort_tag_o = abort_tag_q;
  assign commit_req_o = commit_req_q;
  assign commit_prof_o = commit_prof_q;

  // Profile table, the commit engine has priority on the read port
  assign rd_table = rd_valid_i && (rd_req_i.sel == RegProfEntry);
  assign table_we = wr_apply && (wr_req_i.sel == RegProfEntry);
  assign table_waddr = table_addr(wr_req_i.prof, wr_req_i.row, wr_req_i.edge_idx);
  assign table_re = prof_rd_en_i || rd_table;
  assign table_raddr = prof_rd_en_i ? table_addr(
      prof_rd_prof_i, prof_rd_row_i, prof_rd_edge_i
  ) : table_addr(
      rd_req_i.prof, rd_req_i.row, rd_req_i.edge_idx
  );

  vy_ram_1r1w #(
      .Words(TableWords),
      .Width(EntryW)
  ) u_table (
    .clk_i  (clk_i),
    .we_i   (table_we),
    .waddr_i(table_waddr),
    .wdata_i(wr_data_i[EntryW-1:0]),
    .re_i   (table_re),
    .raddr_i(table_raddr),
    .rdata_o(table_rdata)
  );

  assign prof_rd_data_o = prof_entry_t'(table_rdata);
  assign table_free_o   = !prof_rd_en_i;
  assign table_rdata_o  = AxilDw'(table_rdata);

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

  // Write checks and profile bookkeeping
  `VY_PROVE(a_create_first,
            !(wr_apply && wr_prof && job_create_i && (job_create_prof_i == wr_req_i.prof)))
  `VY_ASSERT(a_one_commit, $onehot0(prof_busy_q))
  `VY_ASSERT(a_commit_done_busy, commit_done_i |-> prof_busy_q[commit_prof_q])
  logic release_counted;
  assign release_counted = (prof_live_q[job_release_prof_i] != '0) ||
      (job_create_i && (job_create_prof_i == job_release_prof_i));
  `VY_ASSERT(a_release_live, job_release_i |-> release_counted)
  `VY_ASSERT(a_live_max, job_create_i |-> 32'(prof_live_q[job_create_prof_i]) < NumTags)

  // Every event is counted in its own cycle until the counter saturates
  for (genvar c = 0; c < NumCounters; c++) begin : g_cnt_check
    `VY_PROVE(a_cnt_step, !$past(rst_ni) || (cnt_q[c] == $past(cnt_q[c]) + CntW'($past(
              cnt_event[c] && (cnt_q[c] != '1)))))
  end

endmodule
