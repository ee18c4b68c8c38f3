// Proof harness of the alarm queue. We keep our own count of the queue and follow
// one alarm, chosen freely when it enters, from the tail to its pop. Two helper
// invariants name the queue's own count and slot, so induction closes in one step.
module vy_track_alarm_harness
  import vy_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   raise_i,
    input alarm_t alarm_i,
    input logic   pop_i,
    input logic   pick_i
);

  localparam int unsigned CountW = $clog2(AlarmDepth + 1);
  localparam int unsigned PtrW = $clog2(AlarmDepth);

  logic                     room;
  logic                     head_valid;
  alarm_t                   head;
  logic   [AlarmLevelW-1:0] level;
  logic                     pushed;
  logic                     dropped;

  vy_track_alarm u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raise_i     (raise_i),
      .alarm_i     (alarm_i),
      .pop_i       (pop_i),
      .room_o      (room),
      .head_valid_o(head_valid),
      .head_o      (head),
      .level_o     (level),
      .pushed_o    (pushed),
      .dropped_o   (dropped)
  );

  // Environment: reset first, everything else free
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Expected count. An alarm enters only below AlarmDepth in this cycle, and a pop
  // of an empty queue does nothing.
  logic [CountW-1:0] count_q;
  logic              enters;
  logic              leaves;
  logic [CountW-1:0] count_next;

  assign enters = raise_i && (count_q < CountW'(AlarmDepth));
  assign leaves = pop_i && (count_q != '0);
  assign count_next = count_q + CountW'(enters) - CountW'(leaves);

  // The followed alarm and the entries ahead of it
  logic                picked_q;
  alarm_t              value_q;
  logic   [CountW-1:0] ahead_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q  <= '0;
      picked_q <= 1'b0;
      ahead_q  <= '0;
    end else begin
      count_q <= count_next;
      if (picked_q && leaves) begin
        if (ahead_q == '0) begin
          picked_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (!picked_q && enters && pick_i) begin
        picked_q <= 1'b1;
        value_q  <= alarm_i;
        ahead_q  <= count_q - CountW'(leaves);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Count, level, room and the push decision
      a_count_range : assert (count_q <= CountW'(AlarmDepth));
      a_level : assert (level == AlarmLevelW'(count_q));
      a_head_valid : assert (head_valid == (count_q != '0));
      a_pushed : assert (pushed == enters);
      a_dropped : assert (dropped == (raise_i && !enters));
      a_room : assert (room == (count_next < CountW'(AlarmDepth)));

      // Helper invariants on the queue's state
      a_dut_count : assert (u_dut.count_q == count_q);
      if (picked_q) begin
        a_dut_slot : assert (u_dut.entries_q[u_dut.head_q+ahead_q[PtrW-1:0]] == value_q);
      end

      // The followed alarm stays in the queue, reaches the head after exactly the
      // entries ahead of it have left, and leaves with its own value
      if (picked_q) begin
        a_in_queue : assert (ahead_q < count_q);
        if (ahead_q == '0) begin
          a_head_value : assert (head_valid && head == value_q);
        end
      end
    end
  end

endmodule
