// Retire sequencer. The issue side hands over a token at the first slot of every
// layer and a pulse at its last slot, and the retire block of that layer starts a
// fixed delay after the pulse, in reverse edge order. It reads its own copy of the
// edge table, because the next layers are already issuing by then.
module vy_sched_retire
  import vy_pkg::*;
#(
  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg,
  localparam int unsigned EntAw = $clog2(EntWords),
  localparam int unsigned ColWords = NumProfiles * NumCols,
  localparam int unsigned ColAw = $clog2(ColWords)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             kill_i,
  input logic [ProfW-1:0] prof_i,
  input logic             cpage_i,

  input logic             tok_valid_i,
  input logic [ RowW-1:0] tok_layer_i,
  input logic [EdgeW-1:0] tok_deg_i,
  input logic             tok_lpar_i,
  input logic             tok_dpar_i,
  input logic             tok_iter_first_i,
  input logic             tok_last_layer_i,
  input logic [SlotW-1:0] tok_slot_i,
  input logic             layer_end_i,

  output logic                    ent_re_o,
  output logic        [EntAw-1:0] ent_raddr_o,
  input  prof_entry_t             ent_rdata_i,
  input  logic                    ent_rfirst_i,
  input  logic                    ent_rlast_i,
  output logic                    col_re_o,
  output logic        [ColAw-1:0] col_raddr_o,
  input  col_rows_t               col_rdata_i,

  output logic      ret_valid_o,
  output edge_t     ret_o,
  output col_rows_t ret_rows_o
);

  `include "vy_assert.svh"

  // The last issue event of a layer is at t_L + 4d - 1 and its first retire
  // event at t_L + 4d + 17, and the sequencer runs two cycles ahead of its events.
  localparam int unsigned RetireDelay = RetireLead - 5;
  localparam int unsigned TokDepth = 4;
  localparam int unsigned TokAw = $clog2(TokDepth);
  localparam logic [GrpW-1:0] LastGrp = GrpW'(Groups - 1);
  localparam int unsigned RowWords = MaxDeg;
  localparam int unsigned ProfWords = MaxRows * MaxDeg;
  localparam int unsigned C2vRowWords = MaxDeg * Groups;

  // Layer tokens in issue order
  typedef struct packed {
    logic [RowW-1:0]  layer;
    logic [EdgeW-1:0] deg;
    logic             lpar;
    logic             dpar;
    logic             iter_first;
    logic             last_layer;
    logic [SlotW-1:0] slot;
  } token_t;

  token_t [TokDepth-1:0] tok_q;
  logic   [   TokAw-1:0] tok_wr_q;
  logic   [   TokAw-1:0] tok_rd_q;
  logic   [     TokAw:0] tok_count_q;
  token_t                tok_in;
  token_t                tok_head;
  logic                  trigger;

  assign tok_in = '{
      layer: tok_layer_i,
      deg: tok_deg_i,
      lpar: tok_lpar_i,
      dpar: tok_dpar_i,
      iter_first: tok_iter_first_i,
      last_layer: tok_last_layer_i,
      slot: tok_slot_i
    };
  assign tok_head = tok_q[tok_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_wr_q    <= '0;
      tok_rd_q    <= '0;
      tok_count_q <= '0;
    end else if (kill_i) begin
      tok_wr_q    <= '0;
      tok_rd_q    <= '0;
      tok_count_q <= '0;
    end else begin
      if (tok_valid_i) begin
        tok_wr_q <= tok_wr_q + 1'b1;
      end
      if (trigger) begin
        tok_rd_q <= tok_rd_q + 1'b1;
      end
      tok_count_q <= tok_count_q + (TokAw + 1)'(tok_valid_i) - (TokAw + 1)'(trigger);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_valid_i) begin
      tok_q[tok_wr_q] <= tok_in;
    end
  end

  // Retire start delay
  logic [RetireDelay-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (kill_i) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[RetireDelay-2:0], layer_end_i};
    end
  end

  assign trigger = delay_q[RetireDelay-1];

  // Sequencer state, edges counted down
  logic               act_q;
  token_t             blk_q;
  logic   [EdgeW-1:0] edge_q;
  logic   [ GrpW-1:0] grp_q;
  logic               cur_act;
  token_t             cur_blk;
  logic   [EdgeW-1:0] cur_edge;
  logic   [ GrpW-1:0] cur_grp;
  logic               blk_last;

  always_comb begin
    if (trigger) begin
      cur_act  = 1'b1;
      cur_blk  = tok_head;
      cur_edge = tok_head.deg - 1'b1;
      cur_grp  = '0;
    end else begin
      cur_act  = act_q;
      cur_blk  = blk_q;
      cur_edge = edge_q;
      cur_grp  = grp_q;
    end
  end

  assign blk_last = cur_edge == '0 && cur_grp == LastGrp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else begin
      act_q <= cur_act && !blk_last && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_act) begin
      blk_q <= cur_blk;
      if (cur_grp == LastGrp) begin
        grp_q  <= '0;
        edge_q <= cur_edge - 1'b1;
      end else begin
        grp_q  <= cur_grp + 1'b1;
        edge_q <= cur_edge;
      end
    end
  end

  assign ent_re_o = cur_act;
  assign ent_raddr_o = EntAw'(prof_i) * EntAw'(ProfWords) + EntAw'(cur_blk.layer) * EntAw'(RowWords)
                     + EntAw'(cur_edge);

  // Stage B: table data arrives, the column table is read for last touches
  logic               b_valid_q;
  token_t             b_blk_q;
  logic   [EdgeW-1:0] b_edge_q;
  logic   [ GrpW-1:0] b_grp_q;
  logic   [  SlotW:0] b_slot_sum;
  logic   [SlotW-1:0] b_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= cur_act && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b_blk_q  <= cur_blk;
    b_edge_q <= cur_edge;
    b_grp_q  <= cur_grp;
  end

  // Slot of (e, g) is the layer's first slot plus 4e + g, mod 192
  assign b_slot_sum = (SlotW + 1)'(b_blk_q.slot) + (SlotW + 1)'({b_edge_q, b_grp_q});
  assign b_slot     = (b_slot_sum >= (SlotW + 1)'(HoldWords)) ? SlotW'(b_slot_sum - (SlotW + 1)'(HoldWords))
                                                               : SlotW'(b_slot_sum);

  assign col_re_o = b_valid_q && ent_rlast_i;
  assign col_raddr_o = ColAw'(prof_i) * ColAw'(NumCols) + ColAw'(ent_rdata_i.col);

  edge_t c_d;

  always_comb begin
    c_d = '0;
    c_d.col = ent_rdata_i.col;
    c_d.win = {b_grp_q + ent_rdata_i.shift[IdxW-1-:GrpW], ent_rdata_i.shift[IdxW-GrpW-1:0]};
    c_d.grp = b_grp_q;
    c_d.edge_idx = b_edge_q;
    c_d.deg = b_blk_q.deg;
    c_d.layer = b_blk_q.layer;
    c_d.coef = ent_rdata_i.coef;
    c_d.lpar = b_blk_q.lpar;
    c_d.first_touch = ent_rfirst_i;
    c_d.last_touch = ent_rlast_i;
    c_d.iter_first = b_blk_q.iter_first;
    c_d.iter_last_edge = b_blk_q.last_layer && b_edge_q == '0 && b_grp_q == LastGrp;
    c_d.dpar = b_blk_q.dpar;
    c_d.cpage = cpage_i;
    c_d.slot = b_slot;
    c_d.c2v_addr = C2vAw'(b_blk_q.layer) * C2vAw'(C2vRowWords) + C2vAw'({b_edge_q, b_grp_q});
  end

  // Stage C: retire event register
  logic  c_valid_q;
  edge_t c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c_q <= c_d;
  end

  assign ret_valid_o = c_valid_q && !kill_i;
  assign ret_o       = c_q;
  assign ret_rows_o  = col_rdata_i;

  `VY_ASSERT(a_no_overlap, trigger |-> !act_q)
  `VY_ASSERT(a_tok_overflow, tok_valid_i |-> tok_count_q < (TokAw + 1)'(TokDepth) || trigger)
  `VY_ASSERT(a_tok_underflow, trigger |-> tok_count_q != '0)
  `VY_ASSERT(
    a_retire_order,
    ret_valid_o && !(ret_o.edge_idx == '0 && ret_o.grp == LastGrp) |=> kill_i || (ret_valid_o && ret_o.layer == $past
    (ret_o.layer) && ret_o.grp == $past(ret_o.grp)
    + 1'b1 && (ret_o.grp != '0 || ret_o.edge_idx == $past(ret_o.edge_idx) - 1'b1)))

endmodule
