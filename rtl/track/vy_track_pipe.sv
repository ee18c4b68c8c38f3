// Update pipeline of the tracker. One operation a cycle takes the slot (valley,
// sweep, firmware, event, result in that order), reads its block's word in e+1,
// updates one field or the whole word in e+3 and writes the main table and the
// lookup copy in e+4. Words still in flight are forwarded from the write-back stage
// and from the word written one cycle earlier, so an operation always starts from
// the word left by every earlier operation on its block.
module vy_track_pipe
  import vy_track_pkg::*;
#(
    parameter  int unsigned Blocks  = 2048,
    localparam int unsigned TableAw = (Blocks > 1) ? $clog2(Blocks) : 1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // the assertion macros sample rst_ni in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    /* verilator lint_off UNUSEDSIGNAL */  // the step offsets belong to the lookups
    input  track_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       busy_o,
    input  logic       sweep_start_i,
    output logic       sweep_done_o,

    input logic    valley_valid_i,
    input valley_t valley_i,
    input ofs_t    valley_offset_i,

    input  logic               res_valid_i,
    output logic               res_ready_o,
    input  logic [ResultW-1:0] res_i,
    input  logic               ev_valid_i,
    output logic               ev_ready_o,
    input  logic [ EventW-1:0] ev_i,

    input  logic        fw_valid_i,
    input  fw_cmd_e     fw_cmd_i,
    input  block_t      fw_block_i,
    output logic        fw_grant_o,
    output logic        fw_done_o,
    input  track_word_t tbl_wdata_i,
    output track_word_t tbl_rdata_o,

    input  logic   alarm_room_i,
    input  logic   alarm_head_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a pop needs the head's block and page type only
    input  alarm_t alarm_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   alarm_pop_o,
    output logic   alarm_raise_o,
    output alarm_t alarm_o,
    output logic   op_bad_o,

    output logic                       copy_we_o,
    output logic         [TableAw-1:0] copy_waddr_o,
    output lookup_word_t               copy_wdata_o
);

  `include "vy_assert.svh"

  typedef enum logic [2:0] {
    OpNone    = 3'd0,
    OpValley  = 3'd1,
    OpResult  = 3'd2,
    OpDefault = 3'd3,
    OpRead    = 3'd4,
    OpWrite   = 3'd5,
    OpPop     = 3'd6
  } op_kind_e;

  typedef struct packed {
    op_kind_e         kind;
    logic             sweep_last;
    logic             has_ptype;
    block_t           block;
    ptype_t           ptype;
    logic             failed;
    logic [CorrW-1:0] corrected;
  } op_t;

  localparam int unsigned SumW = LevelW + AlphaMax;
  localparam int unsigned GainFrac = 3;
  localparam int unsigned GainSw = GainW + 1;
  localparam int unsigned GainUnit = 1 << GainFrac;
  localparam logic [GainW-1:0] GainColdMax = GainW'(8);
  localparam int unsigned OfsSumW = 14;
  localparam int unsigned RawW = OfsSumW - GainFrac;
  localparam int unsigned MarkW = SumW + LevelFrac;
  localparam logic [TableAw-1:0] LastBlock = TableAw'(Blocks - 1);

  /* verilator lint_off UNUSEDSIGNAL */  // the result's step does not enter the update
  result_t result;
  /* verilator lint_on UNUSEDSIGNAL */
  event_t  event_in;

  assign result   = result_t'(res_i);
  assign event_in = event_t'(ev_i);

  // Sweep
  logic               busy_q;
  logic               sweep_active_q;
  logic [TableAw-1:0] sweep_block_q;
  logic [TableAw-1:0] sweep_next;
  logic               sweep_slot;
  logic               sweep_begin;
  logic               sweep_end;

  assign sweep_slot  = sweep_active_q && !valley_valid_i;
  assign sweep_next  = sweep_block_q + 1'b1;
  assign sweep_begin = sweep_start_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b1;
      sweep_active_q <= 1'b1;
      sweep_block_q  <= '0;
    end else begin
      if (sweep_begin) begin
        busy_q         <= 1'b1;
        sweep_active_q <= 1'b1;
        sweep_block_q  <= '0;
      end else begin
        if (sweep_end) begin
          busy_q <= 1'b0;
        end
        if (sweep_slot) begin
          sweep_active_q <= sweep_block_q != LastBlock;
          sweep_block_q  <= (sweep_block_q == LastBlock) ? '0 : sweep_next;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // Slot arbiter
  logic ev_take;
  logic res_take;

  assign fw_grant_o  = fw_valid_i && !valley_valid_i && !busy_q;
  assign ev_ready_o  = cfg_i.enable && !busy_q && !valley_valid_i && !fw_grant_o;
  assign res_ready_o = ev_ready_o && !ev_valid_i;
  assign ev_take     = ev_valid_i && ev_ready_o;
  assign res_take    = res_valid_i && res_ready_o;
  assign alarm_pop_o = fw_grant_o && fw_cmd_i == FwPop && alarm_head_valid_i;

  logic entry;
  op_t  op_entry;

  assign entry = valley_valid_i || sweep_slot || fw_grant_o || ev_take || res_take;

  always_comb begin
    op_entry = '0;
    if (valley_valid_i) begin
      op_entry.kind      = OpValley;
      op_entry.has_ptype = 1'b1;
      op_entry.block     = valley_i.block;
      op_entry.ptype     = valley_i.ptype;
    end else if (sweep_active_q) begin
      op_entry.kind       = OpDefault;
      op_entry.sweep_last = sweep_block_q == LastBlock;
      op_entry.block      = block_t'(sweep_block_q);
    end else if (fw_valid_i) begin
      unique case (fw_cmd_i)
        FwRead: begin
          op_entry.kind  = OpRead;
          op_entry.block = fw_block_i;
        end
        FwWrite: begin
          op_entry.kind  = OpWrite;
          op_entry.block = fw_block_i;
        end
        default: begin
          if (alarm_head_valid_i) begin
            op_entry.kind      = OpPop;
            op_entry.has_ptype = 1'b1;
            op_entry.block     = alarm_head_i.block;
            op_entry.ptype     = alarm_head_i.ptype;
          end
        end
      endcase
    end else if (ev_valid_i) begin
      op_entry.kind  = event_in.erase ? OpDefault : OpNone;
      op_entry.block = event_in.block;
    end else begin
      op_entry.kind      = OpResult;
      op_entry.has_ptype = 1'b1;
      op_entry.block     = result.block;
      op_entry.ptype     = result.ptype;
      op_entry.failed    = result.failed;
      op_entry.corrected = result.corrected;
    end
  end

  // Pipeline valids
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      valid1_q <= entry;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  // Stage 1, table read
  op_t                       op1_q;
  logic                      in_range1;
  logic        [TableAw-1:0] addr1;
  track_word_t               table_rdata;

  always_ff @(posedge clk_i) begin
    op1_q <= op_entry;
  end

  assign in_range1 = 32'(op1_q.block) < Blocks;
  assign addr1     = TableAw'(op1_q.block);

  // Stage 2, pick the word of the newest earlier operation
  op_t                       op2_q;
  logic                      in_range2_q;
  logic                      fwd_wb2_q;
  logic                      fwd_last2_q;
  logic        [TableAw-1:0] addr2;

  // Stage 3, update
  op_t                       op3_q;
  logic                      in_range3_q;
  logic                      fwd_prev3_q;
  track_word_t               base3_q;
  logic        [TableAw-1:0] addr3;

  // Stage 4, write-back
  logic                      source4_q;
  logic        [TableAw-1:0] addr4_q;
  track_word_t               word4_q;

  // Word written one cycle ago
  track_word_t               word5_q;

  assign addr2 = TableAw'(op2_q.block);
  assign addr3 = TableAw'(op3_q.block);

  // Forwarding selects are compared one stage ahead, so every select is a flop
  always_ff @(posedge clk_i) begin
    op2_q       <= op1_q;
    in_range2_q <= in_range1;
    fwd_wb2_q   <= valid3_q && in_range3_q && addr3 == addr1;
    fwd_last2_q <= source4_q && addr4_q == addr1;
  end

  always_ff @(posedge clk_i) begin
    op3_q       <= op2_q;
    in_range3_q <= in_range2_q;
    fwd_prev3_q <= valid3_q && in_range3_q && addr3 == addr2;
    if (fwd_wb2_q) begin
      base3_q <= word4_q;
    end else if (fwd_last2_q) begin
      base3_q <= word5_q;
    end else begin
      base3_q <= table_rdata;
    end
  end

  // Start word and field
  track_word_t  start_word;
  track_field_t field;

  assign start_word = fwd_prev3_q ? word4_q : base3_q;
  assign field      = start_word[op3_q.ptype];

  // Offset move. We fold x + round(q / 8) into (K * x + v * G + r) >>> 3 with
  // K = 8 - G and r = 4 for q >= 0, 3 for q < 0, so the start word meets a single
  // small multiply-add instead of a subtract, multiply, rounding and add in series.
  // G depends on the field's confidence, so both gains are prepared and the start
  // word only selects one.
  logic        [  GainW-1:0] gain_double;
  logic        [  GainW-1:0] gain_cold;
  logic signed [ GainSw-1:0] gain_warm_signed;
  logic signed [ GainSw-1:0] gain_cold_signed;
  logic signed [ GainSw-1:0] gain_warm_inv;
  logic signed [ GainSw-1:0] gain_cold_inv;
  logic signed [OfsSumW-1:0] valley_gain_warm;
  logic signed [OfsSumW-1:0] valley_gain_cold;
  logic                      field_cold;
  logic signed [ GainSw-1:0] gain_inv;
  logic signed [OfsSumW-1:0] valley_gain;
  logic signed [OfsSumW-1:0] round_add;
  logic signed [OfsSumW-1:0] offset_sum;
  logic signed [   RawW-1:0] offset_raw;
  logic                      over_max;
  logic                      under_min;
  ofs_t                      offset_new;

  // Cold gain max(GAIN, min(2 GAIN, 8)). The doubled gain may lose its top bit, but
  // only when GAIN is 8 or more, where GAIN itself is taken.
  assign gain_double = {cfg_i.gain[GainW-2:0], 1'b0};
  assign gain_cold = (cfg_i.gain >= GainColdMax) ? cfg_i.gain :
      (gain_double > GainColdMax) ? GainColdMax : gain_double;

  assign gain_warm_signed = $signed({1'b0, cfg_i.gain});
  assign gain_cold_signed = $signed({1'b0, gain_cold});
  assign gain_warm_inv = $signed(GainSw'(GainUnit)) - gain_warm_signed;
  assign gain_cold_inv = $signed(GainSw'(GainUnit)) - gain_cold_signed;
  assign valley_gain_warm = OfsSumW'(valley_offset_i) * OfsSumW'(gain_warm_signed);
  assign valley_gain_cold = OfsSumW'(valley_offset_i) * OfsSumW'(gain_cold_signed);

  assign field_cold = field.conf != ConfW'(ConfMax);
  assign gain_inv = field_cold ? gain_cold_inv : gain_warm_inv;
  assign valley_gain = field_cold ? valley_gain_cold : valley_gain_warm;
  assign round_add = (valley_offset_i >= field.offset) ? OfsSumW'(4) : OfsSumW'(3);
  assign offset_sum = OfsSumW'(field.offset) * OfsSumW'(gain_inv) + valley_gain + round_add;
  assign offset_raw = RawW'(offset_sum >>> GainFrac);
  assign over_max = offset_raw > RawW'(cfg_i.ofs_max);
  assign under_min = offset_raw < RawW'(cfg_i.ofs_min);

  always_comb begin
    if (over_max) begin
      offset_new = cfg_i.ofs_max;
    end else if (under_min) begin
      offset_new = cfg_i.ofs_min;
    end else begin
      offset_new = ofs_t'(offset_raw);
    end
  end

  // Error level. L' = ((2^A - 1) * L + t + bias) >> A with bias 2^A - 1 for t >= L
  // gives the step rounded away from zero. The thresholds are shifted left instead
  // and compared with the sum, which keeps the shifter off the alarm path.
  logic [AlphaW-1:0] alpha;
  logic [LevelW-1:0] target;
  logic [LevelW-1:0] round_bias;
  logic [  SumW-1:0] level_sum;
  logic [LevelW-1:0] level_new;
  logic [ MarkW-1:0] high_mark;
  logic [ MarkW-1:0] low_mark;
  logic              level_high;
  logic              level_low;

  assign alpha = (cfg_i.alpha > AlphaW'(AlphaMax)) ? AlphaW'(AlphaMax) : cfg_i.alpha;
  assign target = {op3_q.corrected, LevelFrac'(0)};
  assign round_bias = (target >= field.level) ? ~(LevelW'('1) << alpha) : '0;
  assign level_sum  = (SumW'(field.level) << alpha) - SumW'(field.level) + SumW'(target) +
      SumW'(round_bias);
  assign level_new = LevelW'(level_sum >> alpha);
  assign high_mark = MarkW'({cfg_i.err_high, LevelFrac'(0)}) << alpha;
  assign low_mark = MarkW'({cfg_i.err_low, LevelFrac'(0)}) << alpha;
  assign level_high = MarkW'(level_sum) >= high_mark;
  assign level_low = MarkW'(level_sum) < low_mark;

  // New word
  logic         ptype_bad;
  logic         op_bad;
  logic         alarm_raise;
  cause_e       cause;
  track_field_t field_new;
  track_word_t  word_new;
  logic         write;

  assign ptype_bad = op3_q.has_ptype && op3_q.ptype == PtW'(MaxPageTypes - 1) && !cfg_i.qlc;
  assign op_bad    = !in_range3_q || ptype_bad;

  always_comb begin
    field_new   = field;
    cause       = CauseNone;
    alarm_raise = 1'b0;
    unique case (op3_q.kind)
      OpValley: begin
        field_new.offset = offset_new;
        field_new.conf   = (field.conf == ConfW'(ConfMax)) ? field.conf : field.conf + 1'b1;
        if (over_max || under_min) begin
          cause       = CauseLimit;
          alarm_raise = 1'b1;
        end
      end
      OpResult: begin
        if (op3_q.failed) begin
          field_new.level = '1;
          field_new.armed = 1'b0;
          cause           = CauseFail;
          alarm_raise     = 1'b1;
        end else begin
          field_new.level = level_new;
          if (field.armed && level_high) begin
            field_new.armed = 1'b0;
            cause           = CauseTrack;
            alarm_raise     = 1'b1;
          end else if (!field.armed && level_low) begin
            field_new.armed = 1'b1;
          end
        end
      end
      OpPop: begin
        field_new.pending = 1'b0;
      end
      default: ;
    endcase
    alarm_raise = alarm_raise && !op_bad;
    if (alarm_raise && alarm_room_i) begin
      field_new.pending = 1'b1;
    end
  end

  always_comb begin
    word_new = start_word;
    write    = 1'b0;
    unique case (op3_q.kind)
      OpValley, OpResult, OpPop: begin
        word_new[op3_q.ptype] = field_new;
        write                 = 1'b1;
      end
      OpDefault: begin
        for (int unsigned p = 0; p < MaxPageTypes; p++) begin
          word_new[p]        = '0;
          word_new[p].offset = cfg_i.def_ofs[p];
          word_new[p].armed  = 1'b1;
        end
        write = 1'b1;
      end
      OpWrite: begin
        word_new = tbl_wdata_i;
        write    = 1'b1;
      end
      default: ;
    endcase
    if (op_bad) begin
      word_new = start_word;
      write    = 1'b0;
    end
  end

  // Stage 4 registers
  logic   write4_q;
  logic   alarm4_q;
  alarm_t alarm_word4_q;
  logic   bad4_q;
  logic   fw_done4_q;
  logic   sweep_done4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source4_q     <= 1'b0;
      write4_q      <= 1'b0;
      alarm4_q      <= 1'b0;
      bad4_q        <= 1'b0;
      fw_done4_q    <= 1'b0;
      sweep_done4_q <= 1'b0;
    end else begin
      source4_q     <= valid3_q && in_range3_q;
      write4_q      <= valid3_q && write;
      alarm4_q      <= valid3_q && alarm_raise;
      bad4_q        <= valid3_q && op_bad;
      fw_done4_q    <= valid3_q && (op3_q.kind == OpRead || op3_q.kind == OpWrite);
      sweep_done4_q <= valid3_q && op3_q.sweep_last;
    end
  end

  always_ff @(posedge clk_i) begin
    addr4_q             <= addr3;
    word4_q             <= word_new;
    alarm_word4_q.cause <= cause;
    alarm_word4_q.ptype <= op3_q.ptype;
    alarm_word4_q.block <= op3_q.block;
    word5_q             <= word4_q;
  end

  assign sweep_end = sweep_done4_q;

  // Main table
  vy_ram_1r1w #(
      .Words(Blocks),
      .Width(WordW)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (write4_q),
      .waddr_i(addr4_q),
      .wdata_i(word4_q),
      .re_i   (valid1_q && in_range1),
      .raddr_i(addr1),
      .rdata_o(table_rdata)
  );

  // Outputs
  always_comb begin
    for (int unsigned p = 0; p < MaxPageTypes; p++) begin
      copy_wdata_o[p].pending = word4_q[p].pending;
      copy_wdata_o[p].conf    = word4_q[p].conf;
      copy_wdata_o[p].offset  = word4_q[p].offset;
    end
  end

  assign copy_we_o     = write4_q;
  assign copy_waddr_o  = addr4_q;
  assign sweep_done_o  = sweep_done4_q;
  assign fw_done_o     = fw_done4_q;
  assign tbl_rdata_o   = word4_q;
  assign alarm_raise_o = alarm4_q;
  assign alarm_o       = alarm_word4_q;
  assign op_bad_o      = bad4_q;

  // Checks
  logic [4:0] takers;

  assign takers = {valley_valid_i, sweep_slot, fw_grant_o, ev_take, res_take};

  `VY_PROVE(a_one_op, (takers & (takers - 1'b1)) == '0)
  `VY_PROVE(a_ev_ready, ev_ready_o == (cfg_i.enable && !busy_o && !valley_valid_i && !fw_grant_o))
  `VY_PROVE(a_res_ready, res_ready_o == (ev_ready_o && !ev_valid_i))
  `VY_PROVE(a_write_range, !copy_we_o || 32'(copy_waddr_o) < Blocks)
  `VY_PROVE(a_sweep_busy, !sweep_active_q || busy_q)
  `VY_PROVE(a_sweep_block_range, 32'(sweep_block_q) < Blocks)
  `VY_PROVE(a_sweep_done_busy, !sweep_done_o || busy_o)
  `VY_PROVE(a_gain_cold,
            gain_cold >= cfg_i.gain && (gain_cold <= GainColdMax || gain_cold == cfg_i.gain))
  `VY_ASSERT(a_sweep_step,
             sweep_slot && sweep_block_q != LastBlock |=> sweep_active_q && sweep_block_q == $past
             (sweep_next))
  `VY_ASSERT(a_sweep_last, sweep_slot && sweep_block_q == LastBlock |=> !sweep_active_q)
  `VY_ASSERT(a_sweep_tail, sweep_slot && sweep_block_q == LastBlock |-> ##4 sweep_done_o)
  `VY_ASSERT(a_sweep_ends, sweep_done_o |=> !busy_o)
  `VY_ASSERT(a_fw_block_range, fw_valid_i && fw_cmd_i != FwPop |-> 32'(fw_block_i) < Blocks)
  `VY_ASSERT(a_fw_cmd, fw_valid_i |-> fw_cmd_i inside {FwRead, FwWrite, FwPop})
  `VY_ASSERT(a_fw_done_latency, fw_grant_o && fw_cmd_i != FwPop |-> ##4 fw_done_o)

endmodule
