// Strobe-page intake of the tracker. Every beat is registered, checked against the
// read in progress and written into a one-page buffer, while the beat of the previous
// strobe is read back, XORed with it and counted into the current gap and into the
// slope and curvature sums of the parabola fit. Finished gaps are grouped into runs of
// equal adjacent counts, and the midpoint of the best run is the fallback valley. The
// valley operation leaves four cycles after read_done_o, and the fitted valley follows
// on valley_offset_o three cycles later, in the operation's update cycle.
module vy_track_sense
  import vy_track_pkg::*;
#(
    parameter int unsigned Blocks = 2048
) (
    input logic clk_i,
    input logic rst_ni,

    input logic stream_en_i,
    input logic qlc_i,

    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [    AxisW-1:0] s_axis_tdata_i,
    input  logic                 s_axis_tlast_i,
    input  logic [SenseHdrW-1:0] s_axis_tuser_i,

    output logic          valley_valid_o,
    output valley_t       valley_o,
    output ofs_t          valley_offset_o,
    output logic          read_done_o,
    output logic    [1:0] read_drop_o
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also disables the assertions, that use is not a flop

  localparam int unsigned GroupW = 16;
  localparam int unsigned Groups = AxisW / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned BeatPopW = $clog2(AxisW + 1);
  localparam int unsigned RankW = 3;
  localparam int unsigned PageBits = AxisW * BeatsPerPage;
  localparam logic [BeatW-1:0] BeatLast = BeatW'(BeatsPerPage - 1);
  localparam logic [BeatW-1:0] BeatOver = BeatW'(BeatsPerPage);
  localparam logic [StepW-1:0] StepBad = 2'd3;
  localparam logic [PtW-1:0] PtypeQlcOnly = 2'd3;

  // Valley fit. The shift u = floor(N / D), with N = 4 S |P| + 15 Q and D = 30 Q, is
  // found three bits a cycle, and N >= 256 D saturates it.
  localparam int unsigned FitSumW = 18;
  localparam int unsigned WeightW = 4;
  localparam int unsigned SpanW = OfsW;
  localparam int unsigned NumeratorW = 27;
  localparam int unsigned DivisorW = 22;
  localparam int unsigned MultipleW = DivisorW + 3;
  localparam int unsigned Remainder1W = DivisorW + 6;
  localparam int unsigned Remainder2W = DivisorW + 3;
  localparam int unsigned Trial1W = DivisorW + 9;
  localparam int unsigned Trial2W = Remainder1W + 1;
  localparam int unsigned Trial3W = Remainder2W + 1;
  localparam int unsigned DigitW = 3;
  localparam int unsigned QuotientHighW = 5;
  localparam int unsigned FitSteps = 3;

  // Fit weights of gaps 0 to 5, gap 0 at the right. A strobe-0 beat gives gap 7 and
  // counts into nothing. The weights are tables rather than case functions, because
  // the line coverage of Verilator never counts a case arm that returns.
  typedef logic signed [WeightW-1:0] weight_t;
  localparam weight_t [7:0] SlopeWeights = {
    4'sd0, 4'sd0, 4'sd5, 4'sd3, 4'sd1, -4'sd1, -4'sd3, -4'sd5
  };
  localparam weight_t [7:0] CurveWeights = {
    4'sd0, 4'sd0, 4'sd5, -4'sd1, -4'sd4, -4'sd4, -4'sd1, 4'sd5
  };

  // Strobe index of the last page of a read
  function automatic logic [StrobeW-1:0] last_strobe(input step_t step);
    unique case (step)
      2'd0:    return 3'd0;
      2'd1:    return 3'd2;
      default: return 3'd6;
    endcase
  endfunction

  // Tie order of a gap, 0 wins. Seven strobes prefer gaps 2, 3, 1, 4, 0, 5.
  function automatic logic [RankW-1:0] gap_rank(input step_t step, input logic [StrobeW-1:0] gap);
    if (step != 2'd2) begin
      return gap;
    end
    unique case (gap)
      3'd0:    return 3'd4;
      3'd1:    return 3'd2;
      3'd2:    return 3'd0;
      3'd3:    return 3'd1;
      3'd4:    return 3'd3;
      default: return 3'd5;
    endcase
  endfunction

  function automatic logic [GroupCountW-1:0] popcount_group(input logic [GroupW-1:0] bits);
    logic [3:0][2:0] quad;
    for (int unsigned q = 0; q < 4; q++) begin
      quad[q] = (3'(bits[4*q]) + 3'(bits[4*q+1])) + (3'(bits[4*q+2]) + 3'(bits[4*q+3]));
    end
    return (GroupCountW'(quad[0]) + GroupCountW'(quad[1])) +
        (GroupCountW'(quad[2]) + GroupCountW'(quad[3]));
  endfunction

  typedef enum logic [1:0] {
    ReadIdle,
    ReadActive,
    ReadDrain
  } read_state_e;

  // Floor of the midpoint, as the 9-bit sum shifted right
  function automatic ofs_t midpoint(input ofs_t low, input ofs_t high);
    logic [OfsW:0] sum;
    sum = {low[OfsW-1], low} + {high[OfsW-1], high};
    return ofs_t'(sum >> 1);
  endfunction

  // What the valley pick needs of a gap's last beat
  typedef struct packed {
    logic             gap_end;
    logic             gap_first;
    logic             read_end;
    logic [RankW-1:0] rank;
    ofs_t             low;
    ofs_t             high;
  } pick_ctl_t;

  typedef struct packed {
    logic               count;
    logic               page_first;
    logic [StrobeW-1:0] gap;
    pick_ctl_t          pick;
  } count_ctl_t;

  // Intake
  logic                                        beat_take;
  logic        [   BeatW-1:0]                  next_index_q;
  logic                                        beat_valid_q;
  logic        [   AxisW-1:0]                  beat_data_q;
  logic        [   AxisW-1:0]                  page_wdata;
  logic                                        beat_last_q;
  sense_hdr_t                                  beat_hdr_q;
  logic        [   BeatW-1:0]                  beat_index_q;

  // Page and read state
  logic                                        page_live_q;
  sense_hdr_t                                  page_hdr_q;
  ofs_t                                        page_low_q;
  read_state_e                                 read_state_q;
  block_t                                      read_block_q;
  ptype_t                                      read_ptype_q;
  step_t                                       read_step_q;
  logic        [ StrobeW-1:0]                  read_next_q;
  ofs_t                                        read_offset_q;
  ofs_t                                        read_first_q;
  ofs_t                                        read_centre_q;
  block_t                                      valley_block_q;
  ptype_t                                      valley_ptype_q;
  logic                                        valley_seven_q;
  logic        [   SpanW-1:0]                  valley_span_q;
  ofs_t                                        valley_low_q;
  ofs_t                                        valley_centre_q;
  ofs_t                                        valley_high_q;

  // Count pipeline
  logic        [   AxisW-1:0]                  prev_data;
  logic        [  Groups-1:0][GroupCountW-1:0] group_count;
  logic        [  Groups-1:0][GroupCountW-1:0] group_count_q;
  count_ctl_t                                  ctl_group_q;
  logic        [BeatPopW-1:0]                  beat_pop_q;
  count_ctl_t                                  ctl_pop_q;
  logic        [    GapW-1:0]                  gap_count_q;
  pick_ctl_t                                   ctl_gap_q;
  logic signed [ FitSumW-1:0]                  slope_term;
  logic signed [ FitSumW-1:0]                  curve_term;
  logic signed [ FitSumW-1:0]                  slope_q;
  logic signed [ FitSumW-1:0]                  curve_q;

  // Valley pick
  logic        [    GapW-1:0]                  run_count_q;
  logic        [   RankW-1:0]                  run_rank_q;
  ofs_t                                        run_low_q;
  logic        [    GapW-1:0]                  best_count_q;
  logic        [   RankW-1:0]                  best_rank_q;
  ofs_t                                        best_mid_q;
  logic                                        run_extend;
  logic        [   RankW-1:0]                  run_rank;
  ofs_t                                        run_low;
  ofs_t                                        gap_mid;
  ofs_t                                        extended_mid;
  ofs_t                                        run_mid;
  logic                                        run_wins;
  logic                                        gap_empty;
  logic                                        gap_empty_q;
  logic                                        valley_valid_q;
  valley_t                                     valley_q;

  assign s_axis_tready_o = stream_en_i;
  assign beat_take = s_axis_tvalid_i && s_axis_tready_o;

  // Beat index from TLAST alone. It is counted at acceptance because the buffer read
  // must leave in that cycle, and it stops at 72 so an overlong page never addresses
  // past the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
    end else if (beat_take) begin
      if (s_axis_tlast_i) begin
        next_index_q <= '0;
      end else if (next_index_q != BeatOver) begin
        next_index_q <= next_index_q + 1'b1;
      end
    end
  end

  // Input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_hdr_q   <= '0;
      beat_index_q <= '0;
    end else begin
      beat_valid_q <= beat_take;
      if (beat_take) begin
        beat_last_q  <= s_axis_tlast_i;
        beat_hdr_q   <= sense_hdr_t'(s_axis_tuser_i);
        beat_index_q <= next_index_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      beat_data_q <= s_axis_tdata_i;
    end
  end

  // The write data are gated with their valid. Straight from the beat flops they
  // would change 48.6 ps after the edge at the fast corner, inside the 50 ps hold of
  // the macro's data pins, and the gate also keeps those pins still between beats.
  assign page_wdata = beat_valid_q ? beat_data_q : '0;

  // Previous strobe buffer. Every page of a live read is 72 beats long, so the read of
  // beat n always comes well after the write of the previous strobe's beat n.
  vy_ram_1r1w #(
      .Words(BeatsPerPage),
      .Width(AxisW)
  ) u_page_buf (
      .clk_i  (clk_i),
      .we_i   (beat_valid_q && beat_index_q != BeatOver),
      .waddr_i(beat_index_q),
      .wdata_i(page_wdata),
      .re_i   (beat_take && next_index_q != BeatOver),
      .raddr_i(next_index_q),
      .rdata_o(prev_data)
  );

  // Beat checks
  sense_hdr_t hdr;
  ofs_t       page_offset;
  logic       first;
  logic       last_beat;
  logic       length_fault;
  logic       new_read;
  logic       first_bad;
  logic       next_bad;
  logic       start_live;
  logic       start_drop;
  logic       start_abandon;
  logic       drop_abandon;
  logic       drop_page;
  logic       page_live;
  logic       beat_fault;
  logic       beat_ok;
  logic       page_end;
  logic       read_end;

  assign hdr = beat_hdr_q;
  assign page_offset = hdr.offset;
  assign first = (beat_index_q == '0);
  assign last_beat = (beat_index_q == BeatLast);
  assign length_fault = beat_last_q ? !last_beat : last_beat;
  assign new_read = (hdr.strobe == '0);

  assign first_bad = (hdr.step == StepBad) || (32'(hdr.block) >= Blocks) ||
      (!qlc_i && hdr.ptype == PtypeQlcOnly);
  assign next_bad = (hdr.strobe != read_next_q) || (hdr.block != read_block_q) ||
      (hdr.ptype != read_ptype_q) || (hdr.step != read_step_q) ||
      (page_offset <= read_offset_q);

  // A strobe-0 page drops an incomplete read and then stands on its own checks
  assign start_abandon = new_read && (read_state_q == ReadActive);

  always_comb begin
    if (new_read) begin
      start_live = !first_bad;
      start_drop = first_bad;
    end else begin
      unique case (read_state_q)
        ReadActive: begin
          start_live = !next_bad;
          start_drop = next_bad;
        end
        ReadDrain: begin
          start_live = 1'b0;
          start_drop = 1'b0;
        end
        default: begin
          start_live = 1'b0;
          start_drop = 1'b1;
        end
      endcase
    end
  end

  assign page_live = first ? start_live : page_live_q;
  assign beat_fault = page_live && (length_fault || (!first && hdr != page_hdr_q));
  assign beat_ok = page_live && !beat_fault;
  assign page_end = beat_ok && last_beat;
  assign read_end = page_end && (hdr.strobe == last_strobe(hdr.step));

  // An abandoned read and a faulty first page of the next one drop two reads at once
  assign drop_abandon = beat_valid_q && first && start_abandon;
  assign drop_page = beat_valid_q && ((first && start_drop) || beat_fault);
  assign read_drop_o = 2'(drop_abandon) + 2'(drop_page);
  assign read_done_o = beat_valid_q && read_end;

  // Page and read state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_live_q     <= 1'b0;
      page_hdr_q      <= '0;
      page_low_q      <= '0;
      read_state_q    <= ReadIdle;
      read_block_q    <= '0;
      read_ptype_q    <= '0;
      read_step_q     <= '0;
      read_next_q     <= '0;
      read_offset_q   <= '0;
      read_first_q    <= '0;
      read_centre_q   <= '0;
      valley_block_q  <= '0;
      valley_ptype_q  <= '0;
      valley_seven_q  <= 1'b0;
      valley_span_q   <= '0;
      valley_low_q    <= '0;
      valley_centre_q <= '0;
      valley_high_q   <= '0;
    end else if (beat_valid_q) begin
      page_live_q <= beat_ok;

      if (first) begin
        page_hdr_q <= hdr;
      end

      if (first && start_live) begin
        page_low_q    <= read_offset_q;
        read_block_q  <= hdr.block;
        read_ptype_q  <= hdr.ptype;
        read_step_q   <= hdr.step;
        read_next_q   <= hdr.strobe + 1'b1;
        read_offset_q <= hdr.offset;
        if (new_read) begin
          read_first_q <= hdr.offset;
        end
        if (hdr.strobe == 3'd3) begin
          read_centre_q <= hdr.offset;
        end
      end

      // An abandoned read is dropped, but its strobe-0 successor still starts
      if (first && new_read && beat_ok) begin
        read_state_q <= ReadActive;
      end else if (drop_abandon || drop_page) begin
        read_state_q <= ReadDrain;
      end else if (read_end) begin
        read_state_q <= ReadIdle;
      end

      // The strobe offsets are held here because the next read may start in the
      // following cycle, while the fit still needs them
      if (read_end) begin
        valley_block_q  <= hdr.block;
        valley_ptype_q  <= hdr.ptype;
        valley_seven_q  <= hdr.step == 2'd2;
        valley_span_q   <= SpanW'(hdr.offset - read_first_q);
        valley_low_q    <= read_first_q;
        valley_centre_q <= read_centre_q;
        valley_high_q   <= hdr.offset;
      end
    end
  end

  // Popcount, first half
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_count[g] = popcount_group(beat_data_q[g*GroupW+:GroupW] ^ prev_data[g*GroupW+:GroupW]);
    end
  end

  always_ff @(posedge clk_i) begin
    group_count_q <= group_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_group_q <= '0;
    end else begin
      ctl_group_q.count          <= beat_valid_q && beat_ok && !new_read;
      ctl_group_q.page_first     <= first;
      ctl_group_q.gap            <= hdr.strobe - 3'd1;
      ctl_group_q.pick.gap_end   <= beat_valid_q && page_end && !new_read;
      ctl_group_q.pick.gap_first <= (hdr.strobe == 3'd1);
      ctl_group_q.pick.read_end  <= beat_valid_q && read_end && !new_read;
      ctl_group_q.pick.rank      <= gap_rank(hdr.step, hdr.strobe - 3'd1);
      ctl_group_q.pick.low       <= page_low_q;
      ctl_group_q.pick.high      <= hdr.offset;
    end
  end

  // Popcount, second half
  always_ff @(posedge clk_i) begin
    beat_pop_q <= ((BeatPopW'(group_count_q[0]) + BeatPopW'(group_count_q[1])) +
                   (BeatPopW'(group_count_q[2]) + BeatPopW'(group_count_q[3]))) +
                  ((BeatPopW'(group_count_q[4]) + BeatPopW'(group_count_q[5])) +
                   (BeatPopW'(group_count_q[6]) + BeatPopW'(group_count_q[7])));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_pop_q <= '0;
    end else begin
      ctl_pop_q <= ctl_group_q;
    end
  end

  // Gap count and fit sums
  assign slope_term = FitSumW'(SlopeWeights[ctl_pop_q.gap]) * FitSumW'($signed({1'b0, beat_pop_q}));
  assign curve_term = FitSumW'(CurveWeights[ctl_pop_q.gap]) * FitSumW'($signed({1'b0, beat_pop_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_count_q <= '0;
      ctl_gap_q   <= '0;
      slope_q     <= '0;
      curve_q     <= '0;
    end else begin
      ctl_gap_q <= ctl_pop_q.pick;
      if (ctl_pop_q.count) begin
        gap_count_q <= (ctl_pop_q.page_first ? '0 : gap_count_q) + GapW'(beat_pop_q);
        if (ctl_pop_q.page_first && ctl_pop_q.pick.gap_first) begin
          slope_q <= slope_term;
          curve_q <= curve_term;
        end else begin
          slope_q <= slope_q + slope_term;
          curve_q <= curve_q + curve_term;
        end
      end
    end
  end

  // Run of equal gaps
  assign run_extend = !ctl_gap_q.gap_first && (gap_count_q == run_count_q);
  assign run_low = run_extend ? run_low_q : ctl_gap_q.low;
  assign run_rank = (run_extend && run_rank_q < ctl_gap_q.rank) ? run_rank_q : ctl_gap_q.rank;
  assign gap_mid = midpoint(ctl_gap_q.low, ctl_gap_q.high);
  assign extended_mid = midpoint(run_low_q, ctl_gap_q.high);
  assign run_mid = run_extend ? extended_mid : gap_mid;

  // Best run. Ranks are unique within a read, so an equal count and an equal rank can
  // only mean the best run is the one being extended, and it must take the new end.
  assign run_wins = ctl_gap_q.gap_first || (gap_count_q < best_count_q) ||
      ((gap_count_q == best_count_q) && (run_rank <= best_rank_q));

  assign gap_empty = (!ctl_gap_q.gap_first && gap_empty_q) || gap_count_q == '0;

  always_ff @(posedge clk_i) begin
    if (ctl_gap_q.gap_end) begin
      run_count_q <= gap_count_q;
      run_rank_q  <= run_rank;
      run_low_q   <= run_low;
      gap_empty_q <= gap_empty;
    end
    if (ctl_gap_q.gap_end && run_wins) begin
      best_count_q <= gap_count_q;
      best_rank_q  <= run_rank;
      best_mid_q   <= run_mid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valley_valid_q <= 1'b0;
      valley_q       <= '0;
    end else begin
      valley_valid_q <= ctl_gap_q.read_end;
      if (ctl_gap_q.read_end) begin
        valley_q.ptype <= valley_ptype_q;
        valley_q.block <= valley_block_q;
      end
    end
  end

  assign valley_valid_o = valley_valid_q;
  assign valley_o = valley_q;

  // Fit setup, in the cycle the last gap finishes
  logic                  slope_neg;
  logic [   FitSumW-2:0] slope_magnitude;
  logic [   FitSumW-2:0] curve_magnitude;
  logic                  curve_pos;
  logic [     SpanW+1:0] span_x4;
  logic [NumeratorW-1:0] numerator;
  logic                  fit_down;
  logic [  FitSteps-1:0] fit_step_q;
  logic [NumeratorW-1:0] numerator_q;
  logic [  DivisorW-1:0] divisor_q;
  logic [ MultipleW-1:0] divisor_x3_q;
  logic [ MultipleW-1:0] divisor_x5_q;
  logic [ MultipleW-1:0] divisor_x7_q;
  logic                  fit_skip_q;
  logic                  fit_down_q;
  logic [     SpanW-1:0] fit_limit_q;
  ofs_t                  fit_end_q;
  ofs_t                  fit_midpoint_q;

  // A negative P is inverted to |P| - 1 and S is added back, so |P| costs no carry
  // chain ahead of the multiply. Q only matters when it is positive, and then its low
  // 17 bits are its value.
  assign slope_neg = slope_q[FitSumW-1];
  assign slope_magnitude = (FitSumW - 1)'(slope_q ^ {FitSumW{slope_neg}});
  assign curve_magnitude = curve_q[FitSumW-2:0];
  assign curve_pos = !curve_q[FitSumW-1] && curve_q != '0;
  assign span_x4 = {valley_span_q, 2'b00};
  assign numerator = NumeratorW'(span_x4) * NumeratorW'(slope_magnitude) +
      (slope_neg ? NumeratorW'(span_x4) : '0) + NumeratorW'({curve_magnitude, 4'b0000}) -
      NumeratorW'(curve_magnitude);

  // P = 0 gives u = 0, which leaves the centre strobe in either direction
  assign fit_down = !slope_neg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_step_q <= '0;
    end else begin
      fit_step_q <= {fit_step_q[FitSteps-2:0], ctl_gap_q.read_end};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_gap_q.read_end) begin
      numerator_q <= numerator;
      divisor_q <= DivisorW'(curve_magnitude) * DivisorW'(30);
      divisor_x3_q <= MultipleW'(curve_magnitude) * MultipleW'(90);
      divisor_x5_q <= MultipleW'(curve_magnitude) * MultipleW'(150);
      divisor_x7_q <= MultipleW'(curve_magnitude) * MultipleW'(210);
      fit_skip_q <= !valley_seven_q || gap_empty || !curve_pos;
      fit_down_q <= fit_down;
      fit_limit_q <= fit_down ? SpanW'(valley_centre_q - valley_low_q) :
          SpanW'(valley_high_q - valley_centre_q);
      fit_end_q <= fit_down ? valley_low_q : valley_high_q;
      fit_midpoint_q <= run_wins ? run_mid : best_mid_q;
    end
  end

  // Multiples k D of the divisor
  logic [7:0][MultipleW-1:0] divisor_times;

  assign divisor_times[0] = '0;
  assign divisor_times[1] = MultipleW'(divisor_q);
  assign divisor_times[2] = MultipleW'({divisor_q, 1'b0});
  assign divisor_times[3] = divisor_x3_q;
  assign divisor_times[4] = MultipleW'({divisor_q, 2'b00});
  assign divisor_times[5] = divisor_x5_q;
  assign divisor_times[6] = MultipleW'({divisor_x3_q, 1'b0});
  assign divisor_times[7] = divisor_x7_q;

  // Quotient bits 7 and 6, and N >= 256 D
  logic [              4:1][Trial1W-1:0] trial1;
  logic [              4:1]              above1;
  logic [  Remainder1W-1:0]              remainder1;
  logic [              1:0]              digit1;
  logic [  Remainder1W-1:0]              remainder1_q;
  logic [QuotientHighW-1:0]              quotient_high_q;
  logic                                  fit_saturated_q;

  always_comb begin
    remainder1 = Remainder1W'(numerator_q);
    digit1 = '0;
    for (int unsigned k = 1; k <= 4; k++) begin
      trial1[k] = Trial1W'(numerator_q) - Trial1W'({divisor_times[k], 6'b000000});
      above1[k] = !trial1[k][Trial1W-1];
    end
    for (int unsigned k = 1; k <= 3; k++) begin
      if (above1[k]) begin
        remainder1 = Remainder1W'(trial1[k]);
        digit1 = 2'(k);
      end
    end
  end

  // Quotient bits 5 to 3
  logic [            7:1][Trial2W-1:0] trial2;
  logic [            7:1]              above2;
  logic [Remainder2W-1:0]              remainder2;
  logic [     DigitW-1:0]              digit2;
  logic [Remainder2W-1:0]              remainder2_q;

  always_comb begin
    remainder2 = Remainder2W'(remainder1_q);
    digit2 = '0;
    for (int unsigned k = 1; k <= 7; k++) begin
      trial2[k] = Trial2W'(remainder1_q) - Trial2W'({divisor_times[k], 3'b000});
      above2[k] = !trial2[k][Trial2W-1];
      if (above2[k]) begin
        remainder2 = Remainder2W'(trial2[k]);
        digit2 = DigitW'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fit_step_q[0]) begin
      remainder1_q <= remainder1;
      quotient_high_q <= QuotientHighW'({digit1, 3'b000});
      fit_saturated_q <= above1[4];
    end
    if (fit_step_q[1]) begin
      remainder2_q         <= remainder2;
      quotient_high_q[2:0] <= digit2;
    end
  end

  // Quotient bits 2 to 0. The eight valleys that the last digit can give are formed
  // beside its compares, so only a select follows them.
  logic [7:1][Trial3W-1:0] trial3;
  logic [7:1]              above3;
  logic [7:0][  SpanW-1:0] shift;
  logic [7:0]              clamp;
  ofs_t [7:0]              candidate;
  ofs_t                    fit_valley;
  ofs_t                    valley_offset_q;

  always_comb begin
    for (int unsigned k = 0; k < 8; k++) begin
      shift[k] = {quotient_high_q, DigitW'(k)};
      clamp[k] = fit_saturated_q || shift[k] >= fit_limit_q;
      if (clamp[k]) begin
        candidate[k] = fit_end_q;
      end else if (fit_down_q) begin
        candidate[k] = valley_centre_q - ofs_t'(shift[k]);
      end else begin
        candidate[k] = valley_centre_q + ofs_t'(shift[k]);
      end
    end
    fit_valley = candidate[0];
    for (int unsigned k = 1; k <= 7; k++) begin
      trial3[k] = Trial3W'(remainder2_q) - Trial3W'(divisor_times[k]);
      above3[k] = !trial3[k][Trial3W-1];
      if (above3[k]) begin
        fit_valley = candidate[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valley_offset_q <= '0;
    end else if (fit_step_q[FitSteps-1]) begin
      valley_offset_q <= fit_skip_q ? fit_midpoint_q : fit_valley;
    end
  end

  assign valley_offset_o = valley_offset_q;

  // Checks
  logic [AxisW+SenseHdrW:0] port_payload;
  logic                     valley_read_end;
  logic                     read_busy;
  logic                     rank_tie;

  assign port_payload = {s_axis_tlast_i, s_axis_tuser_i, s_axis_tdata_i};
  assign valley_read_end = read_done_o && (hdr.step != 2'd0);
  assign read_busy = (read_state_q == ReadActive);
  assign rank_tie = !ctl_gap_q.gap_first && (gap_count_q == best_count_q) &&
      (run_rank == best_rank_q);

  // Restoring division leaves each remainder below the divisor at the next step's scale
  logic                   fit_checked;
  logic [Remainder1W-1:0] remainder1_bound;
  logic [Remainder2W-1:0] remainder2_bound;

  assign fit_checked = !fit_skip_q && !fit_saturated_q;
  assign remainder1_bound = {divisor_q, 6'b000000};
  assign remainder2_bound = {divisor_q, 3'b000};

  // The valley check keeps its own history, because $past would reach back across a
  // short reset into the state before it
  logic [LatValley-2:0] read_end_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_end_delay_q <= '0;
    end else begin
      read_end_delay_q <= {read_end_delay_q[LatValley-3:0], valley_read_end};
    end
  end

  `VY_ASSERT_INIT(a_eight_groups, Groups == 8)
  `VY_ASSERT_INIT(a_page_fits, PageBits < (1 << GapW) && BeatsPerPage <= (1 << BeatW))
  `VY_ASSERT_HANDSHAKE(a_sense_in, s_axis_tvalid_i, s_axis_tready_o, port_payload)
  `VY_ASSERT(a_ready_low_in_reset, !rst_ni |-> !s_axis_tready_o, clk_i, 1'b1)
  `VY_ASSERT(a_valley_per_read, valley_valid_o == read_end_delay_q[LatValley-2])
  `VY_ASSERT(a_done_or_drop, !(read_done_o && read_drop_o != '0))
  `VY_PROVE(a_beat_pop_max, !ctl_pop_q.count || beat_pop_q <= BeatPopW'(AxisW))
  `VY_PROVE(a_gap_count_max, gap_count_q <= GapW'(PageBits))
  `VY_PROVE(a_over_page_drained, !beat_valid_q || beat_index_q != BeatOver || !page_live_q)
  `VY_PROVE(a_live_page_in_read, !beat_valid_q || first || !page_live_q || read_busy)
  `VY_PROVE(a_next_strobe, !read_busy || read_next_q <= last_strobe(read_step_q) + 3'd1)
  `VY_PROVE(a_gap_ascends, !ctl_gap_q.gap_end || ctl_gap_q.low < ctl_gap_q.high)
  `VY_PROVE(a_run_ascends, !(ctl_gap_q.gap_end && run_extend) || run_low_q < ctl_gap_q.low)
  `VY_PROVE(a_mid_in_run, !ctl_gap_q.gap_end || (run_mid >= run_low && run_mid < ctl_gap_q.high))
  `VY_PROVE(a_rank_tie_extends, !(ctl_gap_q.gap_end && rank_tie) || run_extend)
  `VY_ASSERT_INIT(a_fit_before_update, FitSteps + 1 == LatUpdate)
  `VY_PROVE(a_fit_apart, !ctl_gap_q.read_end || fit_step_q == '0)
  `VY_PROVE(a_fit_remainder1, !(fit_step_q[1] && fit_checked) || remainder1_q < remainder1_bound)
  `VY_PROVE(a_fit_remainder2, !(fit_step_q[2] && fit_checked) || remainder2_q < remainder2_bound)

endmodule
