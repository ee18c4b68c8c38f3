// Issue sequencer. From the decode start it walks the layers in row order, waits
// the stall of each layer and then issues one slot per cycle in edge-major
// group-minor order, repeating the iteration until the decode is squashed. The
// table read and the field assembly take two cycles, so the sequencer runs two
// cycles ahead of the issue event.
module vy_sched_issue
  import vy_pkg::*;
#(
  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg,
  localparam int unsigned EntAw = $clog2(EntWords),
  localparam int unsigned StallW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             start_i,
  input logic [ProfW-1:0] start_prof_i,
  input logic             start_dpar_i,
  input logic             kill_i,
  input logic             cpage_i,

  input logic [NumProfiles-1:0][RowCntW-1:0]             rows_i,
  input logic [NumProfiles-1:0][MaxRows-1:0][ EdgeW-1:0] deg_i,
  input logic [NumProfiles-1:0][MaxRows-1:0][StallW-1:0] stall_i,

  output logic                    ent_re_o,
  output logic        [EntAw-1:0] ent_raddr_o,
  input  prof_entry_t             ent_rdata_i,
  input  logic                    ent_rfirst_i,
  input  logic                    ent_rlast_i,

  output logic  iss_valid_o,
  output edge_t iss_o,

  // Layer handover to the retire sequencer
  output logic             tok_valid_o,
  output logic [ RowW-1:0] tok_layer_o,
  output logic [EdgeW-1:0] tok_deg_o,
  output logic             tok_lpar_o,
  output logic             tok_dpar_o,
  output logic             tok_iter_first_o,
  output logic             tok_last_layer_o,
  output logic [SlotW-1:0] tok_slot_o,
  output logic             layer_end_o
);

  `include "vy_assert.svh"

  localparam logic [GrpW-1:0] LastGrp = GrpW'(Groups - 1);
  localparam int unsigned RowWords = MaxDeg;
  localparam int unsigned ProfWords = MaxRows * MaxDeg;
  localparam int unsigned C2vRowWords = MaxDeg * Groups;

  // Sequencer state, the slot it names is issued two cycles later
  logic              act_q;
  logic              wait_q;
  logic [StallW-1:0] count_q;
  logic [ ProfW-1:0] prof_q;
  logic [  RowW-1:0] layer_q;
  logic [ EdgeW-1:0] edge_q;
  logic [  GrpW-1:0] grp_q;
  logic              iter_first_q;
  logic              lpar_q;
  logic              dpar_q;

  logic              cur_act;
  logic              cur_wait;
  logic [StallW-1:0] cur_count;
  logic [ ProfW-1:0] cur_prof;
  logic [  RowW-1:0] cur_layer;
  logic [ EdgeW-1:0] cur_edge;
  logic [  GrpW-1:0] cur_grp;
  logic              cur_iter_first;
  logic              cur_lpar;
  logic              cur_dpar;

  logic [StallW-1:0] first_stall;

  assign first_stall = stall_i[start_prof_i][0];

  // A decode start bypasses the registers, so layer 0 can issue at once
  always_comb begin
    if (start_i) begin
      cur_act        = 1'b1;
      cur_wait       = first_stall != '0;
      cur_count      = first_stall;
      cur_prof       = start_prof_i;
      cur_layer      = '0;
      cur_edge       = '0;
      cur_grp        = '0;
      cur_iter_first = 1'b1;
      cur_lpar       = 1'b0;
      cur_dpar       = start_dpar_i;
    end else begin
      cur_act        = act_q;
      cur_wait       = wait_q;
      cur_count      = count_q;
      cur_prof       = prof_q;
      cur_layer      = layer_q;
      cur_edge       = edge_q;
      cur_grp        = grp_q;
      cur_iter_first = iter_first_q;
      cur_lpar       = lpar_q;
      cur_dpar       = dpar_q;
    end
  end

  logic [ EdgeW-1:0] deg;
  logic              last_layer;
  logic [  RowW-1:0] next_layer;
  logic [StallW-1:0] next_stall;
  logic              emit;
  logic              slot_last;

  assign deg        = deg_i[cur_prof][cur_layer];
  assign last_layer = RowCntW'(cur_layer) == rows_i[cur_prof] - 1'b1;
  assign next_layer = last_layer ? '0 : cur_layer + 1'b1;
  assign next_stall = stall_i[cur_prof][next_layer];
  assign emit       = cur_act && !cur_wait;
  assign slot_last  = cur_edge == deg - 1'b1 && cur_grp == LastGrp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else begin
      act_q <= cur_act && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_act) begin
      wait_q       <= cur_wait;
      count_q      <= cur_count;
      prof_q       <= cur_prof;
      layer_q      <= cur_layer;
      edge_q       <= cur_edge;
      grp_q        <= cur_grp;
      iter_first_q <= cur_iter_first;
      lpar_q       <= cur_lpar;
      dpar_q       <= cur_dpar;

      if (cur_wait) begin
        if (cur_count == StallW'(1)) begin
          wait_q <= 1'b0;
        end
        count_q <= cur_count - 1'b1;
      end else if (slot_last) begin
        layer_q <= next_layer;
        edge_q  <= '0;
        grp_q   <= '0;
        lpar_q  <= !cur_lpar;
        wait_q  <= next_stall != '0;
        count_q <= next_stall;
        if (last_layer) begin
          iter_first_q <= 1'b0;
          dpar_q       <= !cur_dpar;
        end
      end else if (cur_grp == LastGrp) begin
        grp_q  <= '0;
        edge_q <= cur_edge + 1'b1;
      end else begin
        grp_q <= cur_grp + 1'b1;
      end
    end
  end

  assign ent_re_o = emit;
  assign ent_raddr_o = EntAw'(cur_prof) * EntAw'(ProfWords) + EntAw'(cur_layer) * EntAw'(RowWords)
                     + EntAw'(cur_edge);

  // Stage B: table data arrives
  logic             b_valid_q;
  logic [ RowW-1:0] b_layer_q;
  logic [EdgeW-1:0] b_edge_q;
  logic [ GrpW-1:0] b_grp_q;
  logic [EdgeW-1:0] b_deg_q;
  logic             b_lpar_q;
  logic             b_dpar_q;
  logic             b_iter_first_q;
  logic             b_last_layer_q;
  logic             b_first_slot_q;
  logic             b_last_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= emit && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b_layer_q      <= cur_layer;
    b_edge_q       <= cur_edge;
    b_grp_q        <= cur_grp;
    b_deg_q        <= deg;
    b_lpar_q       <= cur_lpar;
    b_dpar_q       <= cur_dpar;
    b_iter_first_q <= cur_iter_first;
    b_last_layer_q <= last_layer;
    b_first_slot_q <= cur_edge == '0 && cur_grp == '0;
    b_last_slot_q  <= slot_last;
  end

  // Stage C: issue event register
  logic  c_valid_q;
  edge_t c_q;
  logic  c_first_slot_q;
  logic  c_last_slot_q;
  logic  c_last_layer_q;
  edge_t c_d;

  always_comb begin
    c_d = '0;
    c_d.col = ent_rdata_i.col;
    c_d.win = {b_grp_q + ent_rdata_i.shift[IdxW-1-:GrpW], ent_rdata_i.shift[IdxW-GrpW-1:0]};
    c_d.grp = b_grp_q;
    c_d.edge_idx = b_edge_q;
    c_d.deg = b_deg_q;
    c_d.layer = b_layer_q;
    c_d.coef = ent_rdata_i.coef;
    c_d.lpar = b_lpar_q;
    c_d.first_touch = ent_rfirst_i;
    c_d.last_touch = ent_rlast_i;
    c_d.iter_first = b_iter_first_q;
    c_d.iter_last_edge = b_last_layer_q && b_last_slot_q;
    c_d.dpar = b_dpar_q;
    c_d.cpage = cpage_i;
    c_d.c2v_addr = C2vAw'(b_layer_q) * C2vAw'(C2vRowWords) + C2vAw'({b_edge_q, b_grp_q});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c_q            <= c_d;
    c_first_slot_q <= b_first_slot_q;
    c_last_slot_q  <= b_last_slot_q;
    c_last_layer_q <= b_last_layer_q;
  end

  // Issued-slot counter, runs on across decodes
  logic [SlotW-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (iss_valid_o) begin
      slot_q <= (slot_q == SlotW'(HoldWords - 1)) ? '0 : slot_q + 1'b1;
    end
  end

  always_comb begin
    iss_o      = c_q;
    iss_o.slot = slot_q;
  end

  assign iss_valid_o      = c_valid_q && !kill_i;

  assign tok_valid_o      = iss_valid_o && c_first_slot_q;
  assign tok_layer_o      = c_q.layer;
  assign tok_deg_o        = c_q.deg;
  assign tok_lpar_o       = c_q.lpar;
  assign tok_dpar_o       = c_q.dpar;
  assign tok_iter_first_o = c_q.iter_first;
  assign tok_last_layer_o = c_last_layer_q;
  assign tok_slot_o       = slot_q;
  assign layer_end_o      = iss_valid_o && c_last_slot_q;

  // Slots of a layer follow each other without a gap
  `VY_ASSERT(a_slot_order,
             iss_valid_o && !c_last_slot_q |=> kill_i || (iss_valid_o && iss_o.layer == $past
             (iss_o.layer) && {iss_o.edge_idx, iss_o.grp} == $past({iss_o.edge_idx, iss_o.grp})
             + 1'b1))
  `VY_ASSERT(a_start_quiet, start_i |-> !act_q && !b_valid_q && !c_valid_q)
  `VY_ASSERT(a_slot_range, iss_valid_o |-> 32'(slot_q) < HoldWords)

endmodule
