// FIFO of job tags in the order they were queued. Any set of tags can be pushed in
// one cycle, and they are queued lowest tag first. Each tag is held at most once, so
// every held tag keeps its own distance from the head instead of sitting in a slot,
// and the head is the held tag at distance zero.
module vy_rrc_fifo
  import vy_pkg::*;
#(
  parameter  int unsigned Tags  = NumTags,
  localparam int unsigned PtrW  = (Tags > 1) ? $clog2(Tags) : 1,
  localparam int unsigned FillW = PtrW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [Tags-1:0] push_i,
  input logic            pop_i,

  output logic            head_valid_o,
  output logic [TagW-1:0] head_o,
  output logic [Tags-1:0] held_o
);

  `include "vy_assert.svh"

  logic [ Tags-1:0][ PtrW-1:0] position_q;
  logic [ Tags-1:0][ PtrW-1:0] position_d;
  logic [FillW-1:0]            fill_q;
  logic [FillW-1:0]            fill_d;
  logic [ Tags-1:0]            held_q;
  logic [ Tags-1:0]            held_d;

  // Rank of each pushed tag among this cycle's pushes
  logic [ Tags-1:0][FillW-1:0] rank;
  logic [FillW-1:0]            pushes;

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      rank[t] = FillW'($countones(push_i & ((Tags'(1) << t) - Tags'(1))));
    end
    pushes = FillW'($countones(push_i));
  end

  // Head
  logic [Tags-1:0] at_head;

  always_comb begin
    head_o = '0;
    for (int unsigned t = 0; t < Tags; t++) begin
      at_head[t] = held_q[t] && (position_q[t] == '0);
      if (at_head[t]) begin
        head_o = head_o | TagW'(t);
      end
    end
  end

  assign head_valid_o = (fill_q != '0);
  assign held_o       = held_q;

  // A pop moves every tag one step closer to the head, and a pushed tag goes behind
  // the tags left after the pop
  logic [PtrW-1:0] base;

  always_comb begin
    held_d = held_q | push_i;
    if (pop_i) begin
      held_d[head_o] = 1'b0;
    end
    fill_d = fill_q + pushes - FillW'(pop_i);
    base   = PtrW'(fill_q) - PtrW'(pop_i);
    for (int unsigned t = 0; t < Tags; t++) begin
      position_d[t] = position_q[t] - PtrW'(pop_i);
      if (push_i[t]) begin
        position_d[t] = base + PtrW'(rank[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      held_q <= '0;
    end else begin
      fill_q <= fill_d;
      held_q <= held_d;
    end
  end

  // Meaningful only while the tag is held
  always_ff @(posedge clk_i) begin
    position_q <= position_d;
  end

  // Occupancy
  `VY_ASSERT_INIT(a_tags_pow2, (Tags & (Tags - 1)) == 0 && Tags <= (1 << TagW))
  `VY_PROVE(a_fill_max, 32'(fill_q) <= Tags)
  `VY_PROVE(a_no_overflow, 32'(fill_q) + 32'(pushes) - 32'(pop_i) <= Tags)
  `VY_PROVE(a_no_underflow, !(pop_i && (fill_q == '0)))
  `VY_PROVE(a_push_once, (push_i & held_q) == '0)
  `VY_PROVE(a_held_fill, 32'($countones(held_q)) == 32'(fill_q))

`ifndef SYNTHESIS
  // Every held tag has a distance of its own below the fill, so the held tags take
  // the places from the head to the tail in some order
  logic [Tags-1:0] position_ok;

  always_comb begin
    for (int unsigned a = 0; a < Tags; a++) begin
      position_ok[a] = !held_q[a] || (FillW'(position_q[a]) < fill_q);
      for (int unsigned b = 0; b < Tags; b++) begin
        if (held_q[a] && held_q[b] && (a != b) && (position_q[a] == position_q[b])) begin
          position_ok[a] = 1'b0;
        end
      end
    end
  end

  // Age order: older_q[a][b] is set while a and b are held and a was pushed first
  logic [Tags-1:0][Tags-1:0] older_q;
  logic [Tags-1:0][Tags-1:0] older_d;
  logic [Tags-1:0]           older_ok;

  always_comb begin
    older_d = older_q;
    if (pop_i) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        older_d[head_o][t] = 1'b0;
        older_d[t][head_o] = 1'b0;
      end
    end
    for (int unsigned b = 0; b < Tags; b++) begin
      if (push_i[b]) begin
        for (int unsigned a = 0; a < Tags; a++) begin
          older_d[b][a] = 1'b0;
          older_d[a][b] = held_d[a] && !push_i[a];
        end
      end
    end
    for (int unsigned a = 0; a < Tags; a++) begin
      for (int unsigned b = a + 1; b < Tags; b++) begin
        if (push_i[a] && push_i[b]) begin
          older_d[a][b] = 1'b1;
        end
      end
    end
    for (int unsigned a = 0; a < Tags; a++) begin
      older_ok[a] = 1'b1;
      for (int unsigned b = 0; b < Tags; b++) begin
        if (held_q[a] && held_q[b] && (a != b) &&
            (older_q[a][b] != (position_q[a] < position_q[b]))) begin
          older_ok[a] = 1'b0;
        end
        if ((!(held_q[a] && held_q[b]) || (a == b)) && older_q[a][b]) begin
          older_ok[a] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // Progress: count the pops each held tag has seen without a break
  logic [Tags-1:0][FillW-1:0] popped_q;
  logic [Tags-1:0]            popped_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (held_d[t] && held_q[t] && pop_i) begin
          popped_q[t] <= popped_q[t] + 1'b1;
        end else begin
          popped_q[t] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Tags; t++) begin
      popped_ok[t] = !held_q[t] || (32'(popped_q[t]) + 32'(position_q[t]) <= Tags - 1);
    end
  end

  // The head is the oldest held tag, and a tag leaves after at most Tags - 1 pops
  `VY_PROVE(a_positions, position_ok == '1)
  `VY_PROVE(a_older_position, older_ok == '1)
  `VY_PROVE(a_pop_oldest, !pop_i || (older_q[head_o] == (held_q & ~(Tags'(1) << head_o))))
  `VY_PROVE(a_pop_bound, popped_ok == '1)
`endif

endmodule
