// Strobe collection and conversion control of vy_ingest. Strobe pages pass an
// input register and are then checked against the job state and accumulated into
// a strobe-count memory that holds one count per codeword bit. When a read is
// complete and a channel page is free, the memory is read out one word per two page
// addresses for vy_ingest_llr, and the page is pushed to the ready queue exactly
// TConv - 1 cycles after the conversion start.
module vy_ingest_strobe
  import vy_pkg::*;
#(
  localparam int unsigned CountWordW = AxisW * StrobeW
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,

  input  logic                  s_axis_tvalid_i,
  output logic                  s_axis_tready_o,
  input  logic      [AxisW-1:0] s_axis_tdata_i,
  input  logic                  s_axis_tlast_i,
  input  page_hdr_t             s_axis_tuser_i,

  input logic [NumProfiles-1:0] prof_valid_i,

  input logic [NumTags-1:0]            job_live_i,
  input logic [NumTags-1:0]            job_expect_i,
  input logic [NumTags-1:0][StepW-1:0] job_step_i,
  input logic [NumTags-1:0]            job_abort_i,

  output ingest_ev_t            ev_o,
  output logic                  conv_release_o,
  output logic       [TagW-1:0] conv_release_tag_o,
  output logic                  in_stall_o,
  output logic                  in_busy_o,
  output logic       [TagW-1:0] in_tag_o,
  input  logic                  timeout_i,
  input  logic       [TagW-1:0] timeout_tag_i,

  output logic [CountWordW-1:0] counts_o,
  output logic                  half_o,
  output logic                  tbl_load_o,
  output logic [     StepW-1:0] step_o,

  output logic              chw_valid_o,
  output logic              chw_page_o,
  output logic [PageAw-1:0] chw_addr_o,

  output logic   rdy_valid_o,
  output ready_t rdy_o,
  input  logic   page_release_i,
  input  logic   page_release_page_i
);

  `include "vy_assert.svh"

  // verilator lint_off SYNCASYNCNET  // rst_ni also disables the assertions, that use is not a flop

  localparam int unsigned MemAw = $clog2(BeatsPerPage);
  localparam int unsigned BeatW = 7;
  localparam logic [BeatW-1:0] BeatLast = BeatW'(BeatsPerPage - 1);
  localparam int unsigned ConvW = 8;
  localparam logic [ConvW-1:0] ConvLastToken = ConvW'(ConvCycles - 1);
  localparam logic [ConvW-1:0] ConvLastRead = ConvW'(ConvCycles - 2);
  localparam logic [ConvW-1:0] ConvPush = ConvW'(TConv - 2);
  localparam int unsigned NumPages = 2;
  localparam int unsigned FreeCntW = $clog2(NumPages + 1);
  localparam logic [FreeCntW-1:0] AllFree = FreeCntW'(NumPages);
  localparam logic [StepW-1:0] MaxStep = 2'd2;

  // Last strobe index of a read of each step
  function automatic logic [StrobeW-1:0] last_strobe(input logic [StepW-1:0] step);
    unique case (step)
      2'd0:    return 3'd0;
      2'd1:    return 3'd2;
      default: return 3'd6;
    endcase
  endfunction

  // Conversion pipeline token, one per page word
  typedef struct packed {
    logic valid;
    logic half;
    logic [PageAw-1:0] addr;
  } token_t;

  // Input register
  logic                                in_valid_q;
  logic      [   AxisW-1:0]            in_data_q;
  logic                                in_last_q;
  page_hdr_t                           in_user_q;
  logic                                in_ready;
  logic                                in_accept;

  page_hdr_t                           hdr;
  logic                                hs;
  logic                                first;

  // Input page state
  logic                                page_active_q;
  logic                                page_load_q;
  logic                                page_long_q;
  page_hdr_t                           page_hdr_q;
  logic      [   BeatW-1:0]            beat_q;

  // Read being loaded
  logic                                rd_active_q;
  logic      [    TagW-1:0]            rd_tag_q;
  logic      [   StepW-1:0]            rd_step_q;
  logic      [ StrobeW-1:0]            rd_next_q;

  // Job shadow of profile and last step
  logic      [ NumTags-1:0][ProfW-1:0] job_prof_q;
  logic      [ NumTags-1:0][StepW-1:0] job_last_q;

  // Complete read held for conversion
  logic                                held_q;
  logic                                mem_full_q;
  logic      [    TagW-1:0]            held_tag_q;
  logic      [   StepW-1:0]            held_step_q;
  logic                                conv_active_q;
  logic      [   ConvW-1:0]            conv_cnt_q;
  logic                                conv_page_q;
  logic      [FreeCntW-1:0]            free_cnt_q;
  logic                                free_head_q;

  // Abandon and discard requests
  logic                                rd_timeout;
  logic                                rd_abort;
  logic                                rd_live;
  logic                                held_abort;
  logic                                switch_hold;

  // Input register. TUSER and TDATA feed nothing else, which keeps the port off the
  // header decode paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_user_q  <= '0;
    end else if (s_axis_tready_o) begin
      in_valid_q <= s_axis_tvalid_i;
      if (s_axis_tvalid_i) begin
        in_last_q <= s_axis_tlast_i;
        in_user_q <= s_axis_tuser_i;
      end
    end
  end

  assign in_accept = s_axis_tvalid_i && s_axis_tready_o;

  always_ff @(posedge clk_i) begin
    if (in_accept) begin
      in_data_q <= s_axis_tdata_i;
    end
  end

  assign hdr = in_user_q;
  assign first = !page_active_q;
  assign hs = in_valid_q && in_ready;

  assign held_abort = held_q && job_abort_i[held_tag_q];
  assign rd_abort = rd_active_q && job_abort_i[rd_tag_q] && !held_abort;
  assign rd_timeout = rd_active_q && timeout_i && (timeout_tag_i == rd_tag_q);
  assign rd_live = rd_active_q && !job_abort_i[rd_tag_q];

  // A page of another read ends the incomplete one first, the new page waits a cycle
  assign switch_hold = cfg_i.enable && rd_live && first && in_valid_q &&
      ((hdr.tag != rd_tag_q) || (hdr.step != rd_step_q));

  // The input also pauses for the cycle in which a loading read is discarded
  assign in_ready = cfg_i.enable && !mem_full_q && !switch_hold &&
      !(rd_active_q && job_abort_i[rd_tag_q]);
  assign in_stall_o = !in_ready;
  assign s_axis_tready_o = cfg_i.enable && (!in_valid_q || in_ready);

  // Beat classification
  typedef enum logic [1:0] {
    BeatDrain,
    BeatLoad,
    BeatError
  } beat_e;

  beat_e               beat_kind;
  logic  [  BeatW-1:0] beat_idx;
  logic  [StrobeW-1:0] beat_strobe;
  logic                new_read;
  logic                read_done;
  logic                next_strobe;
  logic                load_write;
  logic                long_start;
  logic  [  StepW-1:0] create_last;

  assign create_last = (hdr.last_step > MaxStep) ? MaxStep : hdr.last_step;
  assign beat_idx    = first ? '0 : beat_q;
  assign beat_strobe = first ? hdr.strobe : page_hdr_q.strobe;

  always_comb begin
    ev_o           = '0;
    ev_o.tag       = hdr.tag;
    ev_o.profile   = hdr.profile;
    ev_o.last_step = create_last;
    beat_kind      = BeatDrain;
    new_read       = 1'b0;

    if (switch_hold) begin
      ev_o.input_error = 1'b1;
      ev_o.tag         = rd_tag_q;
    end else if (hs && first) begin
      if (hdr.epoch != cfg_i.epoch) begin
        ev_o.drop = 1'b1;
      end else if (rd_live && (hdr.tag == rd_tag_q) && (hdr.step == rd_step_q)) begin
        if (hdr.strobe == rd_next_q) begin
          beat_kind = BeatLoad;
        end else begin
          beat_kind        = BeatError;
          ev_o.input_error = 1'b1;
        end
      end else if (hdr.step == '0) begin
        if (job_live_i[hdr.tag]) begin
          ev_o.proto_err = 1'b1;
        end else begin
          ev_o.create = 1'b1;
          if (!prof_valid_i[hdr.profile]) begin
            ev_o.bad_profile = 1'b1;
          end else if (hdr.strobe != '0) begin
            ev_o.input_error = 1'b1;
          end else begin
            ev_o.read_start = 1'b1;
            beat_kind       = BeatLoad;
            new_read        = 1'b1;
          end
        end
      end else if ((hdr.step <= MaxStep) && job_expect_i[hdr.tag] &&
                   (job_step_i[hdr.tag] == hdr.step) && !job_abort_i[hdr.tag]) begin
        if (hdr.strobe == '0) begin
          ev_o.read_start = 1'b1;
          beat_kind       = BeatLoad;
          new_read        = 1'b1;
        end else begin
          ev_o.input_error = 1'b1;
        end
      end else begin
        ev_o.drop = 1'b1;
      end
    end else if (hs && page_load_q && rd_live) begin
      ev_o.tag = rd_tag_q;
      if (hdr != page_hdr_q) begin
        beat_kind        = BeatError;
        ev_o.input_error = 1'b1;
      end else begin
        beat_kind = BeatLoad;
      end
    end else if (hs && page_long_q && rd_live && in_last_q) begin
      beat_kind        = BeatError;
      ev_o.tag         = rd_tag_q;
      ev_o.input_error = 1'b1;
    end

    // Page length on a loading beat
    read_done   = 1'b0;
    next_strobe = 1'b0;
    load_write  = 1'b0;
    long_start  = 1'b0;
    if (beat_kind == BeatLoad) begin
      if (in_last_q && (beat_idx != BeatLast)) begin
        beat_kind        = BeatError;
        ev_o.input_error = 1'b1;
        ev_o.read_start  = 1'b0;
        new_read         = 1'b0;
      end else begin
        load_write = 1'b1;
        if (in_last_q) begin
          if (beat_strobe == last_strobe(rd_step_q)) begin
            read_done      = 1'b1;
            ev_o.read_done = 1'b1;
          end else begin
            next_strobe = 1'b1;
          end
        end else if (beat_idx == BeatLast) begin
          long_start = 1'b1;
        end
      end
    end
  end

  // Input and read state
  logic rd_end;

  assign rd_end = rd_abort || rd_timeout || (beat_kind == BeatError) || read_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_active_q <= 1'b0;
      page_load_q   <= 1'b0;
      page_long_q   <= 1'b0;
      page_hdr_q    <= '0;
      beat_q        <= '0;
      rd_active_q   <= 1'b0;
      rd_tag_q      <= '0;
      rd_step_q     <= '0;
      rd_next_q     <= '0;
    end else begin
      if (hs) begin
        page_active_q <= !in_last_q;
        if (first) begin
          page_hdr_q <= hdr;
          beat_q     <= 1;
        end else if (beat_q != '1) begin
          beat_q <= beat_q + 1'b1;
        end
        page_load_q <= (beat_kind == BeatLoad) && !in_last_q && !long_start;
        page_long_q <= (page_long_q || long_start) && !in_last_q;
      end

      if (new_read) begin
        rd_active_q <= 1'b1;
        rd_tag_q    <= hdr.tag;
        rd_step_q   <= hdr.step;
        rd_next_q   <= '0;
      end else if (next_strobe) begin
        rd_next_q <= rd_next_q + 1'b1;
      end

      // A timeout may hit a read that starts in this very cycle
      if (rd_end || (new_read && timeout_i && (timeout_tag_i == hdr.tag)) || switch_hold) begin
        rd_active_q <= 1'b0;
        page_load_q <= 1'b0;
        page_long_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_o.create) begin
      job_prof_q[hdr.tag] <= hdr.profile;
      job_last_q[hdr.tag] <= create_last;
    end
  end

  assign in_busy_o = (page_load_q || page_long_q) || (hs && new_read);
  assign in_tag_o  = page_active_q ? page_hdr_q.tag : hdr.tag;

  // Strobe-count memory, strobe 0 writes and later strobes read-modify-write
  logic                  cm_we_q;
  logic [     MemAw-1:0] cm_waddr_q;
  logic                  cm_clear_q;
  logic [     AxisW-1:0] cm_bits_q;
  logic [CountWordW-1:0] cm_wdata;
  logic                  cm_re;
  logic [     MemAw-1:0] cm_raddr;
  logic [CountWordW-1:0] cm_rdata;
  logic                  cm_rmw_re;
  logic                  conv_re;

  assign cm_rmw_re = load_write && (beat_strobe != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_we_q <= 1'b0;
    end else begin
      cm_we_q <= load_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_write) begin
      cm_waddr_q <= MemAw'(beat_idx);
      cm_clear_q <= (beat_strobe == '0);
      cm_bits_q  <= in_data_q;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < AxisW; k++) begin
      cm_wdata[StrobeW*k+:StrobeW] = (cm_clear_q ? '0 : cm_rdata[StrobeW*k+:StrobeW]) +
          StrobeW'(cm_bits_q[k]);
    end
  end

  assign cm_re    = cm_rmw_re || conv_re;
  assign cm_raddr = cm_rmw_re ? MemAw'(beat_idx) : MemAw'(conv_cnt_q[ConvW-1:1]);

  vy_ram_1r1w #(
      .Words(BeatsPerPage),
      .Width(CountWordW)
  ) u_counts (
    .clk_i  (clk_i),
    .we_i   (cm_we_q),
    .waddr_i(cm_waddr_q),
    .wdata_i(cm_wdata),
    .re_i   (cm_re),
    .raddr_i(cm_raddr),
    .rdata_o(cm_rdata)
  );

  // Channel pages, handed out in the order they became free
  logic                conv_start;
  logic                conv_push;
  logic                conv_discard;
  logic                take_page;
  logic [FreeCntW-1:0] free_cnt;
  logic                free_head;

  always_comb begin
    free_cnt  = free_cnt_q;
    free_head = free_head_q;
    if (page_release_i) begin
      if (free_cnt == '0) begin
        free_head = page_release_page_i;
      end
      free_cnt = free_cnt + 1'b1;
    end
    if (conv_discard && conv_active_q) begin
      if (free_cnt == '0) begin
        free_head = conv_page_q;
      end
      free_cnt = free_cnt + 1'b1;
    end
    take_page  = free_head;
    conv_start = (read_done || (held_q && !conv_active_q && !held_abort)) && (free_cnt != '0);
    if (conv_start) begin
      if (free_cnt == AllFree) begin
        free_head = !free_head;
      end
      free_cnt = free_cnt - 1'b1;
    end
  end

  assign conv_discard = held_abort;
  assign conv_push    = conv_active_q && (conv_cnt_q == ConvPush) && !conv_discard;
  assign conv_re      = conv_active_q && (conv_cnt_q <= ConvLastToken) && !conv_cnt_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      mem_full_q    <= 1'b0;
      held_tag_q    <= '0;
      held_step_q   <= '0;
      conv_active_q <= 1'b0;
      conv_cnt_q    <= '0;
      conv_page_q   <= 1'b0;
      free_cnt_q    <= AllFree;
      free_head_q   <= 1'b0;
    end else begin
      free_cnt_q  <= free_cnt;
      free_head_q <= free_head;
      if (read_done) begin
        held_q      <= 1'b1;
        mem_full_q  <= 1'b1;
        held_tag_q  <= rd_tag_q;
        held_step_q <= rd_step_q;
      end
      if (conv_start) begin
        conv_active_q <= 1'b1;
        conv_cnt_q    <= '0;
        conv_page_q   <= take_page;
      end else if (conv_active_q) begin
        conv_cnt_q <= conv_cnt_q + 1'b1;
      end
      if (conv_active_q && (conv_cnt_q == ConvLastRead)) begin
        mem_full_q <= 1'b0;
      end
      if (conv_push || conv_discard) begin
        held_q        <= 1'b0;
        mem_full_q    <= 1'b0;
        conv_active_q <= 1'b0;
      end
    end
  end

  // Discarded reads, the held read goes first
  assign conv_release_o     = held_abort || rd_abort;
  assign conv_release_tag_o = held_abort ? held_tag_q : rd_tag_q;

  // Conversion pipeline tokens
  token_t tok_a_q;
  token_t tok_b_q;
  token_t tok_c_q;
  token_t tok_d_q;
  token_t tok_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_a_q <= '0;
      tok_b_q <= '0;
      tok_c_q <= '0;
      tok_d_q <= '0;
      tok_e_q <= '0;
    end else begin
      tok_a_q.valid <= conv_active_q && (conv_cnt_q <= ConvLastToken) && !conv_discard;
      tok_a_q.half  <= conv_cnt_q[0];
      tok_a_q.addr  <= PageAw'(conv_cnt_q);
      tok_b_q       <= tok_a_q;
      tok_c_q       <= tok_b_q;
      tok_d_q       <= tok_c_q;
      tok_e_q       <= tok_d_q;
      if (conv_discard) begin
        tok_b_q.valid <= 1'b0;
        tok_c_q.valid <= 1'b0;
        tok_d_q.valid <= 1'b0;
        tok_e_q.valid <= 1'b0;
      end
    end
  end

  // Count words to the LLR conversion, whose stage A lines up with token A
  assign counts_o   = cm_rdata;
  assign half_o     = tok_a_q.half;
  assign tbl_load_o = conv_active_q && (conv_cnt_q == '0);
  assign step_o     = held_step_q;

  // Only the input-side fields of the configuration are used here
  logic unused_inputs;
  assign unused_inputs   = ^{cfg_i, tok_e_q.half};

  assign chw_valid_o     = tok_e_q.valid;
  assign chw_page_o      = conv_page_q;
  assign chw_addr_o      = tok_e_q.addr;

  // Ready queue push
  assign rdy_valid_o     = conv_push;
  assign rdy_o.page      = conv_page_q;
  assign rdy_o.tag       = held_tag_q;
  assign rdy_o.profile   = job_prof_q[held_tag_q];
  assign rdy_o.step      = held_step_q;
  assign rdy_o.last_step = (held_step_q == job_last_q[held_tag_q]);

  // Input register
  page_hdr_t           hdr_port;
  logic      [AxisW:0] beat_port;
  logic      [AxisW:0] in_beat;

  assign hdr_port  = s_axis_tuser_i;
  assign beat_port = {s_axis_tlast_i, s_axis_tdata_i};
  assign in_beat   = {in_last_q, in_data_q};

  `VY_ASSERT(a_ready_in_reset_low, !cfg_i.enable |-> !s_axis_tready_o)
  `VY_ASSERT(a_ready_low_during_reset, !rst_ni |-> !s_axis_tready_o, clk_i, 1'b1)
  `VY_PROVE(a_no_take_while_disabled, cfg_i.enable || !hs)
  `VY_PROVE(a_waiting_beat_blocks_port, !in_valid_q || hs || !s_axis_tready_o)
  `VY_ASSERT(a_accepted_beat_loaded, in_accept |=> in_valid_q && (in_user_q == $past(hdr_port)))
  `VY_ASSERT(a_accepted_data_loaded, in_accept |=> (in_beat == $past(beat_port)))
  `VY_ASSERT(a_waiting_beat_held, in_valid_q && !hs |=> in_valid_q && $stable(in_beat))
  `VY_ASSERT(a_waiting_header_held, in_valid_q && !hs |=> $stable(in_user_q))
  `VY_ASSERT(a_taken_beat_once, hs && !in_accept |=> !in_valid_q)

  // Input side
  `VY_ASSERT(a_one_ram_reader, !(cm_rmw_re && conv_re))
  `VY_ASSERT(a_no_load_while_full, load_write |-> !mem_full_q)
  `VY_ASSERT(a_no_timeout_at_done, read_done |-> !(timeout_i && timeout_tag_i == ev_o.tag))
  `VY_ASSERT(a_create_not_live, ev_o.create |-> !job_live_i[hdr.tag])

  // Conversion side
  `VY_ASSERT(a_push_after_writes, rdy_valid_o |-> !tok_a_q.valid && !tok_e_q.valid)
  logic release_busy;
  assign release_busy = (free_cnt_q == '0) ||
      ((free_cnt_q == FreeCntW'(1)) && (free_head_q != page_release_page_i));
  `VY_PROVE(a_release_busy_page, !page_release_i || release_busy)
  `VY_PROVE(a_free_count, free_cnt_q <= AllFree)
  `VY_PROVE(
      a_conv_page_not_free,
      !conv_active_q || free_cnt_q == '0 || (free_cnt_q == FreeCntW'(1) && free_head_q != conv_page_q))
  `VY_ASSERT(a_start_idle, conv_start |-> !conv_active_q)
  `VY_ASSERT(a_chw_ordered, chw_valid_o && $past(chw_valid_o) |-> chw_addr_o == $past(chw_addr_o)
                            + 1'b1)

endmodule
