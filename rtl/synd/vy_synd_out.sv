// The m_axis stream. At an emitting end decision the packet is sent from a one-beat
// output register, payload beats first and the status beat last. A payload beat is
// half a column of the output decision buffer, so the buffer is read once for every
// two beats, a cycle ahead of the first. Status-only packets wait in a two-entry
// register and go out only between decode packets, back to back while the port is ready.
// Those that waited behind a decode packet go out before the next one: from the cycle
// after its status handshake, obuf_free_o stays low while a status-only beat is queued,
// for at most 32 status-only loads.
module vy_synd_out
  import vy_pkg::*;
#(
  parameter int unsigned PayloadCols = NumCols - 2
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // rst_ni also disables the assertions, that use is not a flop
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic                  dec_end_valid_i,
  input  dec_end_t              dec_end_i,
  input  logic     [CountW-1:0] corrected_i,
  output logic                  obuf_free_o,
  output logic                  buf_re_o,
  output logic     [  ColW-1:0] buf_col_o,
  input  gf_t      [     Z-1:0] buf_word_i,

  input  logic         so_valid_i,
  input  status_only_t so_i,
  output logic         so_ready_o,

  output logic             m_axis_tvalid_o,
  input  logic             m_axis_tready_i,
  output logic [AxisW-1:0] m_axis_tdata_o,
  output logic             m_axis_tlast_o,
  output logic             m_axis_tuser_o,

  output logic            pkt_done_o,
  output logic [TagW-1:0] pkt_done_tag_o
);

  `include "vy_assert.svh"

  localparam int unsigned MaxBeats = PayloadCols * Z / SymsPerBeat;
  localparam int unsigned BeatW = $clog2(MaxBeats + 1);
  localparam int unsigned BeatsPerCol = Z / SymsPerBeat;

  typedef logic [BeatsPerCol-1:0][AxisW-1:0] column_beats_t;

  // Decode packet state
  logic                dec_take;
  logic                busy_q;
  logic                busy_d;
  logic                status_loaded_q;
  logic                status_loaded_d;
  logic    [BeatW-1:0] beat_q;
  logic    [BeatW-1:0] beat_d;
  logic    [BeatW-1:0] pay_beats_q;
  status_t             status_q;
  status_t             dec_status;

  assign dec_take = dec_end_valid_i && dec_end_i.emit;

  always_comb begin
    dec_status            = '0;
    dec_status.tag        = dec_end_i.tag;
    dec_status.outcome    = dec_end_i.success ? OutSuccess : OutFail;
    dec_status.step       = dec_end_i.step;
    dec_status.iterations = dec_end_i.iterations;
    dec_status.corrected  = corrected_i;
    dec_status.profile    = dec_end_i.profile;
  end

  always_ff @(posedge clk_i) begin
    if (dec_take) begin
      status_q    <= dec_status;
      pay_beats_q <= BeatW'(BeatsPerCol) * (BeatW'(NumCols) - BeatW'(dec_end_i.rows));
    end
  end

  // Output register
  logic                     tvalid_q;
  logic                     tvalid_d;
  logic         [AxisW-1:0] tdata_q;
  logic         [AxisW-1:0] tdata_d;
  logic                     tlast_q;
  logic                     tlast_d;
  logic                     out_ready;
  logic                     dec_load;
  logic                     so_load;
  logic                     accept;
  logic                     status_accept;
  logic                     dec_done;
  status_t                  out_status;

  // Status-only holding register, head and second entry. The second entry keeps
  // so_ready_o a register while a status-only beat can still be loaded every cycle.
  logic                     so_full_q;
  logic                     so_full_d;
  logic                     so_next_q;
  logic                     so_next_d;
  logic                     so_push;
  status_only_t             so_q;
  status_only_t             so_next_data_q;
  status_t                  so_status;

  always_comb begin
    so_status         = '0;
    so_status.tag     = so_q.tag;
    so_status.outcome = so_q.outcome;
    so_status.step    = so_q.step;
    so_status.profile = so_q.profile;
  end

  assign out_ready     = !tvalid_q || m_axis_tready_i;
  assign accept        = tvalid_q && m_axis_tready_i;
  assign status_accept = accept && tlast_q;
  assign dec_done      = busy_q && status_loaded_q && status_accept;

  // A decode packet is pending from its end decision until its status beat is
  // accepted, and status-only packets are held back over that time so they never
  // delay it. The next status-only beat is loaded in the cycle after that handshake,
  // and from that cycle no end decision is taken while one is queued (window_q).
  assign dec_load      = busy_q && !status_loaded_q && out_ready;
  assign so_load       = so_full_q && !busy_q && !dec_take && out_ready;

  // Buffer reads. The read data holds until the next read, so the next column is
  // read with the second beat of a column.
  column_beats_t buf_beats;
  logic          next_col;

  assign buf_beats = column_beats_t'(buf_word_i);
  assign next_col  = dec_load && beat_q[0] && beat_q + 1'b1 < pay_beats_q;
  assign buf_re_o  = dec_take || next_col;
  assign buf_col_o = dec_take ? '0 : ColW'(beat_q >> 1) + 1'b1;

  always_comb begin
    busy_d          = busy_q;
    status_loaded_d = status_loaded_q;
    beat_d          = beat_q;
    tvalid_d        = tvalid_q && !m_axis_tready_i;
    tdata_d         = tdata_q;
    tlast_d         = tlast_q;

    if (dec_done) begin
      busy_d = 1'b0;
    end

    if (dec_load) begin
      tvalid_d = 1'b1;
      if (beat_q == pay_beats_q) begin
        tdata_d         = status_q;
        tlast_d         = 1'b1;
        status_loaded_d = 1'b1;
      end else begin
        tdata_d = buf_beats[beat_q[0]];
        tlast_d = 1'b0;
        beat_d  = beat_q + 1'b1;
      end
    end else if (so_load) begin
      tvalid_d = 1'b1;
      tdata_d  = so_status;
      tlast_d  = 1'b1;
    end

    if (dec_take) begin
      busy_d          = 1'b1;
      status_loaded_d = 1'b0;
      beat_d          = '0;
    end
  end

  // Status-only entries
  assign so_push   = so_valid_i && so_ready_o;
  assign so_full_d = so_next_q || (so_full_q && !so_load) || so_push;
  assign so_next_d = (so_next_q && !so_load) || (so_full_q && !so_load && so_push);

  // Status-only beats first. The run after a decode packet's status handshake H is
  // the longest series of cycles from H + 1 on in each of which a status-only beat is
  // held here and fewer than RunLoads were loaded in the earlier cycles of the series.
  // window_q is set in H + 1 and after every cycle of the run. vy_rrc hands a beat
  // over in E + 3 at the earliest, and later only while this register holds an older
  // one, so a beat is held here exactly while it is queued, from E + 4 up to the cycle
  // in which it is loaded. obuf_free_o is low in the run, so every emitting end
  // decision, held or at its own Y, is taken after it. RunLoads covers the at most
  // NumTags - 1 beats queued in H.
  localparam int unsigned RunLoads = 32;
  localparam int unsigned RunW = $clog2(RunLoads + 1);

  logic            window_q;
  logic            window_d;
  logic [RunW-1:0] run_loads_q;
  logic [RunW-1:0] run_loads_d;
  logic            run;
  logic            run_d;

  assign run         = window_q && so_full_q && (run_loads_q < RunW'(RunLoads));
  assign window_d    = dec_done || run;
  assign run_loads_d = dec_done ? '0 : run_loads_q + RunW'(run && so_load);
  assign run_d       = window_d && so_full_d && (run_loads_d < RunW'(RunLoads));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      status_loaded_q <= 1'b0;
      beat_q          <= '0;
      tvalid_q        <= 1'b0;
      tlast_q         <= 1'b0;
      so_full_q       <= 1'b0;
      so_next_q       <= 1'b0;
      window_q        <= 1'b0;
      run_loads_q     <= '0;
      obuf_free_o     <= 1'b0;
    end else begin
      busy_q          <= busy_d;
      status_loaded_q <= status_loaded_d;
      beat_q          <= beat_d;
      tvalid_q        <= tvalid_d;
      tlast_q         <= tlast_d;
      so_full_q       <= so_full_d;
      so_next_q       <= so_next_d;
      window_q        <= window_d;
      run_loads_q     <= run_loads_d;
      obuf_free_o     <= !busy_d && !run_d;
    end
  end

  always_ff @(posedge clk_i) begin
    tdata_q <= tdata_d;
    if (so_next_q && so_load) begin
      so_q <= so_next_data_q;
    end else if (so_push && (!so_full_q || so_load)) begin
      so_q <= so_i;
    end
    if (so_push) begin
      so_next_data_q <= so_i;
    end
  end

  assign so_ready_o      = !so_next_q;
  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tlast_o  = tlast_q;
  assign m_axis_tuser_o  = tlast_q;
  assign pkt_done_o      = status_accept;
  assign out_status      = status_t'(tdata_q);
  assign pkt_done_tag_o  = out_status.tag;

  // Fields not used here
  logic unused_fields;
  assign unused_fields = ^{dec_end_i.dpar, dec_end_i.aborted, out_status};

  `VY_ASSERT_HANDSHAKE(a_m_axis, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tlast_o,
                                                                    m_axis_tuser_o})
  `VY_ASSERT_HANDSHAKE(a_so, so_valid_i, so_ready_o, so_i)
  `VY_ASSERT(a_dec_end_free, dec_take |-> obuf_free_o && !busy_q)
  `VY_ASSERT(
      a_dec_end_rows,
      dec_take |-> dec_end_i.rows >= RowCntW'(NumCols - PayloadCols) && dec_end_i.rows <= RowCntW'(MaxRows))
  `VY_ASSERT(a_dec_end_emit, dec_take |-> !dec_end_i.aborted)
  `VY_PROVE(a_beat_range, !busy_q || beat_q <= pay_beats_q)
  `VY_PROVE(a_beats_even, !busy_q || !pay_beats_q[0])
  `VY_PROVE(a_buf_col_range, !buf_re_o || 32'(buf_col_o) < PayloadCols)
  `VY_PROVE(a_load_exclusive, !(dec_load && so_load))
  `VY_PROVE(a_tuser_last, !m_axis_tvalid_o || m_axis_tuser_o == m_axis_tlast_o)
  `VY_PROVE(a_status_only_idle, !so_load || (!busy_q && !dec_take))
  `VY_PROVE(a_so_next_full, !so_next_q || so_full_q)
  `VY_ASSERT_INIT(a_run_covers_tags, NumTags <= RunLoads)
  `VY_PROVE(a_obuf_free, !obuf_free_o || (!busy_q && !run))
  `VY_PROVE(a_window_idle, !window_q || !busy_q)
  `VY_PROVE(a_run_loads, 32'(run_loads_q) <= RunLoads)
  `VY_PROVE(a_run_no_take, !(run && dec_take))
  `VY_PROVE(a_run_so_load, !(run && out_ready) || so_load)

endmodule
