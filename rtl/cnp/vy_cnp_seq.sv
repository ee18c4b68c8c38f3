// Sequencer of the check node, which runs the control of all sixteen lanes. We hold
// each V2C edge in the entry slot, follow it and its forward result down the ECN
// stages, start a backward token at the last edge of each group and tag every C2V
// list for its retire cycle. The buffer addresses of the next cycle and the inverse
// edge coefficient of each exit are formed here too, and every lane input leaves on
// one output per lane from a single flop or gate.
module vy_cnp_seq
  import vy_pkg::*;
#(
  parameter int unsigned BufAw = 8,
  parameter int unsigned OutStages = 9
) (
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET // the disable iff of every assertion is a synchronous use
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic squash_i,

  input logic  v2c_valid_i,
  input edge_t v2c_edge_i,

  input  logic  ret_valid_i,
  input  edge_t ret_i,
  output logic  c2v_valid_o,

  // Entry
  output logic [Lanes-1:0] in_valid_o,
  output gf_t  [Lanes-1:0] in_coef_o,

  // Forward loop and buffer writes of the next cycle
  output logic [Lanes-1:0]            fwd_valid_o,
  output logic [Lanes-1:0]            fwd_from_v2c_o,
  output logic [Lanes-1:0]            v2c_we_next_o,
  output logic [Lanes-1:0][BufAw-1:0] v2c_waddr_next_o,
  output logic [Lanes-1:0]            fwd_we_next_o,
  output logic [Lanes-1:0][BufAw-1:0] fwd_waddr_next_o,

  // Backward loop and merge, buffer reads of the next cycle
  output logic [Lanes-1:0]            buf_re_next_o,
  output logic [Lanes-1:0][BufAw-1:0] v2c_raddr_next_o,
  output logic [Lanes-1:0][BufAw-1:0] fwd_raddr_next_o,
  output logic [Lanes-1:0]            bwd_first_o,
  output logic [Lanes-1:0]            bwd_valid_o,

  // Exit
  output logic [Lanes-1:0] out_valid_o,
  output logic [Lanes-1:0] out_from_fwd_o,
  output logic [Lanes-1:0] out_from_last_o,
  output gf_t  [Lanes-1:0] out_coef_o
);

  `include "vy_assert.svh"

  localparam int unsigned EcnStages = 4;
  localparam int unsigned EntryStages = 1;
  localparam int unsigned HalfWords = MaxDeg * Groups;
  localparam int unsigned CntW = EdgeW + 1;

  typedef logic [BufAw-1:0] buf_addr_t;
  typedef logic [CntW-1:0] cnt_t;
  typedef logic [GrpW-1:0] grp_t;

  // Buffer word of edge e, group g: 4e + g in the half of the layer parity
  function automatic buf_addr_t buf_addr(input logic lpar, input cnt_t edge_idx, input grp_t grp);
    buf_addr_t base;
    base = lpar ? buf_addr_t'(HalfWords) : '0;
    return base + buf_addr_t'({edge_idx, grp});
  endfunction

  // Entry
  logic in_valid;
  cnt_t in_edge;
  cnt_t in_deg;

  assign in_valid = v2c_valid_i && !squash_i;
  assign in_edge  = cnt_t'(v2c_edge_i.edge_idx);
  assign in_deg   = cnt_t'(v2c_edge_i.deg);

  // Slot in the entry register
  logic slot_valid_q;
  cnt_t slot_edge_q;
  cnt_t slot_deg_q;
  grp_t slot_grp_q;
  logic slot_lpar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_edge_q  <= '0;
      slot_deg_q   <= '0;
      slot_grp_q   <= '0;
      slot_lpar_q  <= 1'b0;
    end else begin
      slot_valid_q <= in_valid;
      if (in_valid) begin
        slot_edge_q <= in_edge;
        slot_deg_q  <= in_deg;
        slot_grp_q  <= v2c_edge_i.grp;
        slot_lpar_q <= v2c_edge_i.lpar;
      end
    end
  end

  // Slot whose forward result is on the forward stream, one ECN pass later
  logic [EcnStages-1:0] prev_valid_q;
  cnt_t [EcnStages-1:0] prev_edge_q;
  cnt_t [EcnStages-1:0] prev_deg_q;
  grp_t [EcnStages-1:0] prev_grp_q;
  logic [EcnStages-1:0] prev_lpar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= '0;
      prev_edge_q  <= '0;
      prev_deg_q   <= '0;
      prev_grp_q   <= '0;
      prev_lpar_q  <= '0;
    end else begin
      prev_valid_q <= squash_i ? '0 : {prev_valid_q[EcnStages-2:0], slot_valid_q};
      prev_edge_q  <= {prev_edge_q[EcnStages-2:0], slot_edge_q};
      prev_deg_q   <= {prev_deg_q[EcnStages-2:0], slot_deg_q};
      prev_grp_q   <= {prev_grp_q[EcnStages-2:0], slot_grp_q};
      prev_lpar_q  <= {prev_lpar_q[EcnStages-2:0], slot_lpar_q};
    end
  end

  // Forward loop: F_e for 1 <= e <= d-2, buffered for the merge up to F_{d-3}
  logic fwd_valid;
  logic fwd_from_v2c;

  assign fwd_valid = slot_valid_q && slot_edge_q != '0 && slot_edge_q + cnt_t'(2) <= slot_deg_q;
  assign fwd_from_v2c = prev_edge_q[EcnStages-1] == '0;

  // Buffer writes of the next cycle
  logic      v2c_we_next;
  buf_addr_t v2c_waddr_next;
  logic      fwd_we_next;
  buf_addr_t fwd_waddr_next;

  assign v2c_we_next = in_valid && in_edge != '0 && in_edge + cnt_t'(2) <= in_deg;
  assign v2c_waddr_next = buf_addr(v2c_edge_i.lpar, in_edge, v2c_edge_i.grp);
  assign fwd_we_next = !squash_i && prev_valid_q[EcnStages-2] &&
                       prev_edge_q[EcnStages-2] + cnt_t'(3) <= prev_deg_q[EcnStages-2];
  assign fwd_waddr_next = buf_addr(
    prev_lpar_q[EcnStages-2], prev_edge_q[EcnStages-2], prev_grp_q[EcnStages-2]
  );

  // Backward tokens: position 0 is the current step, the last position re-enters
  logic [EcnStages-1:0] tok_valid_q;
  cnt_t [EcnStages-1:0] tok_edge_q;
  grp_t [EcnStages-1:0] tok_grp_q;
  logic [EcnStages-1:0] tok_lpar_q;
  logic                 tok_first_q;

  // Next token, a new group or the step below the tail
  logic                 start;
  logic                 tail_valid;
  logic                 step;
  logic                 tok_valid_d;
  cnt_t                 tok_edge_d;
  grp_t                 tok_grp_d;
  logic                 tok_lpar_d;

  assign start      = in_valid && in_edge + cnt_t'(1) == in_deg;
  assign tail_valid = tok_valid_q[EcnStages-1] && !squash_i;
  assign step       = tail_valid && tok_edge_q[EcnStages-1] >= cnt_t'(2);

  always_comb begin
    tok_valid_d = start || step;
    if (start) begin
      tok_edge_d = in_deg - cnt_t'(1);
      tok_grp_d  = v2c_edge_i.grp;
      tok_lpar_d = v2c_edge_i.lpar;
    end else begin
      tok_edge_d = tok_edge_q[EcnStages-1] - cnt_t'(1);
      tok_grp_d  = tok_grp_q[EcnStages-1];
      tok_lpar_d = tok_lpar_q[EcnStages-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= '0;
      tok_edge_q  <= '0;
      tok_grp_q   <= '0;
      tok_lpar_q  <= '0;
      tok_first_q <= 1'b0;
    end else begin
      tok_valid_q <= squash_i ? '0 : {tok_valid_q[EcnStages-2:0], tok_valid_d};
      tok_edge_q  <= {tok_edge_q[EcnStages-2:0], tok_edge_d};
      tok_grp_q   <= {tok_grp_q[EcnStages-2:0], tok_grp_d};
      tok_lpar_q  <= {tok_lpar_q[EcnStages-2:0], tok_lpar_d};
      tok_first_q <= start;
    end
  end

  // Backward and merge steps
  logic bwd_first;
  logic bwd_valid;

  assign bwd_first = tok_valid_q[0] && tok_first_q;
  assign bwd_valid = tok_valid_q[0] && tok_edge_q[0] >= cnt_t'(2);

  // Token of the next cycle, one position before the tail. A start in the next cycle
  // is the slot after the current one, because a layer is issued in consecutive
  // cycles. A squash in the next cycle is not seen here, so its read still goes ahead
  // and is dropped with the rest of the pipeline.
  cnt_t follow_edge;
  grp_t follow_grp;
  logic start_next;
  logic step_next;
  logic ahead_valid;
  cnt_t ahead_edge;
  grp_t ahead_grp;
  logic ahead_lpar;

  assign {follow_edge, follow_grp} = {in_edge, v2c_edge_i.grp} + 1'b1;
  assign start_next = in_valid && follow_edge + cnt_t'(1) == in_deg;
  assign step_next = tok_valid_q[EcnStages-2] && !squash_i && tok_edge_q[EcnStages-2] >= cnt_t'(2);

  always_comb begin
    ahead_valid = start_next || step_next;
    if (start_next) begin
      ahead_edge = in_deg - cnt_t'(1);
      ahead_grp  = follow_grp;
      ahead_lpar = v2c_edge_i.lpar;
    end else begin
      ahead_edge = tok_edge_q[EcnStages-2] - cnt_t'(1);
      ahead_grp  = tok_grp_q[EcnStages-2];
      ahead_lpar = tok_lpar_q[EcnStages-2];
    end
  end

  // Buffer reads of the next cycle: V_{e-1} and F_{e-2} for a step at B_e
  logic      buf_re_next;
  buf_addr_t v2c_raddr_next;
  buf_addr_t fwd_raddr_next;

  assign buf_re_next    = ahead_valid && ahead_edge >= cnt_t'(2);
  assign v2c_raddr_next = buf_addr(ahead_lpar, ahead_edge - cnt_t'(1), ahead_grp);
  assign fwd_raddr_next = buf_addr(ahead_lpar, ahead_edge - cnt_t'(2), ahead_grp);

  // Edge coefficients of both layer parities
  gf_t [1:0][MaxDeg-1:0] coef_q;

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      coef_q[v2c_edge_i.lpar][v2c_edge_i.edge_idx] <= v2c_edge_i.coef;
    end
  end

  // Output slot: C_{d-1} with the token start, then one C_e per token step
  logic out_valid_d;
  cnt_t out_edge_d;
  grp_t out_grp_d;
  logic out_lpar_d;
  gf_t  out_coef_d;
  logic out_valid_q;
  logic out_from_fwd_q;
  logic out_from_last_q;
  gf_t  out_coef_q;

  assign out_valid_d = start || tail_valid;
  assign out_edge_d  = start ? tok_edge_d : tok_edge_q[EcnStages-1] - cnt_t'(1);
  assign out_grp_d   = tok_grp_d;
  assign out_lpar_d  = tok_lpar_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_from_fwd_q  <= 1'b0;
      out_from_last_q <= 1'b0;
    end else begin
      out_valid_q     <= out_valid_d;
      out_from_fwd_q  <= start;
      out_from_last_q <= !start && tok_edge_q[EcnStages-1] == cnt_t'(1);
    end
  end

  // The last edge of group 0 is written into the table in this very cycle
  assign out_coef_d = start ? v2c_edge_i.coef : coef_q[out_lpar_d][out_edge_d[EdgeW-1:0]];

  always_ff @(posedge clk_i) begin
    if (out_valid_d) begin
      out_coef_q <= vy_gf_pkg::gf_inv(out_coef_d);
    end
  end

  // Retire tag of every C2V list in the output delay
  logic [OutStages:0] tag_valid_q;
  cnt_t [OutStages:0] tag_edge_q;
  grp_t [OutStages:0] tag_grp_q;
  logic [OutStages:0] tag_lpar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_edge_q  <= '0;
      tag_grp_q   <= '0;
      tag_lpar_q  <= '0;
    end else begin
      tag_valid_q <= squash_i ? '0 : {tag_valid_q[OutStages-1:0], out_valid_d};
      tag_edge_q  <= {tag_edge_q[OutStages-1:0], out_edge_d};
      tag_grp_q   <= {tag_grp_q[OutStages-1:0], out_grp_d};
      tag_lpar_q  <= {tag_lpar_q[OutStages-1:0], out_lpar_d};
    end
  end

  assign c2v_valid_o = tag_valid_q[OutStages] && !squash_i;

  // Only the slot position, degree, parity and coefficient are used here
  logic unused_edge;

  assign unused_edge = ^{v2c_edge_i.col, v2c_edge_i.win, v2c_edge_i.layer,
                         v2c_edge_i.first_touch, v2c_edge_i.last_touch, v2c_edge_i.iter_first,
                         v2c_edge_i.iter_last_edge, v2c_edge_i.dpar, v2c_edge_i.cpage,
                         v2c_edge_i.slot, v2c_edge_i.c2v_addr, ret_i};

  // Lane copies
  assign in_valid_o = {Lanes{in_valid}};
  assign in_coef_o = {Lanes{v2c_edge_i.coef}};
  assign fwd_valid_o = {Lanes{fwd_valid}};
  assign fwd_from_v2c_o = {Lanes{fwd_from_v2c}};
  assign v2c_we_next_o = {Lanes{v2c_we_next}};
  assign v2c_waddr_next_o = {Lanes{v2c_waddr_next}};
  assign fwd_we_next_o = {Lanes{fwd_we_next}};
  assign fwd_waddr_next_o = {Lanes{fwd_waddr_next}};
  assign buf_re_next_o = {Lanes{buf_re_next}};
  assign v2c_raddr_next_o = {Lanes{v2c_raddr_next}};
  assign fwd_raddr_next_o = {Lanes{fwd_raddr_next}};
  assign bwd_first_o = {Lanes{bwd_first}};
  assign bwd_valid_o = {Lanes{bwd_valid}};
  assign out_valid_o = {Lanes{out_valid_q}};
  assign out_from_fwd_o = {Lanes{out_from_fwd_q}};
  assign out_from_last_o = {Lanes{out_from_last_q}};
  assign out_coef_o = {Lanes{out_coef_q}};

  // Buffer controls of the current cycle, which the lane registers must hold
  logic      v2c_we;
  buf_addr_t v2c_waddr;
  logic      fwd_we;
  buf_addr_t fwd_waddr;
  logic      buf_re;
  buf_addr_t v2c_raddr;
  buf_addr_t fwd_raddr;

  assign v2c_we = fwd_valid;
  assign v2c_waddr = buf_addr(slot_lpar_q, slot_edge_q, slot_grp_q);
  assign fwd_we = prev_valid_q[EcnStages-1] &&
                  prev_edge_q[EcnStages-1] + cnt_t'(3) <= prev_deg_q[EcnStages-1];
  assign fwd_waddr = buf_addr(
    prev_lpar_q[EcnStages-1], prev_edge_q[EcnStages-1], prev_grp_q[EcnStages-1]
  );
  assign buf_re = tok_valid_d && tok_edge_d >= cnt_t'(2);
  assign v2c_raddr = buf_addr(tok_lpar_d, tok_edge_d - cnt_t'(1), tok_grp_d);
  assign fwd_raddr = buf_addr(tok_lpar_d, tok_edge_d - cnt_t'(2), tok_grp_d);

  // Checks
  logic in_first;
  logic in_degree_ok;
  logic in_follows;
  logic layer_was_done;
  logic coef_same;
  logic lpar_busy;
  logic retire_match;

  assign in_first = v2c_edge_i.edge_idx == '0 && v2c_edge_i.grp == '0;
  assign in_degree_ok = in_deg >= cnt_t'(MinDeg) && in_deg <= cnt_t'(MaxDeg) && in_edge < in_deg;
  assign in_follows = slot_valid_q && slot_deg_q == in_deg && slot_lpar_q == v2c_edge_i.lpar &&
                      {slot_edge_q, slot_grp_q} + 1'b1 == {in_edge, v2c_edge_i.grp};
  assign layer_was_done = slot_edge_q + cnt_t'(1) == slot_deg_q && slot_grp_q == grp_t'(Groups - 1);
  assign coef_same = coef_q[v2c_edge_i.lpar][v2c_edge_i.edge_idx] == v2c_edge_i.coef;
  assign lpar_busy = |(tok_valid_q & (v2c_edge_i.lpar ? tok_lpar_q : ~tok_lpar_q));
  assign retire_match = tag_edge_q[OutStages] == cnt_t'(ret_i.edge_idx) &&
                        tag_grp_q[OutStages] == ret_i.grp && tag_lpar_q[OutStages] == ret_i.lpar;

  `VY_ASSERT(a_in_degree, in_valid |-> in_degree_ok)
  `VY_ASSERT(a_in_order, in_valid && !in_first |-> in_follows)
  `VY_ASSERT(a_in_layer_done, in_valid && in_first && slot_valid_q |-> layer_was_done)
  `VY_ASSERT(a_coef_steady, in_valid && v2c_edge_i.grp != '0 |-> coef_same)
  `VY_ASSERT(a_lpar_alternates, in_valid && in_first |-> !lpar_busy)
  `VY_ASSERT(a_one_backward, !(start && step))
  `VY_ASSERT(a_one_output, !(start && tail_valid))
  `VY_ASSERT(a_retire_valid, c2v_valid_o == ret_valid_i)
  `VY_ASSERT(a_retire_slot, c2v_valid_o |-> retire_match)
  `VY_ASSERT(a_v2c_we_early, $past(rst_ni) |-> v2c_we == $past(v2c_we_next))
  `VY_ASSERT(a_v2c_waddr_early, v2c_we |-> v2c_waddr == $past(v2c_waddr_next))
  `VY_ASSERT(a_fwd_we_early, $past(rst_ni) |-> fwd_we == $past(fwd_we_next))
  `VY_ASSERT(a_fwd_waddr_early, fwd_we |-> fwd_waddr == $past(fwd_waddr_next))
  `VY_ASSERT(a_buf_re_early, $past(rst_ni) && !squash_i |-> buf_re == $past(buf_re_next))
  `VY_ASSERT(a_v2c_raddr_early, buf_re |-> v2c_raddr == $past(v2c_raddr_next))
  `VY_ASSERT(a_fwd_raddr_early, buf_re |-> fwd_raddr == $past(fwd_raddr_next))
  `VY_ASSERT_INIT(a_out_delay, LatCnp > EntryStages)
  `VY_ASSERT_INIT(a_out_stages, OutStages == LatCnp - EntryStages)
  `VY_ASSERT_INIT(a_buf_aw, BufAw == $clog2(2 * HalfWords))

endmodule
