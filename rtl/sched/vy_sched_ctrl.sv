// Decode control. It holds the two-entry ready queue, starts a decode as soon as
// the core is free, takes the end decision one cycle after the syndrome result and
// releases channel pages. An end decision that emits a packet waits for obuf_free_i,
// a free output buffer with no status-only beat still going out ahead of the next
// packet, but the squash is never delayed.
module vy_sched_ctrl
  import vy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */  // only the iteration limits and offsets are used here
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic [NumProfiles-1:0][RowCntW-1:0] rows_i,

  input  logic   rdy_valid_i,
  input  ready_t rdy_i,
  output logic   page_release_o,
  output logic   page_release_page_o,

  output logic                   dec_start_o,
  output logic     [   TagW-1:0] dec_start_tag_o,
  output logic                   dec_end_valid_o,
  output dec_end_t               dec_end_o,
  output logic                   wait_release_o,
  output logic     [   TagW-1:0] wait_release_tag_o,
  input  logic     [NumTags-1:0] abort_mark_i,
  input  logic     [NumTags-1:0] abort_now_i,

  input  logic syn_valid_i,
  input  logic syn_zero_i,
  input  logic obuf_free_i,
  output logic busy_o,

  // Decode context for the sequencers
  output logic             start_o,
  output logic [ProfW-1:0] start_prof_o,
  output logic             start_dpar_o,
  output logic             kill_o,
  output logic [ProfW-1:0] prof_o,
  output logic             cpage_o,
  output llr_t             gamma_ch_o,
  output llr_t             gamma_c2v_o
);

  `include "vy_assert.svh"

  localparam int unsigned QueueDepth = 2;

  // Ready queue, entry 0 is the oldest
  ready_t [QueueDepth-1:0] queue_d;
  ready_t [QueueDepth-1:0] queue_q;
  logic   [QueueDepth-1:0] queue_valid_d;
  logic   [QueueDepth-1:0] queue_valid_q;
  logic   [QueueDepth-1:0] queue_abort;
  logic   [QueueDepth-1:0] drop;
  logic                    start;
  logic                    end_fire;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      queue_abort[i] = queue_valid_q[i] && abort_mark_i[queue_q[i].tag];
    end
  end

  // One page release per cycle, a decode end goes first
  assign drop[0] = queue_abort[0] && !end_fire;
  assign drop[1] = queue_abort[1] && !end_fire && !queue_abort[0];

  logic busy_q;

  assign start = queue_valid_q[0] && !queue_abort[0] && !busy_q;

  always_comb begin
    int unsigned fill;
    queue_d       = queue_q;
    queue_valid_d = '0;
    fill          = 0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (queue_valid_q[i] && !drop[i] && !(i == 0 && start)) begin
        queue_d[fill]       = queue_q[i];
        queue_valid_d[fill] = 1'b1;
        fill++;
      end
    end
    if (rdy_valid_i && fill < QueueDepth) begin
      queue_d[fill]       = rdy_i;
      queue_valid_d[fill] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  // Decode context
  logic [ TagW-1:0] tag_q;
  logic [StepW-1:0] step_q;
  logic             last_step_q;
  logic [ProfW-1:0] prof_q;
  logic             cpage_q;
  logic [IterW-1:0] limit_q;
  logic [IterW-1:0] limit;
  llr_t             gamma_ch_q;
  llr_t             gamma_c2v_q;

  always_comb begin
    unique case (queue_q[0].step)
      2'd1:    limit = cfg_i.iter_max[1];
      2'd2:    limit = cfg_i.iter_max[2];
      default: limit = cfg_i.iter_max[0];
    endcase
    if (limit == '0) begin
      limit = IterW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tag_q       <= queue_q[0].tag;
      step_q      <= queue_q[0].step;
      last_step_q <= queue_q[0].last_step;
      prof_q      <= queue_q[0].profile;
      cpage_q     <= queue_q[0].page;
      limit_q     <= limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gamma_ch_q  <= GammaReset;
      gamma_c2v_q <= GammaReset;
    end else if (start) begin
      gamma_ch_q  <= cfg_i.gamma_ch;
      gamma_c2v_q <= cfg_i.gamma_c2v;
    end
  end

  // End decision, one cycle after the syndrome result
  logic             syn_q;
  logic             syn_zero_q;
  logic             hold_q;
  logic             hold_success_q;
  logic [IterW-1:0] iter_q;
  logic             dpar_q;
  logic             next_dpar_q;
  logic             at_limit;
  logic             success;
  logic             fail_emit;
  logic             aborted;
  logic             end_now;
  logic             emit_now;
  logic             proceed;

  assign at_limit  = iter_q == limit_q;
  assign success   = syn_q && syn_zero_q;
  assign fail_emit = syn_q && !syn_zero_q && at_limit && last_step_q;
  assign aborted   = syn_q && !syn_zero_q && !fail_emit && abort_now_i[tag_q];
  assign end_now   = success || fail_emit || aborted || (syn_q && at_limit);
  assign emit_now  = success || fail_emit;
  assign proceed   = syn_q && !end_now;
  assign end_fire  = (end_now && (!emit_now || obuf_free_i)) || (hold_q && obuf_free_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      syn_q          <= 1'b0;
      syn_zero_q     <= 1'b0;
      hold_q         <= 1'b0;
      hold_success_q <= 1'b0;
      iter_q         <= '0;
      dpar_q         <= 1'b0;
      next_dpar_q    <= 1'b0;
    end else begin
      syn_q      <= syn_valid_i && busy_q && !hold_q && !end_now;
      syn_zero_q <= syn_zero_i;

      if (start) begin
        busy_q <= 1'b1;
        iter_q <= IterW'(1);
        dpar_q <= next_dpar_q;
      end else if (end_fire) begin
        busy_q <= 1'b0;
      end

      if (proceed) begin
        iter_q <= iter_q + 1'b1;
        dpar_q <= !dpar_q;
      end

      // The next decode starts on the parity of the squashed iteration
      if (end_now) begin
        next_dpar_q <= !dpar_q;
      end

      if (end_now && emit_now && !obuf_free_i) begin
        hold_q         <= 1'b1;
        hold_success_q <= success;
      end else if (hold_q && obuf_free_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  // Outputs
  always_comb begin
    dec_end_o            = '0;
    dec_end_o.tag        = tag_q;
    dec_end_o.step       = step_q;
    dec_end_o.profile    = prof_q;
    dec_end_o.iterations = iter_q;
    dec_end_o.rows       = rows_i[prof_q];
    dec_end_o.dpar       = dpar_q;
    dec_end_o.success    = hold_q ? hold_success_q : success;
    dec_end_o.aborted    = !hold_q && aborted;
    dec_end_o.emit       = hold_q || emit_now;
  end

  assign dec_end_valid_o     = end_fire;
  assign dec_start_o         = start;
  assign dec_start_tag_o     = queue_q[0].tag;
  assign wait_release_o      = |drop;
  assign wait_release_tag_o  = drop[0] ? queue_q[0].tag : queue_q[1].tag;
  assign page_release_o      = end_fire || |drop;
  assign page_release_page_o = end_fire ? cpage_q : drop[0] ? queue_q[0].page : queue_q[1].page;
  assign busy_o              = busy_q || start;

  assign start_o             = start;
  assign start_prof_o        = queue_q[0].profile;
  assign start_dpar_o        = next_dpar_q;
  assign kill_o              = end_now;
  assign prof_o              = prof_q;
  assign cpage_o             = cpage_q;
  assign gamma_ch_o          = gamma_ch_q;
  assign gamma_c2v_o         = gamma_c2v_q;

  `VY_PROVE(a_queue_overflow, !rdy_valid_i || !queue_valid_q[QueueDepth-1] || start || |drop)
  `VY_PROVE(a_queue_order, queue_valid_q[0] || !queue_valid_q[1])

  // Pages held here are all different, and a ready page is none of them
  logic [QueueDepth-1:0] queue_page_busy;
  logic [QueueDepth-1:0] queue_page_ready;

  for (genvar i = 0; i < QueueDepth; i++) begin : g_page_check
    assign queue_page_busy[i]  = queue_valid_q[i] && busy_q && queue_q[i].page == cpage_q;
    assign queue_page_ready[i] = queue_valid_q[i] && rdy_valid_i && queue_q[i].page == rdy_i.page;
  end

  `VY_PROVE(a_pages_distinct,
            queue_page_busy == '0 && !(&queue_valid_q && queue_q[0].page == queue_q[1].page))
  `VY_PROVE(a_ready_page_new,
            queue_page_ready == '0 && !(rdy_valid_i && busy_q && rdy_i.page == cpage_q))
  `VY_ASSERT(a_start_idle, start |-> !busy_q)
  `VY_ASSERT(a_iter_limit, busy_q |-> iter_q <= limit_q && iter_q != '0)
  `VY_ASSERT(a_syn_running, syn_valid_i |-> busy_q && !hold_q)
  `VY_ASSERT(a_hold_emits, hold_q |-> busy_q && !syn_q)
  `VY_ASSERT(a_limit_fits, proceed |-> iter_q < limit_q)

endmodule
